# Deeper proofs of the switching subsystem with every port at 25G and in
# store-and-forward mode, so that every copy is read from the buffer. The
# harness is read with these settings pinned by run_formal.py into the model
# below.
# No task may run deeper than 32 steps, the rows kept by the RAM models.

[tasks]
whole_stored
reach_stored_end
reach_handover_stored

[options]
mode bmc
depth 32
multiclock off
aigsmt none

[engines]
abc bmc3

[script]
read_rtlil tg_formal_stored.il
whole_stored: chformal -assert -remove t:$check c:*.whole_* %d
reach_stored_end: chformal -assert -remove t:$check c:*.reach_stored_end %d
reach_handover_stored: chformal -assert -remove t:$check c:*.reach_handover %d
opt_clean

[files]
build/formal/model/tg_formal_stored.il
