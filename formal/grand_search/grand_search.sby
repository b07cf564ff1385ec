# Head enumerator at n = 16 and 17 and the search unit at n = 16, r = 4.
# The enumerator tasks are bounded. A free task lets start, flush, LIM and
# the bound change in any cycle. A walk task starts one job of any LIM after
# reset with its bound held at LIM + 1, which is cheaper per step, so it runs
# deeper: depth 40 holds the whole walk up to LIM 28 at n = 16 and LIM 27 at
# n = 17, where the head count is checked. Building the enumerator model takes
# most of each enumerator task, whatever the depth. The unit tasks replace the
# enumerator by a free head source held to the enumerator properties, and
# k-induction closes at depth 12, so unit16_prove is unbounded.

[tasks]
enum16_free
enum16_walk
enum17_walk
unit16_prove
unit16_cover

[options]
enum16_free: mode bmc
enum16_free: depth 16
enum16_walk: mode bmc
enum16_walk: depth 40
enum17_walk: mode bmc
enum17_walk: depth 40
unit16_prove: mode prove
unit16_prove: depth 12
unit16_cover: mode cover
unit16_cover: depth 16

[engines]
enum16_free: abc bmc3
enum16_walk: abc bmc3
enum17_walk: abc bmc3
unit16_prove: smtbmc yices
unit16_cover: smtbmc yices

[script]
enum16_free: read_slang -G N=16 hdo_pkg.sv hdo_grand_pkg.sv hdo_grand_search_enum.sv grand_enum_formal.sv --top grand_enum_formal
enum16_walk: read_slang -G N=16 -G ONE_WALK=1 hdo_pkg.sv hdo_grand_pkg.sv hdo_grand_search_enum.sv grand_enum_formal.sv --top grand_enum_formal
enum17_walk: read_slang -G N=17 -G ONE_WALK=1 hdo_pkg.sv hdo_grand_pkg.sv hdo_grand_search_enum.sv grand_enum_formal.sv --top grand_enum_formal
enum16_free: prep -top grand_enum_formal
enum16_walk: prep -top grand_enum_formal
enum17_walk: prep -top grand_enum_formal
unit16_prove: read_slang --unroll-limit=100000 hdo_pkg.sv hdo_grand_pkg.sv grand_enum_abstract.sv hdo_grand_search.sv grand_search_formal.sv --top grand_search_formal
unit16_cover: read_slang --unroll-limit=100000 hdo_pkg.sv hdo_grand_pkg.sv grand_enum_abstract.sv hdo_grand_search.sv grand_search_formal.sv --top grand_search_formal
unit16_prove: prep -top grand_search_formal
unit16_cover: prep -top grand_search_formal

[files]
../../rtl/hdo_pkg.sv
../../rtl/hdo_grand_pkg.sv
../../rtl/hdo_grand_search_enum.sv
../../rtl/hdo_grand_search.sv
grand_enum_formal.sv
grand_enum_abstract.sv
grand_search_formal.sv
