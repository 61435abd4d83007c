# Proofs of the switching subsystem on the 4-port build with 8 pages a port.
# Each task keeps the assertions of one property and removes the rest.

[tasks]
pages
exclusive
whole
order
underrun

[options]
mode bmc
depth 20
multiclock off
aigsmt none

[engines]
abc bmc3

[script]
read_slang -f dv/formal/tg_formal.f --top tg_formal_top
prep -top tg_formal_top
flatten
pages: chformal -assert -remove t:$check c:*.pages_* %d
exclusive: chformal -assert -remove t:$check c:*.exclusive_* %d
whole: chformal -assert -remove t:$check c:*.whole_* %d
order: chformal -assert -remove t:$check c:*.order_* %d
underrun: chformal -assert -remove t:$check c:*.underrun_* %d
opt_mem
opt -full
opt_mem
opt_clean

[files]
rtl rtl
dv/formal dv/formal
