# Attempts at proofs of page life and order without a depth limit on the
# switch harness. They have not succeeded (see the design document), so
# run_formal.py runs them only when named, and make formal leaves them out.

[tasks]
pages_pdr
order_pdr
pages_induction
order_induction

[options]
mode prove
pages_induction: depth 10
order_induction: depth 10
multiclock off

[engines]
pages_pdr: abc pdr
order_pdr: abc pdr
pages_induction: smtbmc yices
order_induction: smtbmc yices

[script]
pages_pdr: read_rtlil tg_formal_top.il
order_pdr: read_rtlil tg_formal_top.il
pages_induction: read_rtlil tg_formal_top.il
order_induction: read_rtlil tg_formal_marks.il
pages_pdr: chformal -assert -remove t:$check c:*.pages_* %d
order_pdr: chformal -assert -remove t:$check c:*.order_* %d
pages_induction: chformal -assert -remove t:$check c:*.pages_* %d
order_induction: chformal -assert -remove t:$check c:*.marked_order %d
opt_clean

[files]
pages_pdr: build/formal/model/tg_formal_top.il
order_pdr: build/formal/model/tg_formal_top.il
pages_induction: build/formal/model/tg_formal_top.il
order_induction: build/formal/model/tg_formal_marks.il
