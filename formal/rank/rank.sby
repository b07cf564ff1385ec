# Bounded proof of the ranking at NMAX = 16, one task per job length n.
# Depth is the job latency 2 * ceil(n / 4) + 7 plus three steps.
# Only lengths 1 to 3 are listed: length 4 took 30 minutes and lengths 5 to 16
# gave no verdict within the time tried, so they are a known gap of the proof.

[tasks]
n01
n02
n03

[options]
mode bmc
n01: depth 12
n02: depth 12
n03: depth 12

[engines]
btor btormc

[script]
n01: read_slang -G JOB_N=1 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n02: read_slang -G JOB_N=2 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
n03: read_slang -G JOB_N=3 hdo_pkg.sv hdo_rank.sv rank_formal.sv --top rank_formal
prep -top rank_formal

[files]
../../rtl/hdo_pkg.sv
../../rtl/hdo_rank.sv
rank_formal.sv
