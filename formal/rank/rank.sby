# Bounded proof of the ranking at NMAX = 16, one task per job length n.
# Depth is the job latency 2 * ceil(n / 4) + 7 plus three steps.
# Length 4 runs on the SMT engine, which closed it in about 3 minutes where
# the word-level engine took 30. Lengths 5 to 16 gave no verdict within the
# time tried, so they are a known gap of the proof.

[tasks]
n01
n02
n03
n04

[options]
mode bmc
n01: depth 12
n02: depth 12
n03: depth 12
n04: depth 12

[engines]
n01: btor btormc
n02: btor btormc
n03: btor btormc
n04: smtbmc bitwuzla

[script]
n01: read_slang -G JOB_N=1 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n02: read_slang -G JOB_N=2 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n03: read_slang -G JOB_N=3 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n04: read_slang -G JOB_N=4 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
prep -top rank_formal

[files]
../../rtl/hdo_pkg.sv
../../rtl/hdo_rank.sv
rank_formal.sv
