# Head enumerator at n = 16 and 17 and the search unit at n = 16, r = 4.
# The rank tasks are unbounded: with start, flush, LIM and the bound free in
# every cycle, 2-induction proves that each head has the rank of the heads
# emitted before it, which closes on invariants over the enumerator's level
# records. Building the enumerator model takes about half of each rank task.
# The unit tasks replace the enumerator by a free head source held to the
# enumerator properties, and k-induction closes at depth 12, so unit16_prove
# is unbounded. The reset task keeps the real enumerator and frees the reset in
# every cycle, and shows that the enumerator's records, which have no reset,
# hold through any reset of the search.

[tasks]
enum16_rank
enum17_rank
unit16_prove
unit16_cover
unit16_reset

[options]
enum16_rank: mode prove
enum16_rank: depth 2
enum17_rank: mode prove
enum17_rank: depth 2
unit16_prove: mode prove
unit16_prove: depth 12
unit16_cover: mode cover
unit16_cover: depth 16
unit16_reset: mode prove
unit16_reset: depth 2

[engines]
enum16_rank: smtbmc yices
enum17_rank: smtbmc yices
unit16_prove: smtbmc yices
unit16_cover: smtbmc yices
unit16_reset: smtbmc yices

[script]
enum16_rank: read_slang -G N=16 hdo_pkg.sv hdo_grand_pkg.sv hdo_grand_search_enum.sv grand_enum_rank.sv --top grand_enum_rank
enum17_rank: read_slang -G N=17 hdo_pkg.sv hdo_grand_pkg.sv hdo_grand_search_enum.sv grand_enum_rank.sv --top grand_enum_rank
enum16_rank: prep -top grand_enum_rank
enum17_rank: prep -top grand_enum_rank
unit16_prove: read_slang --unroll-limit=100000 hdo_pkg.sv hdo_grand_pkg.sv grand_enum_abstract.sv hdo_grand_search.sv grand_search_formal.sv --top grand_search_formal
unit16_cover: read_slang --unroll-limit=100000 hdo_pkg.sv hdo_grand_pkg.sv grand_enum_abstract.sv hdo_grand_search.sv grand_search_formal.sv --top grand_search_formal
unit16_prove: prep -top grand_search_formal
unit16_cover: prep -top grand_search_formal
unit16_reset: read_slang --unroll-limit=100000 hdo_pkg.sv hdo_grand_pkg.sv hdo_grand_search_enum.sv hdo_grand_search.sv grand_search_reset.sv --top grand_search_reset
unit16_reset: prep -top grand_search_reset

[files]
../../rtl/hdo_pkg.sv
../../rtl/hdo_grand_pkg.sv
../../rtl/hdo_grand_search_enum.sv
../../rtl/hdo_grand_search.sv
grand_enum_rank.sv
grand_enum_abstract.sv
grand_search_formal.sv
grand_search_reset.sv
