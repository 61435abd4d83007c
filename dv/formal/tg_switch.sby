# Proofs of the switching subsystem on the 4-port build with 8 pages a port.
# Each task keeps the assertions of one property and removes the rest. The
# harness is read and narrowed once by run_formal.py into the model below.
# No task may run deeper than 32 steps, the rows kept by the RAM models.
# The reach tasks each keep one assertion that must fail within the depth,
# which shows that the case behind a property above can happen there.
# The handover task runs bmc3 with CaDiCaL (-c), which finds the handover at
# step 26 in about two minutes of CPU time.

[tasks]
pages
whole
order
underrun
env
reach_stored
reach_second
reach_cut_end
reach_quiet
reach_full
reach_handover_switch

[options]
mode bmc
pages: depth 26
whole: depth 22
order: depth 24
underrun: depth 22
env: depth 26
reach_stored: depth 26
reach_second: depth 24
reach_cut_end: depth 26
reach_quiet: depth 26
reach_full: depth 26
reach_handover_switch: depth 27
multiclock off
aigsmt none

[engines]
pages: abc bmc3
whole: abc bmc3
order: abc bmc3
underrun: abc bmc3
env: abc bmc3
reach_stored: abc bmc3
reach_second: abc bmc3
reach_cut_end: abc bmc3
reach_quiet: abc bmc3
reach_full: abc bmc3
reach_handover_switch: abc bmc3 -c

[script]
read_rtlil tg_formal_top.il
pages: chformal -assert -remove t:$check c:*.pages_* %d
whole: chformal -assert -remove t:$check c:*.whole_* %d
order: chformal -assert -remove t:$check c:*.order_* %d
underrun: chformal -assert -remove t:$check c:*.underrun_* %d
env: chformal -assert -remove t:$check c:*.env_* %d
reach_stored: chformal -assert -remove t:$check c:*.reach_stored_copy %d
reach_second: chformal -assert -remove t:$check c:*.reach_second_frame %d
reach_cut_end: chformal -assert -remove t:$check c:*.reach_cut_through_end %d
reach_quiet: chformal -assert -remove t:$check c:*.reach_quiet_after_use %d
reach_full: chformal -assert -remove t:$check c:*.reach_buffer_full %d
reach_handover_switch: chformal -assert -remove t:$check c:*.reach_handover %d
opt_clean

[files]
build/formal/model/tg_formal_top.il
