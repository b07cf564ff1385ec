rtl/hdo_pkg.sv
rtl/hdo_rank.sv
rtl/sva/hdo_rank_chk.sv
dv/unit/rank/tb_rank.sv
