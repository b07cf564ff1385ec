# Bounded proof of the ranking at NMAX = 16, one task per job length n.
# Depth is the job latency 2 * ceil(n / 4) + 7 plus three steps.

[tasks]
n01
n02
n03
n04
n05
n06
n07
n08
n09
n10
n11
n12
n13
n14
n15
n16

[options]
mode bmc
n01: depth 12
n02: depth 12
n03: depth 12
n04: depth 12
n05: depth 14
n06: depth 14
n07: depth 14
n08: depth 14
n09: depth 16
n10: depth 16
n11: depth 16
n12: depth 16
n13: depth 18
n14: depth 18
n15: depth 18
n16: depth 18

[engines]
btor btormc

[script]
n01: read_slang -G JOB_N=1 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n02: read_slang -G JOB_N=2 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n03: read_slang -G JOB_N=3 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n04: read_slang -G JOB_N=4 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n05: read_slang -G JOB_N=5 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n06: read_slang -G JOB_N=6 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n07: read_slang -G JOB_N=7 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n08: read_slang -G JOB_N=8 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n09: read_slang -G JOB_N=9 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n10: read_slang -G JOB_N=10 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n11: read_slang -G JOB_N=11 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n12: read_slang -G JOB_N=12 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n13: read_slang -G JOB_N=13 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n14: read_slang -G JOB_N=14 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n15: read_slang -G JOB_N=15 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n16: read_slang -G JOB_N=16 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
prep -top rank_formal

[files]
../../rtl/hdo_pkg.sv
../../rtl/hdo_rank.sv
rank_formal.sv
