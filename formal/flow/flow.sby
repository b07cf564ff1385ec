# Job flow through the sequencer, result FIFO and serializer. The property
# directed engine closes without a depth, so the prove task is unbounded.
# The cover task reaches both completion bounds, which shows they are tight.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --top hdo_flow_formal hdo_pkg.sv hdo_ctrl_seq.sv hdo_ctrl_result.sv hdo_flow_formal.sv
prep -top hdo_flow_formal

[files]
../../rtl/hdo_pkg.sv
../../rtl/hdo_ctrl_seq.sv
../../rtl/hdo_ctrl_result.sv
hdo_flow_formal.sv
