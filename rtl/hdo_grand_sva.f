rtl/sva/hdo_ram_pin_chk.sv
rtl/sva/hdo_reset_settled.sv
rtl/sva/hdo_ram_sp_chk.sv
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
