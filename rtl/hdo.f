rtl/hdo_pkg.sv
rtl/hdo_reset_sync.sv
rtl/hdo_delay.sv
rtl/hdo_ram_sp_model.sv
rtl/hdo_ram_sp.sv
rtl/hdo_secded_enc.sv
rtl/hdo_secded_dec.sv
rtl/hdo_ingest.sv
rtl/hdo_rank.sv
rtl/hdo_gje_pivot.sv
rtl/hdo_gje.sv
rtl/hdo_reenc.sv
rtl/hdo_cand_codeword.sv
rtl/hdo_cand.sv
rtl/hdo_metric_tree.sv
rtl/hdo_metric.sv
rtl/hdo_stop.sv
rtl/hdo_ctrl_regs.sv
rtl/hdo_ctrl_mem.sv
rtl/hdo_ctrl_seq.sv
rtl/hdo_ctrl_result.sv
rtl/hdo_ctrl.sv
rtl/hdo_top.sv
