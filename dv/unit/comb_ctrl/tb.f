rtl/hdo_pkg.sv
rtl/hdo_comb_pkg.sv
rtl/hdo_comb_ctrl_regs.sv
rtl/hdo_comb_ctrl_entry.sv
rtl/hdo_comb_ctrl.sv
rtl/sva/hdo_comb_ctrl_chk.sv
dv/unit/comb_ctrl/tb_comb_ctrl.sv
