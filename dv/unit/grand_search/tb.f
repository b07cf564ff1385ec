rtl/hdo_pkg.sv
rtl/hdo_grand_pkg.sv
rtl/hdo_grand_search_enum.sv
rtl/hdo_grand_search.sv
rtl/sva/hdo_grand_search_chk.sv
rtl/sva/hdo_grand_search_enum_chk.sv
dv/unit/grand_search/tb_grand_search_ref.sv
dv/unit/grand_search/tb_grand_search_env.sv
dv/unit/grand_search/tb_grand_search.sv
