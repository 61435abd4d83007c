# Round bound of the arbiter alone on the 4-port build

[tasks]
round

[options]
mode prove
multiclock off

[engines]
abc pdr

[script]
read_slang -f dv/formal/tg_formal_arb.f --top tg_formal_arb_top
prep -top tg_formal_arb_top
flatten
opt_clean

[files]
rtl rtl
dv/formal dv/formal
