rtl/sva/hdo_cand_chk.sv
rtl/sva/hdo_ctrl_chk.sv
rtl/sva/hdo_ctrl_mem_chk.sv
rtl/sva/hdo_ctrl_regs_chk.sv
rtl/sva/hdo_ctrl_result_chk.sv
rtl/sva/hdo_ctrl_seq_chk.sv
rtl/sva/hdo_gje_chk.sv
rtl/sva/hdo_ingest_chk.sv
rtl/sva/hdo_metric_chk.sv
rtl/sva/hdo_ram_pin_chk.sv
rtl/sva/hdo_ram_sp_chk.sv
rtl/sva/hdo_rank_chk.sv
rtl/sva/hdo_reenc_chk.sv
rtl/sva/hdo_stop_chk.sv
rtl/sva/hdo_flow_chk.sv
