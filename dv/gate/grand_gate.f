rtl/hdo_pkg.sv
rtl/hdo_grand_pkg.sv
rtl/hdo_ram_sp_model.sv
dv/gate/gate_macros.sv
+incdir+dv/gate
dv/tb/tb_top_pkg.sv
dv/tb/tb_axis_source.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_apb_master.sv
+incdir+dv/tb_grand
dv/tb_grand/tb_grand_pkg.sv
dv/tb_grand/tb_grand_chk.sv
dv/gate/tb_grand_gate.sv
dv/gate/tb_grand_gate_reset.sv
