rtl/hdo_pkg.sv
rtl/hdo_grand_pkg.sv
rtl/hdo_reset_sync.sv
rtl/hdo_delay.sv
rtl/hdo_ram_sp_model.sv
rtl/hdo_ram_sp.sv
rtl/hdo_secded_enc.sv
rtl/hdo_secded_dec.sv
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
