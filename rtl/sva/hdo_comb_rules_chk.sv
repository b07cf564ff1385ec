// =============================================================================
// hdo_comb_rules_chk.sv : entry, bank and interlock rules from the ports
// =============================================================================

module hdo_comb_rules_chk
  import hdo_pkg::*;
  import hdo_comb_pkg::*;
#(
    parameter  int PROCS     = COMB_PROCS,
    parameter  int BEATS_MAX = COMB_BEATS_MAX,
    localparam int ADDRESS_W = comb_word_addr_w(PROCS, BEATS_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                    s_axis_tvalid,
    input logic                    s_axis_tready,
    input logic                    s_axis_tlast,
    input logic [COMB_TUSER_W-1:0] s_axis_tuser,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    // Byte offsets and the upper strobes do not matter to a release
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [  APB_STRB_W-1:0] pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    pready,
    input logic                    pslverr,

    // Acceptance into the pipeline, of a beat or of a close token
    input logic token_valid,
    input logic token_beat,

    // Entry file
    input comb_entry_t [PROCS-1:0] entries,

    // Bank pins
    input logic [COMB_BANKS-1:0]                bank_ce,
    input logic [COMB_BANKS-1:0]                bank_we,
    input logic [COMB_BANKS-1:0][ADDRESS_W-1:0] bank_addr,
    input logic [COMB_BANKS-1:0][   WORD_W-1:0] bank_wdata
);

  // Every property here is a single expression under a clock, because the
  // formal harness of the block proves these same assertions.
  localparam int PROCESS_W = comb_process_w(PROCS);
  localparam int INDEX_W = comb_index_w(BEATS_MAX);
  localparam int WORDS = comb_bank_words(PROCS, BEATS_MAX);
  localparam int SLOTS = COMB_QUEUE_DEPTH;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int HALF_W = HALF_LANES * CODE_W;
  localparam int COMMIT_STAGE = 4;
  localparam int PENDING_STAGES = 3;
  localparam int RELEASE_ALL_BIT = 8;
  localparam logic [APB_ADDR_W-1:0] ADDR_RELEASE = 12'h008;

  typedef struct packed {
    logic                valid;
    logic [INDEX_W-1:0]  nb_m1;
    logic [COPIES_W-1:0] copies;
  } entry_t;

  typedef struct packed {
    logic [PROCESS_W-1:0] proc;
    comb_op_e             op;
    logic [INDEX_W-1:0]   nb_m1;
    logic                 used;
    logic                 mark;
  } packet_t;

  typedef struct packed {
    logic                 valid;
    logic                 bank;
    logic [ADDRESS_W-1:0] addr;
  } access_t;

  // ---------------------------------------------------------------------------
  // Shadow state
  // ---------------------------------------------------------------------------
  // input register
  logic                        held_valid;
  logic                        held_sof;
  logic                        held_last;
  logic        [PROCESS_W-1:0] held_proc;
  comb_op_e                    held_op;
  logic        [  INDEX_W-1:0] held_nb_m1;

  // open packet
  logic                        open;
  logic        [  INDEX_W-1:0] open_index;
  logic        [PROCESS_W-1:0] open_proc;
  comb_op_e                    open_op;
  logic        [  INDEX_W-1:0] open_nb_m1;
  logic                        open_read;
  logic                        open_write;

  // packets in flight, in admission order
  packet_t     [    SLOTS-1:0] slots;
  logic        [   SLOT_W-1:0] head;
  logic        [   SLOT_W-1:0] tail;
  logic        [     SLOT_W:0] count;

  // entry table
  entry_t      [    PROCS-1:0] shadow;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  comb_tuser_t                 in_user;
  logic                        beat_taken;
  logic                        cut;
  logic                        close_accepted;
  logic                        beat_accepted;

  assign in_user        = comb_tuser_t'(s_axis_tuser);
  assign beat_taken     = s_axis_tvalid && s_axis_tready;
  assign cut            = held_valid && held_sof && open;
  assign close_accepted = token_valid && cut;
  assign beat_accepted  = token_valid && !cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= beat_taken || (held_valid && !beat_accepted);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_taken) begin
      held_sof   <= in_user.down[0];
      held_last  <= s_axis_tlast;
      held_proc  <= in_user.job.proc[PROCESS_W-1:0];
      held_op    <= in_user.job.op;
      held_nb_m1 <= in_user.job.nb_m1[INDEX_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Packets in acceptance order
  // ---------------------------------------------------------------------------
  logic                    start;
  logic                    continuing;
  logic                    start_used;
  logic                    start_write;
  logic    [  INDEX_W-1:0] index;
  logic    [PROCESS_W-1:0] packet_proc;
  logic                    end_beat;
  logic                    end_token;
  logic                    frame_error;
  access_t                 read_s0;
  access_t                 write_s0;

  assign start = beat_accepted && held_sof;
  assign continuing = beat_accepted && !held_sof && open;

  // Entry decision from the table as it stands in the cycle of the start
  assign start_used = (held_op == OP_COMBINE || held_op == OP_FINAL) && shadow[held_proc].valid &&
      shadow[held_proc].nb_m1 == held_nb_m1;
  assign start_write = held_op == OP_STORE || held_op == OP_COMBINE;

  assign index = start ? '0 : open_index;
  assign packet_proc = start ? held_proc : open_proc;
  assign end_beat = (start && (held_last || held_nb_m1 == '0)) ||
      (continuing && (held_last || open_index == open_nb_m1));
  assign end_token = close_accepted || end_beat;
  assign frame_error = close_accepted || (start && (held_last != (held_nb_m1 == '0))) ||
      (continuing && (held_last != (open_index == open_nb_m1)));

  always_comb begin
    read_s0.valid  = (start && start_used) || (continuing && open_read);
    read_s0.bank   = index[0];
    read_s0.addr   = {packet_proc, index[INDEX_W-1:1]};
    write_s0.valid = (start && start_write) || (continuing && open_write);
    write_s0.bank  = index[0];
    write_s0.addr  = {packet_proc, index[INDEX_W-1:1]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open       <= 1'b0;
      open_index <= '0;
      open_proc  <= '0;
      open_op    <= OP_PASS;
      open_nb_m1 <= '0;
      open_read  <= 1'b0;
      open_write <= 1'b0;
    end else if (close_accepted) begin
      open <= 1'b0;
    end else if (start) begin
      open       <= !end_beat;
      open_index <= INDEX_W'(1);
      open_proc  <= held_proc;
      open_op    <= held_op;
      open_nb_m1 <= held_nb_m1;
      open_read  <= start_used;
      open_write <= start_write;
    end else if (continuing) begin
      open       <= !end_beat;
      open_index <= open_index + INDEX_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Commits
  // ---------------------------------------------------------------------------
  logic    [COMMIT_STAGE-1:0] end_stages;
  logic    [COMMIT_STAGE-1:0] error_stages;
  logic                       commit;
  logic                       commit_error;
  packet_t                    commit_packet;

  // A packet commits in the cycle in which its end token is in s4
  assign commit        = end_stages[COMMIT_STAGE-1];
  assign commit_error  = error_stages[COMMIT_STAGE-1];
  assign commit_packet = slots[head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_stages   <= '0;
      error_stages <= '0;
    end else begin
      end_stages   <= {end_stages[COMMIT_STAGE-2:0], end_token};
      error_stages <= {error_stages[COMMIT_STAGE-2:0], frame_error};
    end
  end

  // Processes with a packet in flight, the committing one included, and the
  // youngest packet of each that a release of the cycle can still mark
  logic [PROCS-1:0]             queued;
  logic [PROCS-1:0]             markable;
  logic [PROCS-1:0][SLOT_W-1:0] youngest;

  always_comb begin
    queued   = '0;
    markable = '0;
    youngest = '0;
    for (int position = 0; position < SLOTS; position++) begin
      logic [SLOT_W-1:0] slot;
      slot = head + SLOT_W'(position);
      if ((SLOT_W + 1)'(position) < count) begin
        queued[slots[slot].proc] = 1'b1;
        if (!(commit && position == 0)) begin
          markable[slots[slot].proc] = 1'b1;
          youngest[slots[slot].proc] = slot;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Releases
  // ---------------------------------------------------------------------------
  logic             release_write;
  logic [PROCS-1:0] released;
  logic [PROCS-1:0] mark_pushed;
  logic [PROCS-1:0] mark_queued;
  logic [PROCS-1:0] release_now;

  assign release_write = psel && penable && pready && pwrite && !pslverr &&
      {paddr[APB_ADDR_W-1:2], 2'b00} == ADDR_RELEASE && pstrb[0];

  // A packet admitted in the access cycle takes the mark, then the youngest
  // one still in flight after the commit of the cycle
  always_comb begin
    for (int proc = 0; proc < PROCS; proc++) begin
      released[proc] = release_write && ((pwdata[RELEASE_ALL_BIT] && pstrb[1]) ||
          pwdata[PROC_W-1:0] == PROC_W'(proc));
      mark_pushed[proc] = released[proc] && start && held_proc == PROCESS_W'(proc);
      mark_queued[proc] = released[proc] && !mark_pushed[proc] && markable[proc];
      release_now[proc] = released[proc] && !mark_pushed[proc] && !markable[proc];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots <= '0;
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      for (int proc = 0; proc < PROCS; proc++) begin
        if (mark_queued[proc]) begin
          slots[youngest[proc]].mark <= 1'b1;
        end
      end
      if (start) begin
        slots[tail] <= '{
            proc: held_proc,
            op: held_op,
            nb_m1: held_nb_m1,
            used: start_used,
            mark: mark_pushed[held_proc]
        };
        tail <= tail + 1'b1;
      end
      if (commit) begin
        head <= head + 1'b1;
      end
      if (start != commit) begin
        count <= start ? count + 1'b1 : count - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry table
  // ---------------------------------------------------------------------------
  entry_t commit_entry;
  logic   commit_keep;

  always_comb begin
    commit_entry = '0;
    commit_keep  = 1'b0;
    unique case (commit_packet.op)
      OP_PASS:  commit_keep = 1'b1;
      OP_STORE: commit_entry = '{valid: 1'b1, nb_m1: commit_packet.nb_m1, copies: COPIES_W'(1)};
      OP_COMBINE: begin
        commit_entry = '{valid: 1'b1, nb_m1: commit_packet.nb_m1, copies: COPIES_W'(1)};
        if (commit_packet.used) begin
          commit_entry.copies = shadow[commit_packet.proc].copies;
          if (commit_entry.copies != COPIES_W'(COMB_COPIES_MAX)) begin
            commit_entry.copies = commit_entry.copies + 1'b1;
          end
        end
      end
      default:  commit_entry = '0;
    endcase
    if (commit_packet.mark || (commit_error && commit_packet.op != OP_PASS)) begin
      commit_entry = '0;
      commit_keep  = 1'b0;
    end
  end

  // A release that marks no packet acts after the commit of its cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= '0;
    end else begin
      for (int proc = 0; proc < PROCS; proc++) begin
        if (release_now[proc]) begin
          shadow[proc] <= '0;
        end else if (commit && !commit_keep && commit_packet.proc == PROCESS_W'(proc)) begin
          shadow[proc] <= commit_entry;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank accesses
  // ---------------------------------------------------------------------------
  // A read is on the pins in s1 and a write in s4
  access_t                               read_s1;
  access_t [COMMIT_STAGE-1:0]            write_stages;
  access_t                               write_s4;
  logic    [  COMB_BANKS-1:0][WORDS-1:0] pending;

  assign write_s4 = write_stages[COMMIT_STAGE-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1      <= '0;
      write_stages <= '0;
    end else begin
      read_s1      <= read_s0;
      write_stages <= {write_stages[COMMIT_STAGE-2:0], write_s0};
    end
  end

  // Words with a write of a token in s1 to s3
  always_comb begin
    pending = '0;
    for (int stage = 0; stage < PENDING_STAGES; stage++) begin
      if (write_stages[stage].valid) begin
        pending[write_stages[stage].bank][write_stages[stage].addr] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_take_into_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_taken || !held_valid || beat_accepted);

  a_accept_held :
  assert property (@(posedge clk) disable iff (!rst_n) !token_valid || held_valid);

  a_close_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) !cut || (token_valid && !token_beat));

  a_close_only_cut :
  assert property (@(posedge clk) disable iff (!rst_n) !token_valid || token_beat == !cut);

  a_interlock :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(start && (held_op == OP_COMBINE || held_op == OP_FINAL)) || !queued[held_proc]);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) !start || count < (SLOT_W + 1)'(SLOTS));

  a_no_read_pending_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !read_s0.valid || !pending[read_s0.bank][read_s0.addr]);

  // An invalid entry reads zero
  for (genvar proc = 0; proc < PROCS; proc++) begin : g_entry
    a_entry_rules :
    assert property (@(posedge clk) disable iff (!rst_n)
        entries[proc].valid == shadow[proc].valid &&
        entries[proc].nb_m1 == NB_W'(shadow[proc].nb_m1) &&
        entries[proc].copies == shadow[proc].copies);
  end

  for (genvar bank = 0; bank < COMB_BANKS; bank++) begin : g_bank
    logic                 read_pins;
    logic                 write_pins;
    logic [ADDRESS_W-1:0] addr;

    assign read_pins  = read_s1.valid && read_s1.bank == bank[0];
    assign write_pins = write_s4.valid && write_s4.bank == bank[0];
    assign addr       = write_pins ? write_s4.addr : read_s1.addr;

    a_bank_read_or_write :
    assert property (@(posedge clk) disable iff (!rst_n) !(read_pins && write_pins));

    a_bank_access :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_ce[bank] == (read_pins || write_pins) && bank_we[bank] == write_pins &&
        (!bank_ce[bank] || bank_addr[bank] == addr));

    // A write is a whole word with fresh even parity in each half
    a_bank_write_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
        !write_pins || (^{bank_wdata[bank][CODES_W], bank_wdata[bank][HALF_W-1:0]} == 1'b0 &&
        ^{bank_wdata[bank][CODES_W+1], bank_wdata[bank][CODES_W-1:HALF_W]} == 1'b0));
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_interlock_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      held_valid && held_sof && !open && held_op == OP_COMBINE && queued[held_proc]);

  c_combine_used :
  cover property (@(posedge clk) disable iff (!rst_n) start && held_op == OP_COMBINE && start_used);

  c_release_meets_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit && released[commit_packet.proc]);

  c_release_marks :
  cover property (@(posedge clk) disable iff (!rst_n) mark_queued != '0);

  c_release_marks_push :
  cover property (@(posedge clk) disable iff (!rst_n) mark_pushed != '0);

  c_pass_packet_beat :
  cover property (@(posedge clk) disable iff (!rst_n) continuing && open_op == OP_PASS);

  c_read_and_write :
  cover property (@(posedge clk) disable iff (!rst_n) read_s1.valid && write_s4.valid);

endmodule

bind hdo_comb_top hdo_comb_rules_chk #(
    .PROCS    (PROCS),
    .BEATS_MAX(BEATS_MAX)
) u_rules_chk (
    .clk          (clk),
    .rst_n        (rst_n_sync),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tuser (s_axis_tuser),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pready       (pready),
    .pslverr      (pslverr),
    .token_valid  (ingest_all_token_valid_s0),
    .token_beat   (ingest_all_token_s0.beat),
    .entries      (ctrl_ingest_entry),
    .bank_ce      (u_store.bank_ce),
    .bank_we      (u_store.bank_we),
    .bank_addr    (u_store.bank_addr),
    .bank_wdata   (u_store.bank_wdata)
);
