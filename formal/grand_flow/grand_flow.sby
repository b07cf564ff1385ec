# Job flow through the sequencer and the result unit of the ORBGRAND control
# unit. The property directed engine closes without a depth, so the prove task
# is unbounded. The cover task reaches each completion bound, which shows that
# the bounds are tight. Its traces are kept as witness files only, because
# writing them as VCD took longer than the search.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 28
cover: vcd off

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --top hdo_grand_flow_formal hdo_pkg.sv hdo_grand_pkg.sv hdo_grand_ctrl_seq.sv hdo_grand_ctrl_result.sv hdo_grand_flow_formal.sv
prep -top hdo_grand_flow_formal

[files]
../../rtl/hdo_pkg.sv
../../rtl/hdo_grand_pkg.sv
../../rtl/hdo_grand_ctrl_seq.sv
../../rtl/hdo_grand_ctrl_result.sv
hdo_grand_flow_formal.sv
