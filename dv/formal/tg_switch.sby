# Proofs of the switching subsystem on the 4-port build with 8 pages a port.
# Each task keeps the assertions of one property and removes the rest. The
# harness is read and narrowed once by run_formal.py into the model below.
# No task may run deeper than 64 steps, the rows kept by the RAM models.

[tasks]
pages
exclusive
whole
order
underrun
reach

[options]
pages: mode bmc
exclusive: mode bmc
whole: mode bmc
order: mode bmc
underrun: mode bmc
reach: mode cover
pages: depth 20
exclusive: depth 20
underrun: depth 20
whole: depth 18
order: depth 18
reach: depth 20
multiclock off
aigsmt none

[engines]
pages: abc bmc3
exclusive: abc bmc3
whole: abc bmc3
order: abc bmc3
underrun: abc bmc3
reach: smtbmc yices

[script]
read_rtlil tg_formal_top.il
pages: chformal -assert -remove t:$check c:*.pages_* %d
exclusive: chformal -assert -remove t:$check c:*.exclusive_* %d
whole: chformal -assert -remove t:$check c:*.whole_* %d
order: chformal -assert -remove t:$check c:*.order_* %d
underrun: chformal -assert -remove t:$check c:*.underrun_* %d
reach: chformal -assert -remove
opt_clean

[files]
build/formal/model/tg_formal_top.il
