rtl/hdo_pkg.sv
rtl/hdo_comb_pkg.sv
rtl/hdo_ram_sp_model.sv
dv/gate/gate_macros.sv
+incdir+dv/gate
dv/tb/tb_top_pkg.sv
dv/tb/tb_axis_source.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_apb_master.sv
+incdir+dv/tb_comb
dv/tb_comb/tb_comb_pkg.sv
dv/gate/tb_comb_gate.sv
dv/gate/tb_comb_gate_reset.sv
