# Proofs of the switching subsystem in which no frame starts before the
# free-list sweep of its buffer manager has ended. The harness is read with
# START_AFTER_SWEEP set by run_formal.py into the model below. Frames that
# arrive during the sweep are left to the tasks of tg_switch.sby, so these
# tasks spend their steps on admitted frames and run deep enough to see an
# egress handed over to a grant held behind its ending copy (step 26).
# No task may run deeper than 32 steps, the rows kept by the RAM models.

[tasks]
pages_swept
whole_swept
order_swept
underrun_swept
reach_handover_swept

[options]
mode bmc
depth 27
multiclock off
aigsmt none

[engines]
abc bmc3 -c

[script]
read_rtlil tg_formal_swept.il
pages_swept: chformal -assert -remove t:$check c:*.pages_* %d
whole_swept: chformal -assert -remove t:$check c:*.whole_* %d
order_swept: chformal -assert -remove t:$check c:*.order_* %d
underrun_swept: chformal -assert -remove t:$check c:*.underrun_* %d
reach_handover_swept: chformal -assert -remove t:$check c:*.reach_handover %d
opt_clean

[files]
build/formal/model/tg_formal_swept.il
