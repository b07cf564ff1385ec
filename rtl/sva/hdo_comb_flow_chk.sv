// =============================================================================
// hdo_comb_flow_chk.sv : beat flow, stream rules, banks and latency
// =============================================================================

module hdo_comb_flow_chk
  import hdo_pkg::*;
  import hdo_comb_pkg::*;
#(
    parameter int ADDRESS_W = WORD_ADDR_W
) (
    input logic clk,
    input logic rst_n,

    input logic                    s_axis_tvalid,
    input logic                    s_axis_tready,
    input logic [      BEAT_W-1:0] s_axis_tdata,
    input logic                    s_axis_tlast,
    input logic [COMB_TUSER_W-1:0] s_axis_tuser,

    input logic              m_axis_tvalid,
    input logic              m_axis_tready,
    input logic [BEAT_W-1:0] m_axis_tdata,
    input logic              m_axis_tlast,
    input logic [DOWN_W-1:0] m_axis_tuser,

    input logic        ingest_all_token_valid_s0,
    // Packet end and entry decision are not part of the flow
    /* verilator lint_off UNUSEDSIGNAL */
    input comb_token_t ingest_all_token_s0,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                 merge_store_write_s3,
    input logic                 merge_store_bank_s3,
    input logic [ADDRESS_W-1:0] merge_store_addr_s3,
    input logic [  CODES_W-1:0] merge_store_codes_s3,

    input logic [COMB_BANKS-1:0]                bank_ce,
    input logic [COMB_BANKS-1:0]                bank_we,
    input logic [COMB_BANKS-1:0][ADDRESS_W-1:0] bank_addr,
    input logic [COMB_BANKS-1:0][   WORD_W-1:0] bank_wdata
);

  // A beat accepted in cycle t is pushed at the end of t + 3 and presented
  // in t + 4. Between s_axis and m_axis a beat waits in the input register
  // or holds one of the output credits. A beat taken on s_axis in cycle T
  // leaves by T + 11 while m_axis_tready is high from T on.
  localparam int LATENCY_BOUND = 4;
  localparam int LEAVE_BOUND = 11;
  localparam int INPUT_BEATS = 1;
  localparam int QUEUE_DEPTH = 16;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = QUEUE_W + 1;
  localparam int CYCLE_W = 16;
  localparam int KEY_W = PROC_W + NB_W;
  localparam int PENDING_STAGES = 3;

  // ---------------------------------------------------------------------------
  // Beat queue
  // ---------------------------------------------------------------------------
  // Beats are numbered in s_axis order. Each entry keeps the framing copied
  // to m_axis, the data of a beat forwarded bit for bit, and the cycle of
  // acceptance.
  logic [COUNT_W-1:0] taken_count;
  logic [COUNT_W-1:0] accepted_count;
  logic [COUNT_W-1:0] sent_count;
  logic [CYCLE_W-1:0] cycle;
  logic               beat_taken;
  logic               beat_accepted;
  logic               beat_sent;

  assign beat_taken    = s_axis_tvalid && s_axis_tready;
  assign beat_accepted = ingest_all_token_valid_s0 && ingest_all_token_s0.beat;
  assign beat_sent     = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count    <= '0;
      accepted_count <= '0;
      sent_count     <= '0;
      cycle          <= '0;
    end else begin
      cycle <= cycle + 1'b1;
      if (beat_taken) begin
        taken_count <= taken_count + 1'b1;
      end
      if (beat_accepted) begin
        accepted_count <= accepted_count + 1'b1;
      end
      if (beat_sent) begin
        sent_count <= sent_count + 1'b1;
      end
    end
  end

  logic [QUEUE_DEPTH-1:0]              queue_last;
  logic [QUEUE_DEPTH-1:0][ DOWN_W-1:0] queue_down;
  logic [QUEUE_DEPTH-1:0][ BEAT_W-1:0] queue_data;
  logic [QUEUE_DEPTH-1:0]              queue_pass;
  logic [QUEUE_DEPTH-1:0][CYCLE_W-1:0] queue_cycle;
  logic [QUEUE_DEPTH-1:0][CYCLE_W-1:0] queue_taken;
  logic [QUEUE_DEPTH-1:0]              queue_ready_held;
  logic [    QUEUE_W-1:0]              head;
  logic [    QUEUE_W-1:0]              next_accept;
  logic [    CYCLE_W-1:0]              head_age;

  assign head        = sent_count[QUEUE_W-1:0];
  assign next_accept = accepted_count[QUEUE_W-1:0];
  assign head_age    = cycle - queue_cycle[head];

  // Ready held: m_axis_tready has been high in every cycle since the take
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      queue_ready_held[entry] <= queue_ready_held[entry] && m_axis_tready;
    end
    if (beat_taken) begin
      queue_taken[taken_count[QUEUE_W-1:0]]      <= cycle;
      queue_ready_held[taken_count[QUEUE_W-1:0]] <= m_axis_tready;
      queue_last[taken_count[QUEUE_W-1:0]]       <= s_axis_tlast;
      queue_down[taken_count[QUEUE_W-1:0]]       <= s_axis_tuser[DOWN_W-1:0];
      queue_data[taken_count[QUEUE_W-1:0]]       <= s_axis_tdata;
    end
    if (beat_accepted) begin
      queue_pass[next_accept]  <= ingest_all_token_s0.pass;
      queue_cycle[next_accept] <= cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Exactly once, in order
  // ---------------------------------------------------------------------------
  a_input_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken_count - accepted_count <= COUNT_W'(INPUT_BEATS));

  a_accept_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_accepted |-> accepted_count != taken_count);

  a_accept_order :
  assert property (@(posedge clk) disable iff (!rst_n) beat_accepted |->
      ingest_all_token_s0.last == queue_last[next_accept] &&
      ingest_all_token_s0.down == queue_down[next_accept] &&
      ingest_all_token_s0.data == queue_data[next_accept]);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted_count - sent_count <= COUNT_W'(COMB_FIFO_DEPTH));

  a_no_phantom :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> sent_count != accepted_count);

  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |->
      m_axis_tlast == queue_last[head] && m_axis_tuser == queue_down[head]);

  a_out_pass_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && queue_pass[head] |-> m_axis_tdata == queue_data[head]);

  // ---------------------------------------------------------------------------
  // Stream rules
  // ---------------------------------------------------------------------------
  // A simulation that starts in reset sees no falling edge of it, so the
  // flops leave their start values only at the first rising edge
  bit past_first_edge;

  initial past_first_edge = 1'b0;

  always @(posedge clk) past_first_edge <= 1'b1;

  a_s_ready_in_reset :
  assert property (@(posedge clk) past_first_edge && !rst_n |-> !s_axis_tready);

  a_s_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_tready));

  a_s_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid);

  a_s_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> $stable(
      {s_axis_tdata, s_axis_tlast, s_axis_tuser}
  ));

  a_m_valid_in_reset :
  assert property (@(posedge clk) past_first_edge && !rst_n |-> !m_axis_tvalid);

  a_m_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axis_tvalid));

  a_m_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tlast, m_axis_tuser}
  ));

  a_m_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  a_m_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      {m_axis_tdata, m_axis_tlast, m_axis_tuser}
  ));

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic [     KEY_W-1:0] read_key_s0;
  logic [COMB_BANKS-1:0] read_s0;
  logic [COMB_BANKS-1:0] write_s3;

  assign read_key_s0 = {ingest_all_token_s0.job.proc, ingest_all_token_s0.index};

  always_comb begin
    for (int bank = 0; bank < COMB_BANKS; bank++) begin
      read_s0[bank] = ingest_all_token_valid_s0 && ingest_all_token_s0.read &&
          (ingest_all_token_s0.index[0] == bank[0]);
      write_s3[bank] = merge_store_write_s3 && (merge_store_bank_s3 == bank[0]);
    end
  end

  for (genvar bank = 0; bank < COMB_BANKS; bank++) begin : g_bank
    // Both requests would meet on the bank's pins in the next cycle
    a_bank_read_or_write :
    assert property (@(posedge clk) disable iff (!rst_n) !(read_s0[bank] && write_s3[bank]));

    a_write_issued :
    assert property (@(posedge clk) disable iff (!rst_n) write_s3[bank] |=>
        bank_ce[bank] && bank_we[bank] && bank_addr[bank] == $past(
        merge_store_addr_s3
    ) && bank_wdata[bank][CODES_W-1:0] == $past(
        merge_store_codes_s3
    ));
  end

  // Writes of the tokens in s1 to s3, by process and beat
  logic [PENDING_STAGES-1:0]            pending_write;
  logic [PENDING_STAGES-1:0][KEY_W-1:0] pending_key;
  logic [PENDING_STAGES-1:0]            pending_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_write <= '0;
    end else begin
      pending_write <= {
        pending_write[PENDING_STAGES-2:0], ingest_all_token_valid_s0 && ingest_all_token_s0.write
      };
    end
  end

  always_ff @(posedge clk) begin
    pending_key <= {pending_key[PENDING_STAGES-2:0], read_key_s0};
  end

  always_comb begin
    for (int stage = 0; stage < PENDING_STAGES; stage++) begin
      pending_hit[stage] = pending_write[stage] && pending_key[stage] == read_key_s0;
    end
  end

  a_no_read_pending_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_all_token_valid_s0 && ingest_all_token_s0.read |-> pending_hit == '0);

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  // Output clear: m_axis_tready has been high since the output was last
  // empty, so no backlog from an earlier stall sits ahead of the head beat
  logic output_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_clear <= 1'b1;
    end else begin
      output_clear <= !m_axis_tvalid || (output_clear && m_axis_tready);
    end
  end

  a_latency_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && output_clear |-> head_age <= CYCLE_W'(LATENCY_BOUND));

  a_output_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_count != accepted_count && head_age >= CYCLE_W'(LATENCY_BOUND) |-> m_axis_tvalid);

  for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_leave
    logic [QUEUE_W-1:0] offset;
    logic               waiting;

    // The offset from the head wraps with the ring, so it is formed in the
    // ring's width before it is widened
    assign offset  = QUEUE_W'(entry) - head;
    assign waiting = COUNT_W'(offset) < taken_count - sent_count;

    a_leave_bound :
    assert property (@(posedge clk) disable iff (!rst_n) waiting && queue_ready_held[entry] |->
        cycle - queue_taken[entry] <= CYCLE_W'(LEAVE_BOUND));
  end

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      accepted_count - sent_count == COUNT_W'(COMB_FIFO_DEPTH));

  c_latency_at_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && output_clear && head_age == CYCLE_W'(LATENCY_BOUND));

endmodule

bind hdo_comb_top hdo_comb_flow_chk #(
    .ADDRESS_W(ADDRESS_W)
) u_flow_chk (
    .clk                      (clk),
    .rst_n                    (rst_n_sync),
    .s_axis_tvalid            (s_axis_tvalid),
    .s_axis_tready            (s_axis_tready),
    .s_axis_tdata             (s_axis_tdata),
    .s_axis_tlast             (s_axis_tlast),
    .s_axis_tuser             (s_axis_tuser),
    .m_axis_tvalid            (m_axis_tvalid),
    .m_axis_tready            (m_axis_tready),
    .m_axis_tdata             (m_axis_tdata),
    .m_axis_tlast             (m_axis_tlast),
    .m_axis_tuser             (m_axis_tuser),
    .ingest_all_token_valid_s0(ingest_all_token_valid_s0),
    .ingest_all_token_s0      (ingest_all_token_s0),
    .merge_store_write_s3     (merge_store_write_s3),
    .merge_store_bank_s3      (merge_store_bank_s3),
    .merge_store_addr_s3      (merge_store_addr_s3),
    .merge_store_codes_s3     (merge_store_codes_s3),
    .bank_ce                  (u_store.bank_ce),
    .bank_we                  (u_store.bank_we),
    .bank_addr                (u_store.bank_addr),
    .bank_wdata               (u_store.bank_wdata)
);
