# Proofs of the arbiter alone on the 4-port build, under the rules of
# tg_formal_arb_env, which the env task of tg_switch.sby checks against the
# real buffer managers. Both shares of the round bound are proved by
# induction with the round_state_* and round_egress_state_* assertions, and
# the claim share of the CPU bound with the round_cpu_state_* ones.

[tasks]
exclusive
round
round_egress
round_cpu
reach_passes
reach_handover
reach_claims

[options]
exclusive: mode prove
round: mode prove
round: depth 8
round_egress: mode prove
round_egress: depth 4
round_cpu: mode prove
round_cpu: depth 4
reach_passes: mode bmc
reach_passes: depth 30
reach_handover: mode bmc
reach_handover: depth 16
reach_claims: mode bmc
reach_claims: depth 24
multiclock off

[engines]
exclusive: abc pdr
round: smtbmc yices
round_egress: smtbmc yices
round_cpu: smtbmc yices
reach_passes: abc bmc3
reach_handover: abc bmc3
reach_claims: smtbmc yices

[script]
read_slang -f dv/formal/tg_formal_arb.f --top tg_formal_arb_top
prep -top tg_formal_arb_top
flatten
exclusive: chformal -assert -remove t:$check c:*.exclusive_* %d
round: chformal -assert -remove t:$check c:*.round_bound c:*.round_state_* %u %d
round_egress: chformal -assert -remove t:$check c:*.round_egress_bound c:*.round_egress_state_* c:*.round_state_watch_map c:*.exclusive_state_* %u %u %u %d
round_cpu: chformal -assert -remove t:$check c:*.round_cpu_bound c:*.round_cpu_state_* %u %d
reach_passes: chformal -assert -remove t:$check c:*.reach_egress_passes %d
reach_handover: chformal -assert -remove t:$check c:*.reach_handover %d
reach_claims: chformal -assert -remove t:$check c:*.reach_cpu_claims %d
opt_clean

[files]
rtl rtl
dv/formal dv/formal
