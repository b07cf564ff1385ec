-f rtl/hdo_comb.f
-f rtl/hdo_comb_sva.f
dv/tb/tb_top_pkg.sv
dv/tb/tb_axis_source.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_apb_master.sv
+incdir+dv/tb_comb
dv/tb_comb/tb_comb_pkg.sv
dv/tb_comb/tb_comb_track_pkg.sv
dv/tb_comb/tb_comb_cov.sv
dv/tb_comb/tb_comb_top.sv
