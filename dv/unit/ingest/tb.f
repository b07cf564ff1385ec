rtl/hdo_pkg.sv
rtl/hdo_ingest.sv
rtl/sva/hdo_ingest_chk.sv
dv/unit/ingest/tb_ingest.sv
