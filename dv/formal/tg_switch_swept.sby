# Proofs of the switching subsystem in which no frame starts before the
# free-list sweep of its buffer manager has ended. The harness is read with
# START_AFTER_SWEEP set by run_formal.py into the model below. Frames that
# arrive during the sweep are left to the tasks of tg_switch.sby, so these
# tasks spend their steps on admitted frames and run deep enough to reach the
# release that hands an egress over to a grant held behind its ending copy
# (step 26). The two beats around the handover reach the egress checks at
# steps 28 and 29. Order is checked there by order_swept_late, which checks
# steps 27 to 29 alone (bmc3 -S 27), because one run to depth 30 would not
# fit the CPU limit. With order_swept it is a bounded proof to depth 30.
# No task may run deeper than 32 steps, the rows kept by the RAM models.

[tasks]
pages_swept
whole_swept
order_swept
order_swept_late
underrun_swept
reach_handover_swept

[options]
mode bmc
depth 27
order_swept_late: depth 30
multiclock off
aigsmt none

[engines]
pages_swept: abc bmc3 -c
whole_swept: abc bmc3 -c
order_swept: abc bmc3 -c
order_swept_late: abc bmc3 -c -S 27
underrun_swept: abc bmc3 -c
reach_handover_swept: abc bmc3 -c

[script]
read_rtlil tg_formal_swept.il
pages_swept: chformal -assert -remove t:$check c:*.pages_* %d
whole_swept: chformal -assert -remove t:$check c:*.whole_* %d
order_swept: chformal -assert -remove t:$check c:*.order_* %d
order_swept_late: chformal -assert -remove t:$check c:*.order_* %d
underrun_swept: chformal -assert -remove t:$check c:*.underrun_* %d
reach_handover_swept: chformal -assert -remove t:$check c:*.reach_handover %d
opt_clean

[files]
build/formal/model/tg_formal_swept.il
