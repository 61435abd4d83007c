# Proofs of the arbiter alone on the 4-port build, under the rules of
# tg_formal_arb_env, which the env task of tg_switch.sby checks against the
# real buffer managers. The egress share of the round bound is checked to a
# fixed depth, because it fails at step 29 (a listed known issue) and PDR had
# not closed it after half an hour under an earlier, stricter release rule.

[tasks]
exclusive
round
round_egress

[options]
exclusive: mode prove
round: mode prove
round: depth 8
round_egress: mode bmc
round_egress: depth 32
multiclock off

[engines]
exclusive: abc pdr
round: smtbmc yices
round_egress: abc bmc3

[script]
read_slang -f dv/formal/tg_formal_arb.f --top tg_formal_arb_top
prep -top tg_formal_arb_top
flatten
exclusive: chformal -assert -remove t:$check c:*.exclusive_* %d
round: chformal -assert -remove t:$check c:*.round_bound c:*.round_state_* %u %d
round_egress: chformal -assert -remove t:$check c:*.round_egress_bound %d
opt_clean

[files]
rtl rtl
dv/formal dv/formal
