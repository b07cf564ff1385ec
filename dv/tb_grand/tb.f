-f rtl/hdo_grand.f
-f rtl/hdo_grand_sva.f
dv/tb/tb_top_pkg.sv
dv/tb/tb_axis_source.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_apb_master.sv
+incdir+dv/tb
+incdir+dv/tb_grand
dv/tb_grand/tb_grand_pkg.sv
dv/tb_grand/tb_grand_chk.sv
dv/tb_grand/tb_grand_top.sv
