// The decoder's lists, then the files of the other two blocks that it does not
// share. Each file stands once, because a checker bound twice is an error.
-f rtl/hdo.f
-f rtl/hdo_sva.f
rtl/hdo_grand_pkg.sv
rtl/hdo_grand_ingest.sv
rtl/hdo_grand_rank.sv
rtl/hdo_grand_gather.sv
rtl/hdo_grand_search_enum.sv
rtl/hdo_grand_search.sv
rtl/hdo_grand_ctrl_regs.sv
rtl/hdo_grand_ctrl_mem.sv
rtl/hdo_grand_ctrl_seq.sv
rtl/hdo_grand_ctrl_result.sv
rtl/hdo_grand_ctrl.sv
rtl/hdo_grand_top.sv
rtl/sva/hdo_reset_settled.sv
rtl/sva/hdo_grand_ingest_chk.sv
rtl/sva/hdo_grand_rank_chk.sv
rtl/sva/hdo_grand_gather_chk.sv
rtl/sva/hdo_grand_search_chk.sv
rtl/sva/hdo_grand_search_enum_chk.sv
rtl/sva/hdo_grand_ctrl_mem_chk.sv
rtl/sva/hdo_grand_ctrl_regs_chk.sv
rtl/sva/hdo_grand_ctrl_seq_chk.sv
rtl/sva/hdo_grand_ctrl_result_chk.sv
rtl/sva/hdo_grand_ctrl_chk.sv
rtl/sva/hdo_grand_flow_chk.sv
rtl/hdo_comb_pkg.sv
rtl/hdo_comb_ingest.sv
rtl/hdo_comb_store.sv
rtl/hdo_comb_merge.sv
rtl/hdo_comb_ctrl_regs.sv
rtl/hdo_comb_ctrl_entry.sv
rtl/hdo_comb_ctrl.sv
rtl/hdo_comb_egress.sv
rtl/hdo_comb_top.sv
rtl/sva/hdo_comb_ingest_chk.sv
rtl/sva/hdo_comb_store_chk.sv
rtl/sva/hdo_comb_merge_chk.sv
rtl/sva/hdo_comb_ctrl_chk.sv
rtl/sva/hdo_comb_egress_chk.sv
rtl/sva/hdo_comb_flow_chk.sv
rtl/sva/hdo_comb_rules_chk.sv
dv/tb/tb_top_pkg.sv
dv/tb/tb_axis_source.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_apb_master.sv
dv/tb/tb_top_chk.sv
dv/tb_grand/tb_grand_pkg.sv
dv/tb_grand/tb_grand_chk.sv
dv/tb_comb_chain/tb_comb_chain_pkg.sv
dv/tb_comb_chain/tb_comb_chain_dut.sv
dv/tb_comb_chain/tb_comb_chain_top.sv
