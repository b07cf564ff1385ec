// =============================================================================
// hdo_comb_ctrl_chk.sv : register, entry file and commit queue checks
// =============================================================================

module hdo_comb_ctrl_chk
  import hdo_pkg::*;
  import hdo_comb_pkg::*;
#(
    parameter  int PROCS   = COMB_PROCS,
    parameter  int SLOT_W  = $bits(comb_packet_t) + 3,
    localparam int VALID_W = comb_entries_w(PROCS)
) (
    input logic clk,
    input logic rst_n,

    // Register interface
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq,

    // Unit ports
    input logic                          token_valid,
    input logic                          token_first,
    input logic         [    PROC_W-1:0] token_proc,
    input logic                          commit_valid,
    input comb_job_t                     commit_job,
    input comb_copy_e                    commit_copy,
    input logic         [    HALVES-1:0] parity_fail,
    input comb_parity_t                  parity,
    input comb_entry_t  [     PROCS-1:0] entries,
    input logic         [     PROCS-1:0] busy,
    input comb_table_t                   table_now,
    input logic         [     PROCS-1:0] release_now,
    input logic         [INFLIGHT_W-1:0] in_flight,
    input logic         [   VALID_W-1:0] valid_count,

    // Internal state
    input logic [        COMB_QUEUE_DEPTH-1:0][SLOT_W-1:0] slot_bits,
    input logic [$clog2(COMB_QUEUE_DEPTH)-1:0]             head,
    input logic [                         6:0][      31:0] count_value,
    input logic [             COMB_EVENTS-1:0]             irq_status,
    input logic [             COMB_EVENTS-1:0]             irq_enable,
    input logic                                            log_valid,
    input logic                                            log_half,
    input logic [                    NB_W-1:0]             log_index,
    input logic [                  PROC_W-1:0]             log_proc
);

  // The layout of a slot of the entry file's commit queue
  typedef struct packed {
    logic         valid;
    logic         youngest;
    logic         mark;
    comb_packet_t packet;
  } slot_t;

  localparam int COUNTERS = 7;
  localparam int COUNT_PARITY = 2;
  localparam logic [APB_ADDR_W-1:0] ADDR_PACKETS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARITY_LOG = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_QTHRESH0 = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_QLEVEL1 = 12'h01C;

  // ---------------------------------------------------------------------------
  // Bus decode
  // ---------------------------------------------------------------------------
  logic                  setup;
  logic                  access;
  logic                  write_done;
  logic [APB_ADDR_W-1:0] word_addr;
  logic                  mapped;
  logic                  table_addr;
  logic                  log_clear;

  assign setup = psel && !penable;
  assign access = psel && penable;
  assign word_addr = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign write_done = access && pready && pwrite && !pslverr;
  assign table_addr = word_addr >= ADDR_QTHRESH0 && word_addr <= ADDR_QLEVEL1;
  assign log_clear = write_done && word_addr == ADDR_PARITY_LOG && pstrb[3] && pwdata[31];

  always_comb begin
    unique case (word_addr)
      12'h000, 12'h004, 12'h008, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020, 12'h024, 12'h030,
          12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h054, 12'h058:
      mapped = 1'b1;
      default: mapped = word_addr >= 12'h080 && word_addr <= 12'h0BC;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Queue view
  // ---------------------------------------------------------------------------
  slot_t        [COMB_QUEUE_DEPTH-1:0] slots;
  logic                                head_valid;
  comb_packet_t                        head_packet;
  logic                                push;
  logic         [           PROCS-1:0] push_hit;
  logic         [           PROCS-1:0] commit_hit;
  int                                  queued_total;
  int                                  queued        [PROCS];
  int                                  youngest_count[PROCS];
  int                                  valid_total;
  logic                                idle;

  assign slots       = slot_bits;
  assign head_valid  = slots[head].valid;
  assign head_packet = slots[head].packet;
  assign push        = token_valid && token_first;

  always_comb begin
    queued_total = 0;
    for (int proc = 0; proc < PROCS; proc++) begin
      queued[proc]         = 0;
      youngest_count[proc] = 0;
      push_hit[proc]       = push && token_proc == PROC_W'(proc);
      commit_hit[proc]     = commit_valid && commit_job.proc == PROC_W'(proc);
    end
    for (int slot = 0; slot < COMB_QUEUE_DEPTH; slot++) begin
      if (slots[slot].valid) begin
        queued_total++;
        queued[slots[slot].packet.job.proc]++;
        if (slots[slot].youngest) youngest_count[slots[slot].packet.job.proc]++;
      end
    end
  end

  always_comb begin
    valid_total = 0;
    for (int proc = 0; proc < PROCS; proc++) valid_total += int'(entries[proc].valid);
  end

  assign idle = queued_total == 0 && valid_total == 0;

  // ---------------------------------------------------------------------------
  // Requester side
  // ---------------------------------------------------------------------------
  a_setup_to_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // ---------------------------------------------------------------------------
  // Completer side
  // ---------------------------------------------------------------------------
  a_ready_low_in_reset :
  assert property (@(negedge clk) !rst_n |-> !pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access);

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  // A transfer whose setup fell in reset gets one wait state after it
  a_no_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) setup && $past(rst_n) |=> pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_error_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready |-> pslverr == (!mapped || (pwrite && table_addr && !idle)));

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> !$isunknown(
      prdata
  ) && !$isunknown(
      pslverr
  ));

  a_read_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pready || pwrite || !mapped |-> prdata == '0);

  a_irq_rule :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // ---------------------------------------------------------------------------
  // Commit queue
  // ---------------------------------------------------------------------------
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> queued_total < COMB_QUEUE_DEPTH);

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> queued_total != 0);

  a_commit_is_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> head_valid && head_packet.job == commit_job && head_packet.copy == commit_copy);

  for (genvar slot = 0; slot < COMB_QUEUE_DEPTH; slot++) begin : g_slot
    a_free_slot_zero :
    assert property (@(posedge clk) disable iff (!rst_n) !slots[slot].valid |-> slots[slot] == '0);
  end

  a_in_flight_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(in_flight) == queued_total);

  a_copy_with_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> (commit_copy == COPY_NONE) ==
      (commit_job.op == OP_PASS || commit_job.op == OP_STORE));

  for (genvar proc = 0; proc < PROCS; proc++) begin : g_proc
    a_busy_queued :
    assert property (@(posedge clk) disable iff (!rst_n) busy[proc] == (queued[proc] != 0));

    a_one_youngest :
    assert property (@(posedge clk) disable iff (!rst_n) youngest_count[proc] == int'(busy[proc]));

    a_invalid_reads_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !entries[proc].valid |-> entries[proc] == '0);

    // The interlock keeps every other packet of the process out, so a copy
    // that was used is still in the entry at commit
    a_used_copy_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_hit[proc] && commit_copy == COPY_USED |->
        entries[proc].valid && entries[proc].nb_m1 == commit_job.nb_m1);
  end

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(valid_count) == valid_total);

  // ---------------------------------------------------------------------------
  // State that changes only at given edges
  // ---------------------------------------------------------------------------
  // Previous values are kept in flops because $past inside a generate loop
  // gave wrong values in Verilator 5.052
  comb_entry_t [    PROCS-1:0]       entries_previous;
  logic        [    PROCS-1:0]       changed_allowed;
  comb_table_t                       table_previous;
  logic                              table_write_previous;
  logic        [ COUNTERS-1:0][31:0] count_previous;
  logic        [ COUNTERS-1:0]       clear_previous;
  logic                              log_valid_previous;
  logic        [PROC_W+NB_W:0]       log_entry_previous;
  logic                              log_clear_previous;
  logic                              parity_previous;
  logic        [PROC_W+NB_W:0]       parity_entry_previous;
  logic        [PROC_W+NB_W:0]       log_entry;

  assign log_entry = {log_half, log_index, log_proc};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_previous      <= '0;
      changed_allowed       <= '0;
      table_previous        <= COMB_TABLE_RESET;
      table_write_previous  <= 1'b0;
      count_previous        <= '0;
      clear_previous        <= '0;
      log_valid_previous    <= 1'b0;
      log_entry_previous    <= '0;
      log_clear_previous    <= 1'b0;
      parity_previous       <= 1'b0;
      parity_entry_previous <= '0;
    end else begin
      entries_previous      <= entries;
      changed_allowed       <= commit_hit | release_now;
      table_previous        <= table_now;
      table_write_previous  <= write_done && table_addr;
      count_previous        <= count_value;
      log_valid_previous    <= log_valid;
      log_entry_previous    <= log_entry;
      log_clear_previous    <= log_clear;
      parity_previous       <= parity_fail != '0;
      parity_entry_previous <= {!parity_fail[0], parity.index, parity.proc};
      for (int counter = 0; counter < COUNTERS; counter++) begin
        clear_previous[counter] <= write_done && pstrb != '0 &&
            word_addr == ADDR_PACKETS + APB_ADDR_W'(4 * counter);
      end
    end
  end

  for (genvar proc = 0; proc < PROCS; proc++) begin : g_entry
    a_entry_changes_at_commit_or_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        entries[proc] != entries_previous[proc] |-> changed_allowed[proc]);
  end

  a_table_changes_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_now != table_previous |-> table_write_previous);

  // Events arrive a cycle before they are counted, two at most a cycle for
  // parity and one for the rest
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_count
    localparam logic [31:0] STEP_MAX = (counter == COUNT_PARITY) ? 32'd2 : 32'd1;

    a_count_no_decrease :
    assert property (@(posedge clk) disable iff (!rst_n)
        !clear_previous[counter] |-> count_value[counter] >= count_previous[counter]);

    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        !clear_previous[counter] |-> count_value[counter] - count_previous[counter] <= STEP_MAX);

    a_count_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        clear_previous[counter] |-> count_value[counter] <= STEP_MAX);
  end

  // ---------------------------------------------------------------------------
  // Parity log
  // ---------------------------------------------------------------------------
  a_log_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_valid_previous && !log_clear_previous |->
      log_valid && log_entry == log_entry_previous);

  a_log_takes_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      parity_previous && (!log_valid_previous || log_clear_previous) |->
      log_valid && log_entry == parity_entry_previous);

  a_log_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_clear_previous && !parity_previous |-> !log_valid);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic [PROCS-1:0] release_idle;
  logic [PROCS-1:0] release_two_queued;

  always_comb begin
    for (int proc = 0; proc < PROCS; proc++) begin
      release_idle[proc]       = release_now[proc] && queued[proc] == 0 && !push_hit[proc];
      release_two_queued[proc] = release_now[proc] && queued[proc] >= 2;
    end
  end

  c_release_nothing_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) release_idle != '0);

  c_release_with_push :
  cover property (@(posedge clk) disable iff (!rst_n) (release_now & push_hit) != '0);

  c_release_with_commit :
  cover property (@(posedge clk) disable iff (!rst_n) (release_now & commit_hit) != '0);

  c_release_two_queued :
  cover property (@(posedge clk) disable iff (!rst_n) release_two_queued != '0);

  c_table_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && pready && pwrite && table_addr && pslverr);

  c_table_write_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) write_done && table_addr);

  c_log_holds_second_parity :
  cover property (@(posedge clk) disable iff (!rst_n) log_valid && !log_clear && parity_fail != '0);

  c_both_halves_fail :
  cover property (@(posedge clk) disable iff (!rst_n) parity_fail == '1);

endmodule

bind hdo_comb_ctrl hdo_comb_ctrl_chk #(
    .PROCS(PROCS)
) u_ctrl_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .irq         (irq),
    .token_valid (ingest_all_token_valid_s0),
    .token_first (ingest_all_token_s0.first),
    .token_proc  (ingest_all_token_s0.job.proc),
    .commit_valid(merge_ctrl_commit_valid_s4),
    .commit_job  (merge_ctrl_commit_s4.job),
    .commit_copy (merge_ctrl_commit_s4.copy),
    .parity_fail (merge_ctrl_parity_fail_s2),
    .parity      (merge_ctrl_parity_s2),
    .entries     (ctrl_ingest_entry),
    .busy        (ctrl_ingest_busy),
    .table_now   (ctrl_merge_table),
    .release_now (regs_entry_release),
    .in_flight   (entry_regs_in_flight),
    .valid_count (entry_regs_valid_count),
    .slot_bits   (u_entry.slots),
    .head        (u_entry.head),
    .count_value (u_regs.count_value),
    .irq_status  (u_regs.irq_status),
    .irq_enable  (u_regs.irq_enable),
    .log_valid   (u_regs.parity_log.valid),
    .log_half    (u_regs.parity_log.half),
    .log_index   (u_regs.parity_log.index),
    .log_proc    (u_regs.parity_log.proc)
);
