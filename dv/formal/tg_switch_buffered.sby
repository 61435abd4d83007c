# Underrun of a copy cut through from the buffer on its prefill. The harness
# is read by run_formal.py with one frame from port 0 for egress 1, every port
# at 10G and in cut-through mode, an MTU of at most 160 bytes, the receive
# pattern from phase 0 and no egress ever idle to the fast path, so that the
# copy is read from the buffer.
# The launch comes around step 50. One run to that depth takes far longer
# than the CPU limit, while the same steps checked from step 45 on take
# minutes, so the steps are split between two tasks. Together they cover
# every step up to 57, past the launch that reach_buffered finds at step 51
# and the strobe after it.

[tasks]
underrun_buffered_early
underrun_buffered
reach_buffered

[options]
mode bmc
underrun_buffered_early: depth 45
underrun_buffered: depth 58
reach_buffered: depth 58
multiclock off
aigsmt none

[engines]
underrun_buffered_early: abc bmc3
underrun_buffered: abc bmc3 -S 45
reach_buffered: abc bmc3 -S 50

[script]
read_rtlil tg_formal_buffered.il
underrun_buffered_early: chformal -assert -remove t:$check c:*.underrun_* %d
underrun_buffered: chformal -assert -remove t:$check c:*.underrun_* %d
reach_buffered: chformal -assert -remove t:$check c:*.reach_buffered_cut %d
opt_clean

[files]
build/formal/model/tg_formal_buffered.il
