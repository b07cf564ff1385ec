# Beat flow, banks and entry table of the combining buffer, built at two
# processes and four beats and proved by k-induction. Both prove tasks close,
# so their proofs are unbounded, and the depth is the induction length. The
# rules task proves the rules checker, which simulation binds as well. The flow
# task proves the harness's order, data and latency properties, and its depth
# exceeds the bound from s_axis to m_axis, because that proof follows a beat
# from its take. The lemmas tie the design's state to the shadows and are
# proved in each task that uses them. The cover task reaches a full output
# FIFO, a COMBINE held behind a packet of its own process, a release meeting a
# commit and each bound of the harness at its value, so the bounds are tight.

[tasks]
rules
flow
cover

[options]
rules: mode prove
rules: depth 6
flow: mode prove
flow: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top hdo_comb_flow_formal hdo_pkg.sv hdo_comb_pkg.sv hdo_reset_sync.sv hdo_ram_sp_model.sv hdo_ram_sp.sv hdo_comb_ingest.sv hdo_comb_store.sv hdo_comb_merge.sv hdo_comb_ctrl_regs.sv hdo_comb_ctrl_entry.sv hdo_comb_ctrl.sv hdo_comb_egress.sv hdo_comb_top.sv hdo_comb_rules_chk.sv hdo_comb_flow_formal.sv
prep -top hdo_comb_flow_formal
rules: select -set keep */u_top.u_rules_chk.a_* */u_top.u_rules_chk.g_* */l_reset */l_apb */l_hold_* */l_open* */l_packet */l_in_flight */l_commit */l_write_request */l_read_stage */l_write_s4 */l_queue */g_stage* */g_slot*
rules: chformal -assert -remove t:$check @keep %d
rules: chformal -cover -remove
flow: chformal -cover -remove
cover: chformal -assert -remove

[files]
../../rtl/hdo_pkg.sv
../../rtl/hdo_comb_pkg.sv
../../rtl/hdo_reset_sync.sv
../../rtl/hdo_ram_sp_model.sv
../../rtl/hdo_ram_sp.sv
../../rtl/hdo_comb_ingest.sv
../../rtl/hdo_comb_store.sv
../../rtl/hdo_comb_merge.sv
../../rtl/hdo_comb_ctrl_regs.sv
../../rtl/hdo_comb_ctrl_entry.sv
../../rtl/hdo_comb_ctrl.sv
../../rtl/hdo_comb_egress.sv
../../rtl/hdo_comb_top.sv
../../rtl/sva/hdo_comb_rules_chk.sv
hdo_comb_flow_formal.sv
