rtl/hdo_pkg.sv
rtl/hdo_ctrl_regs.sv
rtl/sva/hdo_ctrl_regs_chk.sv
dv/unit/ctrl_regs/tb_ctrl_regs.sv
