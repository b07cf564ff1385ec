rtl/hdo_pkg.sv
rtl/hdo_grand_pkg.sv
rtl/hdo_grand_rank.sv
rtl/sva/hdo_ram_pin_chk.sv
rtl/sva/hdo_reset_settled.sv
rtl/sva/hdo_grand_rank_chk.sv
dv/unit/grand_rank/tb_grand_rank.sv
