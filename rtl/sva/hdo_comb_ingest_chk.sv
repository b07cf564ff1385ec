// =============================================================================
// hdo_comb_ingest_chk.sv : combining buffer admission assertions
// =============================================================================

module hdo_comb_ingest_chk
  import hdo_pkg::*;
  import hdo_comb_pkg::*;
#(
    parameter  int PROCS     = COMB_PROCS,
    parameter  int BEATS_MAX = COMB_BEATS_MAX,
    localparam int INDEX_W   = comb_index_w(BEATS_MAX),
    localparam int PROCESS_W = comb_process_w(PROCS),
    localparam int ADDRESS_W = comb_word_addr_w(PROCS, BEATS_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic                    s_axis_tvalid,
    input logic                    s_axis_tready,
    input logic [COMB_TUSER_W-1:0] s_axis_tuser,

    input comb_entry_t [PROCS-1:0] ctrl_ingest_entry,
    input logic        [PROCS-1:0] ctrl_ingest_busy,
    input logic                    egress_ingest_pop,

    input logic        ingest_all_token_valid_s0,
    input comb_token_t ingest_all_token_s0,

    input logic                 ingest_store_read_s0,
    input logic                 ingest_store_bank_s0,
    input logic [ADDRESS_W-1:0] ingest_store_addr_s0,

    // internal state
    input logic                                      hold_valid,
    input logic                                      request_valid,
    input logic      [                   BEAT_W-1:0] hold_data,
    input logic      [                   DOWN_W-1:0] hold_down,
    input logic                                      hold_last,
    input comb_job_t                                 hold_job,
    input logic      [                    PROCS-1:0] hold_proc_onehot,
    input logic                                      hold_cut,
    input logic                                      hold_start,
    input logic                                      hold_packet,
    input logic                                      hold_outside,
    input logic                                      hold_bank,
    input logic                                      hold_packet_access,
    input logic                                      packet_open,
    input logic      [                  INDEX_W-1:0] packet_index,
    input logic      [                     NB_W-1:0] packet_nb_m1,
    input logic                                      packet_read,
    input logic                                      packet_write,
    input logic                                      packet_final,
    input logic      [$clog2(COMB_FIFO_DEPTH+1)-1:0] credit_q,
    input logic                                      credit_avail
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Shorthand
  // ---------------------------------------------------------------------------
  logic        token_valid;
  comb_token_t token;
  logic        beat_taken;
  logic        close_taken;
  logic        held_sof;
  comb_tuser_t in_user;

  assign token       = ingest_all_token_s0;
  assign token_valid = ingest_all_token_valid_s0;
  assign beat_taken  = token_valid && token.beat;
  assign close_taken = token_valid && !token.beat;
  assign held_sof    = hold_down[0];
  assign in_user     = comb_tuser_t'(s_axis_tuser);

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // Cycle parity from the end of reset, the packet seen in the token stream
  // and the credit count, each rebuilt from the ports
  logic      settled;
  logic      cycle_phase;
  int        credits;
  logic      open;
  int        open_index;
  comb_job_t open_job;
  logic      open_read;
  logic      open_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled     <= 1'b0;
      cycle_phase <= 1'b0;
      credits     <= COMB_FIFO_DEPTH;
      open        <= 1'b0;
      open_index  <= 0;
      open_job    <= '0;
      open_read   <= 1'b0;
      open_write  <= 1'b0;
    end else begin
      settled     <= 1'b1;
      cycle_phase <= !cycle_phase;
      credits     <= credits - int'(beat_taken) + int'(egress_ingest_pop);
      if (token_valid) begin
        if (token.first) begin
          open       <= !token.end_packet;
          open_index <= 1;
          open_job   <= token.job;
          open_read  <= token.read;
          open_write <= token.write;
        end else if (token.end_packet) begin
          open <= 1'b0;
        end else if (open) begin
          open_index <= open_index + 1;
        end
      end
    end
  end

  // Admission conditions of the held beat, from the specification's rules
  logic            held_entry_valid;
  logic [NB_W-1:0] held_entry_nb_m1;
  logic            held_uses_entry;
  logic            held_copy_used;
  logic            held_needs_bank;
  logic            held_bank_ok;
  logic            held_busy;
  logic            held_allowed;

  assign held_entry_valid = ctrl_ingest_entry[hold_job.proc].valid;
  assign held_entry_nb_m1 = ctrl_ingest_entry[hold_job.proc].nb_m1;
  assign held_uses_entry = hold_job.op inside {OP_COMBINE, OP_FINAL};
  assign held_copy_used  = held_uses_entry && held_entry_valid &&
      (held_entry_nb_m1 == hold_job.nb_m1);
  assign held_needs_bank = held_sof ?
      (hold_job.op inside {OP_STORE, OP_COMBINE}) || held_copy_used :
      open && (open_read || open_write);
  assign held_bank_ok = held_sof ? !cycle_phase : (cycle_phase == open_index[0]);
  assign held_busy = held_sof && held_uses_entry && ctrl_ingest_busy[hold_job.proc];
  assign held_allowed    = hold_valid && !(held_sof && open) && (credits > 0) &&
      (!held_needs_bank || held_bank_ok) && !held_busy;

  // ---------------------------------------------------------------------------
  // Stream handshake
  // ---------------------------------------------------------------------------
  a_tready_in_reset :
  assert property (@(negedge clk) disable iff (1'b0) !rst_n |-> !s_axis_tready);

  a_tready_known :
  assert property (!$isunknown(s_axis_tready));

  a_no_overwrite :
  assert property (hold_valid && !beat_taken |-> !s_axis_tready);

  a_hold_kept :
  assert property (hold_valid && !beat_taken |=> hold_valid && $stable(
      hold_data
  ) && $stable(
      hold_down
  ) && $stable(
      hold_last
  ) && $stable(
      hold_job
  ));

  a_ready_when_empty :
  assert property (settled && !hold_valid |-> s_axis_tready);

  a_load_kinds :
  assert property (s_axis_tvalid && s_axis_tready |=> hold_valid && held_sof == $past(
      in_user.down[0]
  ) && hold_job == $past(
      in_user.job
  ));

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  a_token_from_hold :
  assert property (token_valid |-> hold_valid);

  a_token_known :
  assert property (token_valid |-> !$isunknown(token));

  a_admit_when_allowed :
  assert property (held_allowed |-> beat_taken);

  a_close_at_once :
  assert property (hold_valid && held_sof && open |-> close_taken);

  a_bank_phase :
  assert property (token_valid && (token.read || token.write) |-> cycle_phase == token.index[0]);

  a_credit_range :
  assert property (credits >= 0 && credits <= COMB_FIFO_DEPTH && int'(credit_q) == credits);

  a_credit_flag :
  assert property (credit_avail == (credit_q != '0));

  a_beat_has_credit :
  assert property (beat_taken |-> credits > 0);

  a_interlock :
  assert property (token_valid && token.first && token.job.op inside {OP_COMBINE, OP_FINAL} |->
      !ctrl_ingest_busy[token.job.proc]);

  a_entry_decision :
  assert property (token_valid && token.first |-> token.copy == (
      !(token.job.op inside {OP_COMBINE, OP_FINAL}) ? COPY_NONE :
      !ctrl_ingest_entry[token.job.proc].valid ? COPY_MISSING :
      (ctrl_ingest_entry[token.job.proc].nb_m1 == token.job.nb_m1) ? COPY_USED : COPY_MISMATCH));

  // ---------------------------------------------------------------------------
  // Packets in the token stream
  // ---------------------------------------------------------------------------
  a_first_is_sof :
  assert property (beat_taken |-> token.first == token.down[0]);

  a_first_when_closed :
  assert property (token_valid && token.first |-> !open);

  a_end_inside :
  assert property (token_valid && token.end_packet |-> open || token.first);

  a_close_shape :
  assert property (close_taken |-> open && held_sof && token.end_packet && token.frame_error &&
      !token.read && !token.write && !token.pass && !token.first && token.job == open_job &&
      !token.last && token.data == '0 && token.down == '0);

  a_close_keeps_sof :
  assert property (close_taken |=> hold_valid && held_sof && !close_taken);

  a_first_end :
  assert property (token_valid && token.first |->
      token.index == '0 && token.job == hold_job &&
      token.end_packet == (token.last || token.job.nb_m1 == '0) &&
      token.frame_error == (token.last != (token.job.nb_m1 == '0)));

  a_packet_beat :
  assert property (beat_taken && open |->
      token.job == open_job && int'(token.index) == open_index &&
      token.read == open_read && token.write == open_write &&
      token.end_packet == (token.last || token.index == token.job.nb_m1) &&
      token.frame_error == (token.last != (token.index == token.job.nb_m1)));

  a_packet_flags :
  assert property (token_valid && token.first |->
      token.read == (token.copy == COPY_USED) &&
      token.write == (token.job.op inside {OP_STORE, OP_COMBINE}) &&
      token.pass == (token.job.op == OP_PASS));

  a_read_write_range :
  assert property (token_valid && (token.read || token.write) |->
      token.beat && !token.pass && token.index <= token.job.nb_m1 && (open || token.first));

  a_outside_passes :
  assert property (beat_taken && !token.first && !open |->
      token.pass && !token.read && !token.write && !token.end_packet && !token.frame_error);

  // ---------------------------------------------------------------------------
  // Values worked out on entry
  // ---------------------------------------------------------------------------
  a_hold_kind :
  assert property (hold_valid |->
      hold_cut == (held_sof && packet_open) && hold_start == (held_sof && !packet_open) &&
      hold_packet == (!held_sof && packet_open) && hold_outside == (!held_sof && !packet_open));

  a_hold_decode :
  assert property (hold_valid |-> hold_proc_onehot == (PROCS'(1) << hold_job.proc));

  a_hold_bank :
  assert property (hold_valid && hold_packet |->
      hold_bank == packet_index[0] && hold_packet_access == (packet_read || packet_write));

  a_hold_bank_start :
  assert property (hold_valid && hold_start |-> !hold_bank);

  a_packet_final :
  assert property (packet_open |-> packet_final == (NB_W'(packet_index) == packet_nb_m1));

  // ---------------------------------------------------------------------------
  // Bank read request
  // ---------------------------------------------------------------------------
  a_request_valid :
  assert property (request_valid == hold_valid);

  a_read_request :
  assert property (ingest_store_read_s0 == (token_valid && token.read) &&
      (!ingest_store_read_s0 || (ingest_store_bank_s0 == token.index[0] &&
      ingest_store_addr_s0 == {token.job.proc[PROCESS_W-1:0], token.index[INDEX_W-1:1]})));

  a_packet_open :
  assert property (packet_open == open);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_frame_tlast_early :
  cover property (beat_taken && token.end_packet && token.frame_error && token.last);

  c_frame_no_tlast :
  cover property (beat_taken && token.end_packet && token.frame_error && !token.last);

  c_frame_cut :
  cover property (close_taken);

  c_close_then_start :
  cover property (close_taken ##1 token_valid && token.first);

  c_phase_slip :
  cover property (hold_valid && !(held_sof && open) && credits > 0 && !held_busy &&
      held_needs_bank && !held_bank_ok);

  c_credits_exhausted :
  cover property (hold_valid && credits == 0);

  c_interlock_hold :
  cover property (hold_valid && held_busy && !open);

  c_copy_used :
  cover property (token_valid && token.first && token.copy == COPY_USED);

  c_copy_mismatch :
  cover property (token_valid && token.first && token.copy == COPY_MISMATCH);

  c_copy_missing :
  cover property (token_valid && token.first && token.copy == COPY_MISSING);

  c_beats_back_to_back :
  cover property (beat_taken ##1 beat_taken ##1 beat_taken ##1 beat_taken);

  c_tail_passed :
  cover property (beat_taken && !token.first && !open && !token.down[0]);

endmodule

bind hdo_comb_ingest hdo_comb_ingest_chk #(
    .PROCS    (PROCS),
    .BEATS_MAX(BEATS_MAX)
) u_comb_ingest_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .s_axis_tvalid            (s_axis_tvalid),
    .s_axis_tready            (s_axis_tready),
    .s_axis_tuser             (s_axis_tuser),
    .ctrl_ingest_entry        (ctrl_ingest_entry),
    .ctrl_ingest_busy         (ctrl_ingest_busy),
    .egress_ingest_pop        (egress_ingest_pop),
    .ingest_all_token_valid_s0(ingest_all_token_valid_s0),
    .ingest_all_token_s0      (ingest_all_token_s0),
    .ingest_store_read_s0     (ingest_store_read_s0),
    .ingest_store_bank_s0     (ingest_store_bank_s0),
    .ingest_store_addr_s0     (ingest_store_addr_s0),
    .hold_valid               (hold_valid),
    .request_valid            (request_valid),
    .hold_data                (hold_data),
    .hold_down                (hold_down),
    .hold_last                (hold_last),
    .hold_job                 (hold_job),
    .hold_proc_onehot         (hold_proc_onehot),
    .hold_cut                 (hold_cut),
    .hold_start               (hold_start),
    .hold_packet              (hold_packet),
    .hold_outside             (hold_outside),
    .hold_bank                (hold_bank),
    .hold_packet_access       (hold_packet_access),
    .packet_open              (packet_open),
    .packet_index             (packet_index),
    .packet_nb_m1             (packet_job.nb_m1),
    .packet_read              (packet_read),
    .packet_write             (packet_write),
    .packet_final             (packet_final),
    .credit_q                 (credit_q),
    .credit_avail             (credit_avail)
);
