-f rtl/hdo.f
-f rtl/hdo_sva.f
dv/tb/tb_top_pkg.sv
dv/tb/tb_axis_source.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_apb_master.sv
dv/tb/tb_top_chk.sv
+incdir+dv/tb
dv/tb/tb_top.sv
