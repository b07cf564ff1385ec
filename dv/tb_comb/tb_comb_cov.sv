// =============================================================================
// tb_comb_cov.sv : combining buffer cover points of the test plan
// =============================================================================

module tb_comb_cov
  import hdo_comb_pkg::*;
  import tb_comb_pkg::*;
(
    input logic      clk,
    input tb_cover_t seen
);

  // ---------------------------------------------------------------------------
  // Operations on each kind of entry
  // ---------------------------------------------------------------------------
  logic pass_admitted;
  logic store_admitted;
  logic combine_admitted;
  logic final_admitted;

  assign pass_admitted    = seen.admit && seen.op == OP_PASS;
  assign store_admitted   = seen.admit && seen.op == OP_STORE;
  assign combine_admitted = seen.admit && seen.op == OP_COMBINE;
  assign final_admitted   = seen.admit && seen.op == OP_FINAL;

  c_pass_on_valid :
  cover property (@(posedge clk) pass_admitted && seen.entry == ENTRY_SAME_NB);
  c_pass_on_invalid :
  cover property (@(posedge clk) pass_admitted && seen.entry == ENTRY_INVALID);
  c_pass_on_mismatch :
  cover property (@(posedge clk) pass_admitted && seen.entry == ENTRY_OTHER_NB);
  c_store_on_valid :
  cover property (@(posedge clk) store_admitted && seen.entry == ENTRY_SAME_NB);
  c_store_on_invalid :
  cover property (@(posedge clk) store_admitted && seen.entry == ENTRY_INVALID);
  c_store_on_mismatch :
  cover property (@(posedge clk) store_admitted && seen.entry == ENTRY_OTHER_NB);
  c_combine_on_valid :
  cover property (@(posedge clk) combine_admitted && seen.entry == ENTRY_SAME_NB);
  c_combine_on_invalid :
  cover property (@(posedge clk) combine_admitted && seen.entry == ENTRY_INVALID);
  c_combine_on_mismatch :
  cover property (@(posedge clk) combine_admitted && seen.entry == ENTRY_OTHER_NB);
  c_final_on_valid :
  cover property (@(posedge clk) final_admitted && seen.entry == ENTRY_SAME_NB);
  c_final_on_invalid :
  cover property (@(posedge clk) final_admitted && seen.entry == ENTRY_INVALID);
  c_final_on_mismatch :
  cover property (@(posedge clk) final_admitted && seen.entry == ENTRY_OTHER_NB);

  // ---------------------------------------------------------------------------
  // Release meetings
  // ---------------------------------------------------------------------------
  c_release_at_admission :
  cover property (@(posedge clk) seen.meet[MeetAdmit]);
  c_release_at_commit :
  cover property (@(posedge clk) seen.meet[MeetCommit]);
  c_release_two_in_flight :
  cover property (@(posedge clk) seen.meet[MeetTwo]);
  c_release_at_other_commit :
  cover property (@(posedge clk) seen.meet[MeetOther]);

  // ---------------------------------------------------------------------------
  // Flow and memory
  // ---------------------------------------------------------------------------
  c_phase_slip :
  cover property (@(posedge clk) seen.phase_slip);
  c_credits_exhausted :
  cover property (@(posedge clk) seen.credits_out);
  c_parity_half0 :
  cover property (@(posedge clk) seen.parity[0]);
  c_parity_half1 :
  cover property (@(posedge clk) seen.parity[1]);

  // ---------------------------------------------------------------------------
  // Packet sizes and frame errors
  // ---------------------------------------------------------------------------
  c_nb_1 :
  cover property (@(posedge clk) seen.admit && seen.nb_one && seen.op != OP_PASS);
  c_nb_32 :
  cover property (@(posedge clk) seen.admit && seen.nb_max && seen.op != OP_PASS);
  c_frame_tlast_early :
  cover property (@(posedge clk) seen.frame[FRAME_SHORT-1]);
  c_frame_no_tlast :
  cover property (@(posedge clk) seen.frame[FRAME_NO_LAST-1]);
  c_frame_cut_by_sof :
  cover property (@(posedge clk) seen.frame[FRAME_CUT-1]);

  // ---------------------------------------------------------------------------
  // Output scaling
  // ---------------------------------------------------------------------------
  // A lane at the limit is at the largest magnitude that its SHIFT can give,
  // 31 for SHIFT 0 to 2 and 16 for SHIFT 3.
  c_shift_0 :
  cover property (@(posedge clk) seen.shift_seen[0]);
  c_shift_1 :
  cover property (@(posedge clk) seen.shift_seen[1]);
  c_shift_2 :
  cover property (@(posedge clk) seen.shift_seen[2]);
  c_shift_3 :
  cover property (@(posedge clk) seen.shift_seen[3]);
  c_shift_0_at_limit :
  cover property (@(posedge clk) seen.shift_limit[0]);
  c_shift_1_at_limit :
  cover property (@(posedge clk) seen.shift_limit[1]);
  c_shift_2_at_limit :
  cover property (@(posedge clk) seen.shift_limit[2]);
  c_shift_3_at_limit :
  cover property (@(posedge clk) seen.shift_limit[3]);

endmodule
