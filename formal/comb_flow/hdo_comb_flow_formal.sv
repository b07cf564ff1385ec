// =============================================================================
// hdo_comb_flow_formal.sv : combining buffer beat flow proof harness
// =============================================================================

module hdo_comb_flow_formal
  import hdo_pkg::*;
  import hdo_comb_pkg::*;
#(
    parameter int PROCS     = 2,
    parameter int BEATS_MAX = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_axis_tvalid,
    input logic [      BEAT_W-1:0] s_axis_tdata,
    input logic                    s_axis_tlast,
    input logic [COMB_TUSER_W-1:0] s_axis_tuser,
    input logic                    m_axis_tready,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [  APB_STRB_W-1:0] pstrb,
    input logic [             2:0] pprot,
    input logic                    watch_pick
);

  // A beat accepted in cycle A is presented by A + 4 while m_axis_tready has
  // been high since the output FIFO was last empty. A beat taken on s_axis in
  // cycle T leaves by T + 11 while m_axis_tready is high from T on.
  localparam int LATENCY_BOUND = 4;
  localparam int LEAVE_BOUND = 11;

  localparam int NUMBER_W = 4;
  localparam int AGE_W = 5;
  localparam int INPUT_BEATS = 1;
  localparam int RESET_CYCLES = 2;
  localparam int PROCESS_W = comb_process_w(PROCS);
  localparam int INDEX_W = comb_index_w(BEATS_MAX);
  localparam int SLOTS = COMB_QUEUE_DEPTH;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int STAGES = 4;

  typedef logic [PROCESS_W+INDEX_W-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                  s_axis_tready;
  logic                  m_axis_tvalid;
  logic [    BEAT_W-1:0] m_axis_tdata;
  logic                  m_axis_tlast;
  logic [    DOWN_W-1:0] m_axis_tuser;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  hdo_comb_top #(
      .PROCS    (PROCS),
      .BEATS_MAX(BEATS_MAX)
  ) u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // The logic leaves reset two cycles after rst_n rises
  logic running;

  assign running = u_top.rst_n_sync;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Reset is held low for the first two cycles only. The sources keep to
  // AXI4-Stream and APB4, and a start of frame names a process and a length
  // that the small build holds. Everything else, m_axis_tready included, is
  // free in every cycle.
  comb_tuser_t                                        in_user;
  logic        [          $clog2(RESET_CYCLES+1)-1:0] reset_count = '0;
  logic                                               s_waiting;
  logic        [               BEAT_W+COMB_TUSER_W:0] s_previous;
  logic                                               apb_pending;
  logic        [APB_ADDR_W+APB_DATA_W+APB_STRB_W+3:0] apb_previous;

  assign in_user = comb_tuser_t'(s_axis_tuser);

  always_ff @(posedge clk) begin
    if (reset_count != RESET_CYCLES) begin
      reset_count <= reset_count + 1'b1;
    end
    s_waiting    <= rst_n && s_axis_tvalid && !s_axis_tready;
    s_previous   <= {s_axis_tdata, s_axis_tlast, s_axis_tuser};
    apb_pending  <= psel && !(penable && pready);
    apb_previous <= {paddr, pwdata, pstrb, pprot, pwrite};
  end

  always_comb begin
    assume (rst_n == (reset_count == RESET_CYCLES));
    if (!rst_n) begin
      assume (!s_axis_tvalid);
    end
    if (s_waiting) begin
      assume (s_axis_tvalid && {s_axis_tdata, s_axis_tlast, s_axis_tuser} == s_previous);
    end
    if (s_axis_tvalid && in_user.down[0]) begin
      assume (int'(in_user.job.proc) < PROCS && int'(in_user.job.nb_m1) < BEATS_MAX);
    end
    if (apb_pending) begin
      assume (psel && penable && {paddr, pwdata, pstrb, pprot, pwrite} == apb_previous);
    end else begin
      assume (!penable);
    end
  end

  // ---------------------------------------------------------------------------
  // Beat numbers
  // ---------------------------------------------------------------------------
  // Beats are numbered in s_axis order, and the numbers of the beats accepted
  // into the pipeline and sent on m_axis must follow the same order
  logic [NUMBER_W-1:0] taken_number;
  logic [NUMBER_W-1:0] accepted_number;
  logic [NUMBER_W-1:0] sent_number;
  logic                beat_taken;
  logic                beat_accepted;
  logic                beat_sent;

  assign beat_taken    = s_axis_tvalid && s_axis_tready;
  assign beat_accepted = u_top.ingest_all_token_valid_s0 && u_top.ingest_all_token_s0.beat;
  assign beat_sent     = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk) begin
    if (!running) begin
      taken_number    <= '0;
      accepted_number <= '0;
      sent_number     <= '0;
    end else begin
      taken_number    <= taken_number + NUMBER_W'(beat_taken);
      accepted_number <= accepted_number + NUMBER_W'(beat_accepted);
      sent_number     <= sent_number + NUMBER_W'(beat_sent);
    end
  end

  // Output clear: m_axis_tready has been high since the output was last empty
  logic output_clear;

  always_ff @(posedge clk) begin
    if (!running) begin
      output_clear <= 1'b1;
    end else begin
      output_clear <= !m_axis_tvalid || (output_clear && m_axis_tready);
    end
  end

  // ---------------------------------------------------------------------------
  // Watched beat
  // ---------------------------------------------------------------------------
  // Any one beat of the trace is watched, picked by a free input when it is
  // taken. Its framing and data are kept, and whether it is forwarded bit for
  // bit is read from the rules checker's shadow when it is accepted.
  logic                watch_armed;
  logic                watch_accepted;
  logic                watch_sent;
  logic [NUMBER_W-1:0] watch_number;
  logic                watch_last;
  logic [  DOWN_W-1:0] watch_down;
  logic [  BEAT_W-1:0] watch_data;
  logic                watch_pass;
  logic                watch_ready_held;
  logic [   AGE_W-1:0] take_age;
  logic [   AGE_W-1:0] accept_age;
  logic                watch_take;
  logic                watch_accept;
  logic                watch_send;
  logic                watch_head;
  logic                accept_pass;

  assign watch_take = beat_taken && watch_pick && !watch_armed;
  assign watch_accept = beat_accepted && watch_armed && !watch_accepted &&
      accepted_number == watch_number;
  assign watch_send = beat_sent && watch_armed && !watch_sent && sent_number == watch_number;
  assign watch_head = watch_armed && !watch_sent && sent_number == watch_number;
  assign accept_pass = !(u_top.u_rules_chk.start && u_top.u_rules_chk.held_op != OP_PASS) &&
      !(u_top.u_rules_chk.continuing && u_top.u_rules_chk.open_op != OP_PASS);

  always_ff @(posedge clk) begin
    if (!running) begin
      watch_armed    <= 1'b0;
      watch_accepted <= 1'b0;
      watch_sent     <= 1'b0;
    end else begin
      if (watch_take) begin
        watch_armed      <= 1'b1;
        watch_number     <= taken_number;
        watch_last       <= s_axis_tlast;
        watch_down       <= in_user.down;
        watch_data       <= s_axis_tdata;
        watch_ready_held <= m_axis_tready;
        take_age         <= AGE_W'(1);
      end else if (watch_armed) begin
        watch_ready_held <= watch_ready_held && m_axis_tready;
        take_age         <= take_age + AGE_W'(take_age != '1);
      end
      if (watch_accept) begin
        watch_accepted <= 1'b1;
        watch_pass     <= accept_pass;
        accept_age     <= AGE_W'(1);
      end else if (watch_accepted) begin
        accept_age <= accept_age + AGE_W'(accept_age != '1);
      end
      if (watch_send) begin
        watch_sent <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (running) begin
      // Exactly once, in order
      p_input_bound : assert (taken_number - accepted_number <= NUMBER_W'(INPUT_BEATS));
      p_credit_bound : assert (accepted_number - sent_number <= NUMBER_W'(COMB_FIFO_DEPTH));
      p_accept_after_take : assert (!beat_accepted || accepted_number != taken_number);
      p_no_phantom : assert (!m_axis_tvalid || sent_number != accepted_number);
      if (m_axis_tvalid && watch_head) begin
        p_out_order : assert (m_axis_tlast == watch_last && m_axis_tuser == watch_down);
        p_out_pass_data : assert (!watch_pass || m_axis_tdata == watch_data);
      end

      // Bounds
      if (watch_head && watch_accepted && m_axis_tvalid && output_clear) begin
        p_latency_bound : assert (accept_age <= AGE_W'(LATENCY_BOUND));
      end
      if (watch_head && watch_accepted && accept_age >= AGE_W'(LATENCY_BOUND)) begin
        p_output_not_idle : assert (m_axis_tvalid);
      end
      if (watch_armed && !watch_sent && watch_ready_held) begin
        p_leave_bound : assert (take_age <= AGE_W'(LEAVE_BOUND));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  // Induction needs the design's state tied to the shadow's. Each lemma is
  // proved along with the properties and names design state that a
  // reachable trace keeps in step with the shadow.
  // Lane pipeline and output FIFO. The FIFO holds the beats numbered from
  // sent_number on, and s3, s2 and s1 the next ones in turn.
  logic           [  STAGES-1:0]               stage_valid;
  comb_token_t    [  STAGES-1:0]               stage_token;
  logic           [  STAGES-1:0]               stage_beat;
  logic           [  STAGES-1:0][NUMBER_W-1:0] stage_position;
  logic           [NUMBER_W-1:0]               in_pipeline;
  logic           [NUMBER_W-1:0]               fifo_count;
  logic           [NUMBER_W-1:0]               watch_offset;
  logic                                        watch_live;
  comb_out_beat_t                              fifo_beat;

  assign stage_valid = {
    u_top.u_merge.valid_s3, u_top.u_merge.valid_s2, u_top.u_merge.valid_s1, 1'b0
  };
  assign stage_token = {
    u_top.u_merge.token_s3, u_top.u_merge.token_s2, u_top.u_merge.token_s1, comb_token_t'('0)
  };

  always_comb begin
    fifo_count     = NUMBER_W'(u_top.u_egress.count);
    in_pipeline    = '0;
    stage_beat     = '0;
    stage_position = '0;
    for (int stage = STAGES - 1; stage >= 1; stage--) begin
      stage_beat[stage]     = stage_valid[stage] && stage_token[stage].beat;
      stage_position[stage] = fifo_count + in_pipeline;
      in_pipeline           = in_pipeline + NUMBER_W'(stage_beat[stage]);
    end
    watch_offset = watch_number - sent_number;
    watch_live   = watch_armed && !watch_sent;
    fifo_beat    = u_top.u_egress.beats[u_top.u_egress.read_pointer+watch_offset[2:0]];
  end

  // Shadow views: end tokens ahead of each stage, and the queued packets
  // that are the youngest or the oldest of their process
  logic [  SLOT_W:0]             ends_in_stages;
  logic [STAGES-1:0][  SLOT_W:0] older_packets;
  logic [ SLOTS-1:0]             slot_queued;
  logic [ SLOTS-1:0]             slot_youngest;
  logic [ SLOTS-1:0]             slot_oldest;
  logic [ SLOTS-1:0][SLOT_W-1:0] slot_position;
  logic [SLOT_W-1:0]             open_slot;

  always_comb begin
    ends_in_stages = '0;
    for (int stage = STAGES - 1; stage >= 0; stage--) begin
      older_packets[stage] = ends_in_stages;
      ends_in_stages = ends_in_stages + (SLOT_W + 1)'(u_top.u_rules_chk.end_stages[stage]);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_position[slot] = SLOT_W'(slot) - u_top.u_rules_chk.head;
      slot_queued[slot]   = (SLOT_W + 1)'(slot_position[slot]) < u_top.u_rules_chk.count;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_youngest[slot] = slot_queued[slot];
      slot_oldest[slot]   = slot_queued[slot];
      for (int other = 0; other < SLOTS; other++) begin
        if (other != slot && slot_queued[other] &&
            u_top.u_rules_chk.slots[other].proc == u_top.u_rules_chk.slots[slot].proc) begin
          if (slot_position[other] > slot_position[slot]) slot_youngest[slot] = 1'b0;
          if (slot_position[other] < slot_position[slot]) slot_oldest[slot] = 1'b0;
        end
      end
    end
    open_slot = u_top.u_rules_chk.tail - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (running) begin
      // Reset has ended for good
      l_reset :
      assert (rst_n && u_top.u_reset_sync.sync_stage && u_top.u_reset_sync.ram_stages == 2'b11);

      // APB completer
      l_apb :
      assert (u_top.u_ctrl.u_regs.pready == u_top.u_ctrl.u_regs.busy &&
              (!pready || (psel && penable && apb_pending &&
                           u_top.u_ctrl.u_regs.write_ok == (pwrite && u_top.u_ctrl.u_regs.mapped) &&
                           u_top.u_ctrl.u_regs.pslverr_q == !u_top.u_ctrl.u_regs.mapped)));

      // Input register
      l_hold_valid : assert (u_top.u_ingest.hold_valid == u_top.u_rules_chk.held_valid);
      l_hold_request : assert (u_top.u_ingest.request_valid == u_top.u_ingest.hold_valid);
      if (u_top.u_rules_chk.held_valid) begin
        l_hold_frame :
        assert (u_top.u_ingest.hold_down[0] == u_top.u_rules_chk.held_sof &&
                u_top.u_ingest.hold_last == u_top.u_rules_chk.held_last);
        l_hold_kind :
        assert (u_top.u_ingest.hold_cut == (u_top.u_rules_chk.held_sof && u_top.u_rules_chk.open) &&
                u_top.u_ingest.hold_start == (u_top.u_rules_chk.held_sof && !u_top.u_rules_chk.open) &&
                u_top.u_ingest.hold_packet == (!u_top.u_rules_chk.held_sof && u_top.u_rules_chk.open) &&
                u_top.u_ingest.hold_outside == (!u_top.u_rules_chk.held_sof && !u_top.u_rules_chk.open));
        if (u_top.u_rules_chk.held_sof) begin
          l_hold_job :
          assert (u_top.u_ingest.hold_job.proc == PROC_W'(u_top.u_rules_chk.held_proc) &&
                  u_top.u_ingest.hold_job.op == u_top.u_rules_chk.held_op &&
                  u_top.u_ingest.hold_job.nb_m1 == NB_W'(u_top.u_rules_chk.held_nb_m1) &&
                  !u_top.u_ingest.hold_bank);
          l_hold_decode :
          assert (u_top.u_ingest.hold_proc_onehot == PROCS'(1) << u_top.u_rules_chk.held_proc &&
                  u_top.u_ingest.hold_op_pass == (u_top.u_rules_chk.held_op == OP_PASS) &&
                  u_top.u_ingest.hold_op_write == (u_top.u_rules_chk.held_op == OP_STORE ||
                                                   u_top.u_rules_chk.held_op == OP_COMBINE) &&
                  u_top.u_ingest.hold_uses_entry == (u_top.u_rules_chk.held_op == OP_COMBINE ||
                                                     u_top.u_rules_chk.held_op == OP_FINAL) &&
                  u_top.u_ingest.hold_single == (u_top.u_rules_chk.held_nb_m1 == '0) &&
                  u_top.u_ingest.hold_double == (u_top.u_rules_chk.held_nb_m1 == INDEX_W'(1)));
        end else if (u_top.u_rules_chk.open) begin
          l_hold_bank :
          assert (u_top.u_ingest.hold_bank == u_top.u_rules_chk.open_index[0] &&
                  u_top.u_ingest.hold_packet_access ==
                  (u_top.u_rules_chk.open_read || u_top.u_rules_chk.open_write));
        end
      end

      // Open packet
      l_open : assert (u_top.u_ingest.packet_open == u_top.u_rules_chk.open);
      if (u_top.u_rules_chk.open) begin
        l_packet :
        assert (u_top.u_ingest.packet_index == u_top.u_rules_chk.open_index &&
                u_top.u_ingest.packet_job.proc == PROC_W'(u_top.u_rules_chk.open_proc) &&
                u_top.u_ingest.packet_job.op == u_top.u_rules_chk.open_op &&
                u_top.u_ingest.packet_job.nb_m1 == NB_W'(u_top.u_rules_chk.open_nb_m1) &&
                u_top.u_ingest.packet_read == u_top.u_rules_chk.open_read &&
                u_top.u_ingest.packet_write == u_top.u_rules_chk.open_write &&
                u_top.u_ingest.packet_pass == (u_top.u_rules_chk.open_op == OP_PASS) &&
                u_top.u_ingest.packet_final ==
                (u_top.u_rules_chk.open_index == u_top.u_rules_chk.open_nb_m1));
        l_open_index :
        assert (u_top.u_rules_chk.open_index != '0 &&
                u_top.u_rules_chk.open_index <= u_top.u_rules_chk.open_nb_m1);
        l_open_slot :
        assert (u_top.u_rules_chk.count != '0 &&
                u_top.u_rules_chk.slots[open_slot].proc == u_top.u_rules_chk.open_proc &&
                u_top.u_rules_chk.slots[open_slot].op == u_top.u_rules_chk.open_op &&
                u_top.u_rules_chk.slots[open_slot].nb_m1 == u_top.u_rules_chk.open_nb_m1 &&
                u_top.u_rules_chk.slots[open_slot].used == u_top.u_rules_chk.open_read &&
                u_top.u_rules_chk.open_write == (u_top.u_rules_chk.open_op == OP_STORE ||
                                                 u_top.u_rules_chk.open_op == OP_COMBINE) &&
                (!u_top.u_rules_chk.open_read || u_top.u_rules_chk.open_op == OP_COMBINE ||
                 u_top.u_rules_chk.open_op == OP_FINAL));
      end

      // Packets in flight: the open one and those with an end token in s1 to
      // s4
      l_in_flight :
      assert (u_top.u_rules_chk.count == ends_in_stages + (SLOT_W + 1)'(u_top.u_rules_chk.open) &&
              u_top.u_rules_chk.tail - u_top.u_rules_chk.head ==
              u_top.u_rules_chk.count[SLOT_W-1:0]);

      // Pipeline
      l_write_request :
      assert (u_top.u_merge.write_s3 == (u_top.u_merge.valid_s3 && u_top.u_merge.token_s3.write));
      l_commit :
      assert (u_top.u_merge.merge_ctrl_commit_valid_s4 == u_top.u_rules_chk.end_stages[3] &&
              (!u_top.u_rules_chk.end_stages[3] ||
               u_top.u_merge.merge_ctrl_commit_s4.frame_error == u_top.u_rules_chk.error_stages[3]));
      l_read_stage :
      assert ((u_top.u_merge.valid_s1 && u_top.u_merge.token_s1.read) ==
              u_top.u_rules_chk.read_s1.valid &&
              (!u_top.u_rules_chk.read_s1.valid ||
               (u_top.u_rules_chk.read_s1.bank == u_top.u_merge.token_s1.index[0] &&
                u_top.u_rules_chk.read_s1.bank != u_top.u_ingest.phase_q &&
                u_top.u_rules_chk.read_s1.addr ==
                {u_top.u_merge.token_s1.job.proc[PROCESS_W-1:0],
                 u_top.u_merge.token_s1.index[INDEX_W-1:1]})));
      l_write_s4 :
      assert (!u_top.u_rules_chk.write_stages[3].valid ||
              u_top.u_rules_chk.write_stages[3].bank == u_top.u_ingest.phase_q);
    end
  end

  // Stages s1 to s3 of the lane pipeline against the shadow's
  for (genvar stage = 1; stage < STAGES; stage++) begin : g_stage
    logic        valid;
    comb_token_t token;
    logic        write;
    logic        end_token;
    word_t       word;

    assign valid = stage_valid[stage];
    assign token = stage_token[stage];
    assign write = u_top.u_rules_chk.write_stages[stage-1].valid;
    assign end_token = u_top.u_rules_chk.end_stages[stage-1];
    assign word = {
      u_top.u_rules_chk.write_stages[stage-1].addr, u_top.u_rules_chk.write_stages[stage-1].bank
    };

    always_ff @(posedge clk) begin
      if (running) begin
        l_stage_write :
        assert ((valid && token.write) == write &&
                (!write || (word == {token.job.proc[PROCESS_W-1:0], token.index[INDEX_W-1:0]} &&
                            word[0] == (u_top.u_ingest.phase_q ^ stage[0]))));
        l_stage_end :
        assert ((valid && token.end_packet) == end_token &&
                (!end_token || token.frame_error == u_top.u_rules_chk.error_stages[stage-1]));

        // A write belongs to the packet with as many older packets in flight
        // as there are end tokens ahead of it
        if (write) begin
          l_stage_packet :
          assert (older_packets[stage-1] < u_top.u_rules_chk.count &&
                  u_top.u_rules_chk.slots[u_top.u_rules_chk.head + SLOT_W'(older_packets[stage-1])].proc
                  == word[INDEX_W+:PROCESS_W]);
          if (u_top.u_rules_chk.open && older_packets[stage-1] + 1'b1 == u_top.u_rules_chk.count) begin
            l_stage_index : assert (word[INDEX_W-1:0] < u_top.u_rules_chk.open_index);
          end
        end
      end
    end
  end

  // Commit queue against the shadow's
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (running) begin
        if (slot_queued[slot]) begin
          l_slot :
          assert (u_top.u_ctrl.u_entry.slots[slot].valid &&
                  u_top.u_ctrl.u_entry.slots[slot].youngest == slot_youngest[slot] &&
                  u_top.u_ctrl.u_entry.slots[slot].mark == u_top.u_rules_chk.slots[slot].mark &&
                  u_top.u_ctrl.u_entry.slots[slot].packet.job.proc ==
                  PROC_W'(u_top.u_rules_chk.slots[slot].proc) &&
                  u_top.u_ctrl.u_entry.slots[slot].packet.job.op == u_top.u_rules_chk.slots[slot].op &&
                  u_top.u_ctrl.u_entry.slots[slot].packet.job.nb_m1 ==
                  NB_W'(u_top.u_rules_chk.slots[slot].nb_m1) &&
                  (u_top.u_ctrl.u_entry.slots[slot].packet.copy == COPY_USED) ==
                  u_top.u_rules_chk.slots[slot].used);
          // A packet that reads was admitted with no packet of its process
          // in flight
          if (u_top.u_rules_chk.slots[slot].op == OP_COMBINE ||
              u_top.u_rules_chk.slots[slot].op == OP_FINAL) begin
            l_slot_alone : assert (slot_oldest[slot]);
          end
        end else begin
          l_slot_free : assert (u_top.u_ctrl.u_entry.slots[slot] == '0);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (running) begin
      l_queue :
      assert (u_top.u_ctrl.u_entry.head == u_top.u_rules_chk.head &&
              u_top.u_ctrl.u_entry.tail == u_top.u_rules_chk.tail &&
              u_top.u_ctrl.u_entry.count == INFLIGHT_W'(u_top.u_rules_chk.count) &&
              u_top.u_ctrl.u_entry.busy == u_top.u_rules_chk.queued);
    end
  end

  always_ff @(posedge clk) begin
    if (running) begin
      // Counts and credits
      l_numbers :
      assert (taken_number - accepted_number == NUMBER_W'(u_top.u_ingest.hold_valid) &&
              accepted_number - sent_number == fifo_count + in_pipeline &&
              fifo_count <= NUMBER_W'(COMB_FIFO_DEPTH) &&
              u_top.u_egress.write_pointer - u_top.u_egress.read_pointer ==
              u_top.u_egress.count[2:0] &&
              NUMBER_W'(u_top.u_ingest.credit_q) ==
              NUMBER_W'(COMB_FIFO_DEPTH) - (accepted_number - sent_number) &&
              u_top.u_ingest.credit_avail == (u_top.u_ingest.credit_q != '0));

      // With m_axis_tready high since the FIFO was last empty, a beat stays in
      // the FIFO for one cycle at most
      l_output_clear : assert (!output_clear || fifo_count <= NUMBER_W'(1));

      // Where the watched beat is
      l_watch_state :
      assert ((!watch_sent || watch_accepted) && (!watch_accepted || watch_armed) &&
              (!watch_live || (watch_offset < taken_number - sent_number &&
                               watch_accepted == (watch_offset < accepted_number - sent_number))));
      if (watch_live && !watch_accepted) begin
        l_watch_held :
        assert (u_top.u_ingest.hold_valid && u_top.u_ingest.hold_last == watch_last &&
                u_top.u_ingest.hold_down == watch_down && u_top.u_ingest.hold_data == watch_data);
      end
      if (watch_live && watch_offset < fifo_count) begin
        l_watch_fifo :
        assert (fifo_beat.last == watch_last && fifo_beat.down == watch_down &&
                (!watch_pass || fifo_beat.data == watch_data) &&
                accept_age >= AGE_W'(LATENCY_BOUND) &&
                (!output_clear || accept_age == AGE_W'(LATENCY_BOUND)));
      end
    end
  end

  for (genvar stage = 1; stage < STAGES; stage++) begin : g_watch_stage
    always_ff @(posedge clk) begin
      if (running && watch_live && stage_beat[stage] && watch_offset == stage_position[stage]) begin
        l_watch_stage :
        assert (stage_token[stage].last == watch_last && stage_token[stage].down == watch_down &&
                stage_token[stage].pass == watch_pass &&
                (!watch_pass || stage_token[stage].data == watch_data) &&
                accept_age == AGE_W'(stage));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (running) begin
      c_fifo_full : cover (u_top.u_egress.count == COMB_FIFO_DEPTH);
      c_latency_at_bound :
      cover (watch_head && watch_accepted && m_axis_tvalid && output_clear &&
             accept_age == AGE_W'(LATENCY_BOUND));
      c_leave_at_bound : cover (watch_send && watch_ready_held && take_age == AGE_W'(LEAVE_BOUND));
      c_pass_watched : cover (watch_send && watch_pass);
    end
  end

endmodule
