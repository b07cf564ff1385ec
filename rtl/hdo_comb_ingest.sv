// =============================================================================
// hdo_comb_ingest.sv : combining buffer input register and admission
// =============================================================================

module hdo_comb_ingest
  import hdo_pkg::*;
  import hdo_comb_pkg::*;
#(
    parameter  int PROCS     = COMB_PROCS,
    parameter  int BEATS_MAX = COMB_BEATS_MAX,
    localparam int ADDRESS_W = comb_word_addr_w(PROCS, BEATS_MAX)
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_ram,

    // Soft values in
    input  logic                    s_axis_tvalid,
    output logic                    s_axis_tready,
    input  logic [      BEAT_W-1:0] s_axis_tdata,
    input  logic                    s_axis_tlast,
    input  logic [COMB_TUSER_W-1:0] s_axis_tuser,

    // Entry file and interlock
    input comb_entry_t [PROCS-1:0] ctrl_ingest_entry,
    input logic        [PROCS-1:0] ctrl_ingest_busy,

    // Output credits
    input logic egress_ingest_pop,

    // Admission
    output logic        ingest_all_token_valid_s0,
    output comb_token_t ingest_all_token_s0,

    // Bank read request
    output logic                 ingest_store_read_s0,
    output logic                 ingest_store_bank_s0,
    output logic [ADDRESS_W-1:0] ingest_store_addr_s0
);

  localparam int CREDIT_W = $clog2(COMB_FIFO_DEPTH + 1);
  localparam int INDEX_W = comb_index_w(BEATS_MAX);
  localparam int PROCESS_W = comb_process_w(PROCS);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  comb_tuser_t                in_user;
  logic                       hold_load;
  logic                       ready_q;

  // input register
  logic                       hold_valid;
  logic                       request_valid;
  logic        [  BEAT_W-1:0] hold_data;
  logic        [  DOWN_W-1:0] hold_down;
  logic                       hold_last;
  comb_job_t                  hold_job;
  logic        [   PROCS-1:0] hold_proc_onehot;
  logic                       hold_op_pass;
  logic                       hold_op_write;
  logic                       hold_uses_entry;
  logic                       hold_single;
  logic                       hold_double;

  // what the held beat is, fixed when it is loaded
  logic                       hold_cut;
  logic                       hold_start;
  logic                       hold_packet;
  logic                       hold_outside;
  logic                       hold_bank;
  logic                       hold_packet_access;

  // packet state
  logic                       packet_open;
  logic                       packet_open_next;
  logic        [ INDEX_W-1:0] packet_index;
  logic        [ INDEX_W-1:0] packet_index_next;
  comb_job_t                  packet_job;
  comb_copy_e                 packet_copy;
  logic                       packet_read;
  logic                       packet_write;
  logic                       packet_pass;
  logic                       packet_final;
  logic                       packet_penultimate;
  logic                       packet_access_next;
  logic                       packet_end;
  logic                       packet_start;
  logic                       packet_advance;

  // entry decision and admission
  logic        [   PROCS-1:0] entry_valid;
  logic        [   PROCS-1:0] entry_match;
  logic                       entry_valid_sel;
  logic                       entry_match_sel;
  logic                       busy_sel;
  comb_copy_e                 start_copy;
  logic                       start_read;
  logic                       start_access;
  logic                       start_end;
  logic                       phase_q;
  logic                       phase_ok;
  logic                       start_ok;
  logic                       packet_ok;
  logic                       beat_go;
  logic                       close_go;

  // credits
  logic        [CREDIT_W-1:0] credit_q;
  logic                       credit_avail;
  logic        [CREDIT_W-1:0] credit_up;
  logic        [CREDIT_W-1:0] credit_down;
  logic                       credit_up_nonzero;
  logic                       credit_down_nonzero;

  comb_token_t                token;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  assign in_user       = comb_tuser_t'(s_axis_tuser);
  assign s_axis_tready = ready_q && (!hold_valid || beat_go);
  assign hold_load     = s_axis_tvalid && s_axis_tready;

  // Only ready_q and hold_valid take the asynchronous reset, which stops
  // admission at once. The rest is reset from rst_n_ram, because most of it
  // forms the bank read request, which must change only at clock edges.

  // An empty register alone would show ready during reset, so ready_q holds it
  // low until the first clock edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q    <= 1'b0;
      hold_valid <= 1'b0;
    end else begin
      ready_q    <= 1'b1;
      hold_valid <= hold_load || (hold_valid && !beat_go);
    end
  end

  // A copy of hold_valid for the bank read request, which clears at the first
  // edge of a reset instead of at once
  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      request_valid <= 1'b0;
    end else begin
      request_valid <= hold_load || (hold_valid && !beat_go);
    end
  end

  // Decoded job fields and the beat's kind are worked out on entry, so the
  // admission decision in s0 starts from flops
  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      hold_last          <= 1'b0;
      hold_job           <= '0;
      hold_proc_onehot   <= '0;
      hold_op_pass       <= 1'b0;
      hold_op_write      <= 1'b0;
      hold_uses_entry    <= 1'b0;
      hold_single        <= 1'b0;
      hold_double        <= 1'b0;
      hold_cut           <= 1'b0;
      hold_start         <= 1'b0;
      hold_packet        <= 1'b0;
      hold_outside       <= 1'b0;
      hold_bank          <= 1'b0;
      hold_packet_access <= 1'b0;
    end else if (hold_load) begin
      hold_last          <= s_axis_tlast;
      hold_job           <= in_user.job;
      hold_proc_onehot   <= PROCS'(1) << in_user.job.proc;
      hold_op_pass       <= (in_user.job.op == OP_PASS);
      hold_op_write      <= (in_user.job.op inside {OP_STORE, OP_COMBINE});
      hold_uses_entry    <= (in_user.job.op inside {OP_COMBINE, OP_FINAL});
      hold_single        <= (in_user.job.nb_m1 == NB_W'(0));
      hold_double        <= (in_user.job.nb_m1 == NB_W'(1));
      hold_cut           <= in_user.down[0] && packet_open_next;
      hold_start         <= in_user.down[0] && !packet_open_next;
      hold_packet        <= !in_user.down[0] && packet_open_next;
      hold_outside       <= !in_user.down[0] && !packet_open_next;
      hold_bank          <= !in_user.down[0] && packet_index_next[0];
      hold_packet_access <= packet_access_next;
    end else if (close_go) begin
      hold_cut   <= 1'b0;
      hold_start <= 1'b1;
    end
  end

  // Beat contents are read only while hold_valid is set, so they go without
  // reset
  always_ff @(posedge clk) begin
    if (hold_load) begin
      hold_data <= s_axis_tdata;
      hold_down <= in_user.down;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry decision
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int proc = 0; proc < PROCS; proc++) begin
      entry_valid[proc] = ctrl_ingest_entry[proc].valid;
      entry_match[proc] = ctrl_ingest_entry[proc].valid &&
          (ctrl_ingest_entry[proc].nb_m1 == hold_job.nb_m1);
    end
  end

  assign entry_valid_sel = |(entry_valid & hold_proc_onehot);
  assign entry_match_sel = |(entry_match & hold_proc_onehot);
  assign busy_sel        = |(ctrl_ingest_busy & hold_proc_onehot);

  always_comb begin
    if (!hold_uses_entry) begin
      start_copy = COPY_NONE;
    end else if (!entry_valid_sel) begin
      start_copy = COPY_MISSING;
    end else if (entry_match_sel) begin
      start_copy = COPY_USED;
    end else begin
      start_copy = COPY_MISMATCH;
    end
  end

  assign start_read = hold_uses_entry && entry_match_sel;
  assign start_access = hold_op_write || start_read;
  assign start_end = hold_last || hold_single;

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  assign phase_ok = (phase_q == hold_bank);
  assign start_ok = credit_avail && (phase_ok || !start_access) && !(hold_uses_entry && busy_sel);
  assign packet_ok = credit_avail && (phase_ok || !hold_packet_access);

  // A start of frame that cuts an open packet is held while a close token
  // takes its slot, and is admitted as a start in a later cycle
  assign close_go = hold_valid && hold_cut;
  assign beat_go = hold_valid &&
      ((hold_start && start_ok) || (hold_packet && packet_ok) || (hold_outside && credit_avail));

  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Token
  // ---------------------------------------------------------------------------
  assign packet_end = hold_last || packet_final;

  always_comb begin
    token       = '0;
    token.beat  = 1'b1;
    token.data  = hold_data;
    token.last  = hold_last;
    token.down  = hold_down;
    token.job   = packet_job;
    token.index = NB_W'(packet_index);
    token.copy  = packet_copy;
    token.pass  = 1'b1;

    if (hold_cut) begin
      token.beat        = 1'b0;
      token.pass        = 1'b0;
      token.data        = '0;
      token.last        = 1'b0;
      token.down        = '0;
      token.end_packet  = 1'b1;
      token.frame_error = 1'b1;
    end else if (hold_start) begin
      token.job         = hold_job;
      token.index       = '0;
      token.copy        = start_copy;
      token.pass        = hold_op_pass;
      token.read        = start_read;
      token.write       = hold_op_write;
      token.first       = 1'b1;
      token.end_packet  = start_end;
      token.frame_error = hold_last ^ hold_single;
    end else if (hold_packet) begin
      token.pass        = packet_pass;
      token.read        = packet_read;
      token.write       = packet_write;
      token.end_packet  = packet_end;
      token.frame_error = hold_last ^ packet_final;
    end
  end

  assign ingest_all_token_valid_s0 = beat_go || close_go;
  assign ingest_all_token_s0       = token;

  // ---------------------------------------------------------------------------
  // Packet state
  // ---------------------------------------------------------------------------
  assign packet_start              = beat_go && hold_start;
  assign packet_advance            = beat_go && hold_packet && !packet_end;
  assign packet_penultimate        = (NB_W'(packet_index) + NB_W'(1) == packet_job.nb_m1);

  always_comb begin
    packet_open_next   = packet_open;
    packet_index_next  = packet_index;
    packet_access_next = packet_read || packet_write;
    if (close_go || (beat_go && hold_packet && packet_end)) begin
      packet_open_next = 1'b0;
    end
    if (packet_start) begin
      packet_open_next   = !start_end;
      packet_index_next  = INDEX_W'(1);
      packet_access_next = start_access;
    end
    if (packet_advance) begin
      packet_index_next = packet_index + INDEX_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      packet_open  <= 1'b0;
      packet_index <= '0;
      packet_job   <= '0;
      packet_copy  <= COPY_NONE;
      packet_read  <= 1'b0;
      packet_write <= 1'b0;
      packet_pass  <= 1'b0;
      packet_final <= 1'b0;
    end else begin
      packet_open  <= packet_open_next;
      packet_index <= packet_index_next;
      if (packet_start) begin
        packet_job   <= hold_job;
        packet_copy  <= start_copy;
        packet_read  <= start_read;
        packet_write <= hold_op_write;
        packet_pass  <= hold_op_pass;
        packet_final <= hold_double;
      end else if (packet_advance) begin
        packet_final <= packet_penultimate;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  // Both outcomes of the count and of its nonzero flag are formed ahead of the
  // admission decision, which then only selects one
  assign credit_up           = credit_q + CREDIT_W'(egress_ingest_pop);
  assign credit_down         = credit_up - CREDIT_W'(1);
  assign credit_up_nonzero   = (credit_q != '0) || egress_ingest_pop;
  assign credit_down_nonzero = (credit_q > CREDIT_W'(1)) || egress_ingest_pop;

  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      credit_q     <= CREDIT_W'(COMB_FIFO_DEPTH);
      credit_avail <= 1'b1;
    end else if (beat_go) begin
      credit_q     <= credit_down;
      credit_avail <= credit_down_nonzero;
    end else begin
      credit_q     <= credit_up;
      credit_avail <= credit_up_nonzero;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank read request
  // ---------------------------------------------------------------------------
  // The read of an admitted token, with request_valid in place of hold_valid
  assign ingest_store_read_s0 = request_valid &&
      ((hold_start && start_ok && start_read) || (hold_packet && packet_ok && packet_read));
  assign ingest_store_bank_s0 = !hold_start && packet_index[0];
  assign ingest_store_addr_s0 = hold_start ? {hold_job.proc[PROCESS_W-1:0], (INDEX_W - 1)'(0)} :
      {packet_job.proc[PROCESS_W-1:0], packet_index[INDEX_W-1:1]};

endmodule
