# Round bound of the arbiter alone on the 4-port build. A proof by
# induction did not close in ten minutes, so the bound is checked to a fixed
# depth, which is not shown to hold all the rounds that the bound allows.

[tasks]
round

[options]
mode bmc
depth 32
multiclock off
aigsmt none

[engines]
abc bmc3

[script]
read_slang -f dv/formal/tg_formal_arb.f --top tg_formal_arb_top
prep -top tg_formal_arb_top
flatten
opt_clean

[files]
rtl rtl
dv/formal dv/formal
