rtl/sva/hdo_ram_pin_chk.sv
rtl/sva/hdo_ram_sp_chk.sv
rtl/sva/hdo_comb_ingest_chk.sv
rtl/sva/hdo_comb_store_chk.sv
rtl/sva/hdo_comb_merge_chk.sv
rtl/sva/hdo_comb_ctrl_chk.sv
rtl/sva/hdo_comb_egress_chk.sv
rtl/sva/hdo_comb_flow_chk.sv
rtl/sva/hdo_comb_rules_chk.sv
