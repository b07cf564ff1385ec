[tasks]
prove
cover

# k-induction closes at depth 4, so the prove task is unbounded
[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang --top hdo_gje_formal hdo_pkg.sv hdo_gje_pivot.sv hdo_gje.sv hdo_gje_formal.sv
prep -top hdo_gje_formal

[files]
../../rtl/hdo_pkg.sv
../../rtl/hdo_gje_pivot.sv
../../rtl/hdo_gje.sv
hdo_gje_formal.sv
