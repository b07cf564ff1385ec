rtl/hdo_pkg.sv
rtl/hdo_comb_pkg.sv
rtl/hdo_reset_sync.sv
rtl/hdo_ram_sp_model.sv
rtl/hdo_ram_sp.sv
rtl/hdo_comb_ingest.sv
rtl/hdo_comb_store.sv
rtl/hdo_comb_merge.sv
rtl/hdo_comb_ctrl_regs.sv
rtl/hdo_comb_ctrl_entry.sv
rtl/hdo_comb_ctrl.sv
rtl/hdo_comb_egress.sv
rtl/hdo_comb_top.sv
