# Underrun of the switching subsystem with every port's speed committed freely
# after reset. The harness is read with FREE_SPEED set by run_formal.py into
# the model below.
# bmc3 runs with CaDiCaL (-c), because with ABC's default solver the task ran
# past the CPU limit at step 23.

[tasks]
underrun_speed

[options]
mode bmc
depth 24
multiclock off
aigsmt none

[engines]
abc bmc3 -c

[script]
read_rtlil tg_formal_speed.il
underrun_speed: chformal -assert -remove t:$check c:*.underrun_* %d
opt_clean

[files]
build/formal/model/tg_formal_speed.il
