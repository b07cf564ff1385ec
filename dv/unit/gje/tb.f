rtl/hdo_pkg.sv
rtl/hdo_gje_pivot.sv
rtl/hdo_gje.sv
rtl/sva/hdo_gje_chk.sv
dv/unit/gje/tb_gje.sv
