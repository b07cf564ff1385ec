rtl/hdo_pkg.sv
rtl/hdo_ram_sp_model.sv
dv/gate/gate_macros.sv
+incdir+dv/gate
dv/tb/tb_top_pkg.sv
dv/tb/tb_axis_source.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_apb_master.sv
dv/tb/tb_top_chk.sv
dv/gate/tb_gate.sv
dv/gate/tb_gate_reset.sv
