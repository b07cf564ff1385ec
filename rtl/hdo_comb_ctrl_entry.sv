// =============================================================================
// hdo_comb_ctrl_entry.sv : entry file, commit queue and release
// =============================================================================

module hdo_comb_ctrl_entry
  import hdo_pkg::*;
  import hdo_comb_pkg::*;
#(
    parameter  int PROCS   = COMB_PROCS,
    localparam int VALID_W = comb_entries_w(PROCS)
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_ram,

    // Admission; only the packet fields of a first token are kept
    input logic        ingest_all_token_valid_s0,
    /* verilator lint_off UNUSEDSIGNAL */
    input comb_token_t ingest_all_token_s0,
    /* verilator lint_on UNUSEDSIGNAL */

    // Commits; the packet fields are taken from the queue head
    input logic         merge_ctrl_commit_valid_s4,
    /* verilator lint_off UNUSEDSIGNAL */
    input comb_commit_t merge_ctrl_commit_s4,
    /* verilator lint_on UNUSEDSIGNAL */

    // Releases, in the access cycle of the write
    input logic [PROCS-1:0] regs_entry_release,

    // Entry file and interlock
    output comb_entry_t [PROCS-1:0] ctrl_ingest_entry,
    output logic        [PROCS-1:0] ctrl_ingest_busy,

    // Status
    output logic [INFLIGHT_W-1:0] entry_regs_in_flight,
    output logic [   VALID_W-1:0] entry_regs_valid_count,
    output logic                  entry_regs_idle
);

  localparam int SLOT_W = $clog2(COMB_QUEUE_DEPTH);

  // A queued packet. The youngest flag marks the last queued packet of its
  // process, and the release mark makes its commit leave the entry invalid.
  // A free slot is held at zero.
  typedef struct packed {
    logic         valid;
    logic         youngest;
    logic         mark;
    comb_packet_t packet;
  } slot_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  comb_entry_t  [           PROCS-1:0] entries;
  logic         [           PROCS-1:0] busy;
  slot_t        [COMB_QUEUE_DEPTH-1:0] slots;
  logic         [          SLOT_W-1:0] head;
  logic         [          SLOT_W-1:0] tail;
  logic         [      INFLIGHT_W-1:0] count;

  // ---------------------------------------------------------------------------
  // Push, commit and release by process
  // ---------------------------------------------------------------------------
  logic                                push;
  logic         [          PROC_W-1:0] push_proc;
  logic                                commit;
  comb_packet_t                        head_packet;
  logic                                head_youngest;
  logic                                head_mark;
  logic         [          PROC_W-1:0] head_proc;
  logic         [           PROCS-1:0] push_hit;
  logic         [           PROCS-1:0] last_commit;
  logic         [           PROCS-1:0] busy_next;
  logic         [           PROCS-1:0] release_now;

  assign push          = ingest_all_token_valid_s0 && ingest_all_token_s0.first;
  assign push_proc     = ingest_all_token_s0.job.proc;
  assign commit        = merge_ctrl_commit_valid_s4;
  assign head_packet   = slots[head].packet;
  assign head_youngest = slots[head].youngest;
  assign head_mark     = slots[head].mark;
  assign head_proc     = head_packet.job.proc;

  // A process stays busy while a packet of it is queued, counting a push of
  // the cycle and not the commit of its youngest packet. A release of a
  // process that is not busy after the cycle invalidates its entry at once.
  for (genvar proc = 0; proc < PROCS; proc++) begin : g_proc
    assign push_hit[proc] = push && (push_proc == PROC_W'(proc));
    assign last_commit[proc] = commit && head_youngest && (head_proc == PROC_W'(proc));
    assign busy_next[proc] = push_hit[proc] || (busy[proc] && !last_commit[proc]);
    assign release_now[proc] = regs_entry_release[proc] && !busy_next[proc];
  end

  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      busy <= '0;
    end else begin
      busy <= busy_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit queue
  // ---------------------------------------------------------------------------
  slot_t pushed_slot;

  always_comb begin
    pushed_slot.valid    = 1'b1;
    pushed_slot.youngest = 1'b1;
    pushed_slot.mark     = regs_entry_release[push_proc];
    pushed_slot.packet   = '{job: ingest_all_token_s0.job, copy: ingest_all_token_s0.copy};
  end

  for (genvar slot = 0; slot < COMB_QUEUE_DEPTH; slot++) begin : g_slot
    logic [PROC_W-1:0] proc;
    logic              popped;
    logic              loaded;
    logic              younger_pushed;
    logic              released;

    assign proc = slots[slot].packet.job.proc;
    assign popped = commit && (head == SLOT_W'(slot));
    assign loaded = push && (tail == SLOT_W'(slot));
    assign younger_pushed = push_hit[proc];

    // The youngest packet of a released process takes the mark, unless a
    // packet of that process is pushed in the same cycle. A slot that commits
    // now is cleared instead, and its release acts on the entry.
    assign released = slots[slot].youngest && regs_entry_release[proc] && !push_hit[proc];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slots[slot] <= '0;
      end else if (loaded) begin
        slots[slot] <= pushed_slot;
      end else if (popped) begin
        slots[slot] <= '0;
      end else begin
        if (younger_pushed) slots[slot].youngest <= 1'b0;
        if (released) slots[slot].mark <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (commit) head <= head + 1'b1;
      if (push) tail <= tail + 1'b1;
      if (push != commit) count <= push ? count + 1'b1 : count - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry at commit
  // ---------------------------------------------------------------------------
  comb_entry_t                commit_entry;
  logic                       commit_keep;
  logic        [COPIES_W-1:0] copies_now;
  logic        [COPIES_W-1:0] copies_more;

  assign copies_now  = entries[head_proc].copies;
  assign copies_more = (copies_now == COPIES_W'(COMB_COPIES_MAX)) ? copies_now : copies_now + 1'b1;

  always_comb begin
    commit_entry = '0;
    commit_keep  = 1'b0;
    unique case (head_packet.job.op)
      OP_PASS: commit_keep = 1'b1;
      OP_STORE: begin
        commit_entry = '{valid: 1'b1, nb_m1: head_packet.job.nb_m1, copies: COPIES_W'(1)};
      end
      OP_COMBINE: begin
        commit_entry = '{
            valid: 1'b1,
            nb_m1: head_packet.job.nb_m1,
            copies: (head_packet.copy == COPY_USED) ? copies_more : COPIES_W'(1)
        };
      end
      default: commit_entry = '0;
    endcase

    // A released packet, and a packet with a frame error that stores or
    // finishes, leave the entry invalid
    if (head_mark || (merge_ctrl_commit_s4.frame_error && !commit_keep)) begin
      commit_entry = '0;
      commit_keep  = 1'b0;
    end
  end

  // An invalid entry is held at zero, so it reads zero
  for (genvar proc = 0; proc < PROCS; proc++) begin : g_entry
    logic commit_hit;

    assign commit_hit = commit && (head_proc == PROC_W'(proc)) && !commit_keep;

    always_ff @(posedge clk) begin
      if (!rst_n_ram) begin
        entries[proc] <= '0;
      end else if (release_now[proc]) begin
        entries[proc] <= '0;
      end else if (commit_hit) begin
        entries[proc] <= commit_entry;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  logic [VALID_W-1:0] valid_count;
  logic               any_valid;

  always_comb begin
    valid_count = '0;
    any_valid   = 1'b0;
    for (int proc = 0; proc < PROCS; proc++) begin
      valid_count = valid_count + VALID_W'(entries[proc].valid);
      any_valid   = any_valid || entries[proc].valid;
    end
  end

  assign ctrl_ingest_entry      = entries;
  assign ctrl_ingest_busy       = busy;
  assign entry_regs_in_flight   = count;
  assign entry_regs_valid_count = valid_count;
  assign entry_regs_idle        = (count == '0) && !any_valid;

endmodule
