rtl/hdo_pkg.sv
rtl/hdo_comb_pkg.sv
rtl/hdo_reset_sync.sv
rtl/hdo_comb_ingest.sv
rtl/sva/hdo_comb_ingest_chk.sv
dv/unit/comb_ingest/tb_comb_ingest.sv
