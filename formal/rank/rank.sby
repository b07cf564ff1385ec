# Ranking proof at NMAX = 16.
#
# n01 to n04 check one whole job of length 1 to 4 (rank_formal.sv), bounded
# to depth 12, the job latency 2 * ceil(n / 4) + 7 plus three steps.
#
# The other tasks prove the ranking by parts (rank_lemmas.sv) for one job of
# free length 1 to 16, free MAG_BITS 3 to 5 and a free context, and each
# assertion names one free bin or one free position. They are bounded to the
# last step that they check, counted from reset: histogram to depth 8 (end of
# counting for 16 symbols, step 7), suffix to depth 11 (end of the prefix
# steps, step 10), place to depth 16 (ranks of the last group registered,
# step 15), and bank and perm to depth 17 (token out, step 16). The order
# lemma (rank_order.sv) has no state, so one induction step proves it for
# every input.
#
# The joins windows, reference and distinct (rank_joins.sv) have no state
# or RTL either. They check the sums that link the lemmas, on free bins or
# free levels. windows runs on z3 because Bitwuzla gave no verdict on it in
# 10 minutes.

[tasks]
n01
n02
n03
n04
histogram
suffix
place
bank
perm
order
windows
reference
distinct

[options]
n01: mode bmc
n01: depth 12
n02: mode bmc
n02: depth 12
n03: mode bmc
n03: depth 12
n04: mode bmc
n04: depth 12
histogram: mode bmc
histogram: depth 8
suffix: mode bmc
suffix: depth 11
place: mode bmc
place: depth 16
bank: mode bmc
bank: depth 17
perm: mode bmc
perm: depth 17
order: mode prove
order: depth 1
windows: mode prove
windows: depth 1
reference: mode prove
reference: depth 1
distinct: mode prove
distinct: depth 1

[engines]
n01: btor btormc
n02: btor btormc
n03: btor btormc
n04: smtbmc bitwuzla
histogram: smtbmc bitwuzla
suffix: smtbmc bitwuzla
place: smtbmc bitwuzla
bank: smtbmc bitwuzla
perm: smtbmc bitwuzla
order: smtbmc bitwuzla
windows: smtbmc z3
reference: smtbmc bitwuzla
distinct: smtbmc bitwuzla

[script]
n01: read_slang -G JOB_N=1 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n02: read_slang -G JOB_N=2 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n03: read_slang -G JOB_N=3 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n04: read_slang -G JOB_N=4 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n01: prep -top rank_formal
n02: prep -top rank_formal
n03: prep -top rank_formal
n04: prep -top rank_formal
histogram: read_slang -G LEMMA="histogram" hdo_pkg.sv hdo_rank.sv rank_lemmas.sv --top rank_lemmas
suffix: read_slang -G LEMMA="suffix" hdo_pkg.sv hdo_rank.sv rank_lemmas.sv --top rank_lemmas
place: read_slang -G LEMMA="place" hdo_pkg.sv hdo_rank.sv rank_lemmas.sv --top rank_lemmas
bank: read_slang -G LEMMA="bank" hdo_pkg.sv hdo_rank.sv rank_lemmas.sv --top rank_lemmas
perm: read_slang -G LEMMA="perm" hdo_pkg.sv hdo_rank.sv rank_lemmas.sv --top rank_lemmas
histogram: prep -top rank_lemmas
suffix: prep -top rank_lemmas
place: prep -top rank_lemmas
bank: prep -top rank_lemmas
perm: prep -top rank_lemmas
order: read_slang rank_order.sv --top rank_order
order: prep -top rank_order
windows: read_slang -G JOIN="windows" rank_joins.sv --top rank_joins
reference: read_slang -G JOIN="reference" rank_joins.sv --top rank_joins
distinct: read_slang -G JOIN="distinct" rank_joins.sv --top rank_joins
windows: prep -top rank_joins
reference: prep -top rank_joins
distinct: prep -top rank_joins

[files]
../../rtl/hdo_pkg.sv
../../rtl/hdo_rank.sv
rank_formal.sv
rank_lemmas.sv
rank_order.sv
rank_joins.sv
