// =============================================================================
// hdo_comb_ctrl_regs.sv : APB4 registers, quantizer table, counters, interrupt
// =============================================================================

module hdo_comb_ctrl_regs
  import hdo_pkg::*;
  import hdo_comb_pkg::*;
#(
    parameter  int PROCS   = COMB_PROCS,
    localparam int VALID_W = comb_entries_w(PROCS)
) (
    input logic clk,
    input logic rst_n,

    // Register interface
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    // Byte offsets within a register are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    // Quantizer table
    output comb_table_t ctrl_merge_table,

    // Entry file and commit queue
    input  comb_entry_t [     PROCS-1:0] entry_regs_entry,
    input  logic        [INFLIGHT_W-1:0] entry_regs_in_flight,
    input  logic        [   VALID_W-1:0] entry_regs_valid_count,
    input  logic                         entry_regs_idle,
    output logic        [     PROCS-1:0] regs_entry_release,

    // Events
    input logic         [HALVES-1:0] merge_ctrl_parity_fail_s2,
    input comb_parity_t              merge_ctrl_parity_s2,
    input logic                      merge_ctrl_passed_s3,
    input logic                      merge_ctrl_commit_valid_s4,
    // The job fields are used by the entry file
    /* verilator lint_off UNUSEDSIGNAL */
    input comb_commit_t              merge_ctrl_commit_s4
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_RELEASE = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_QTHRESH0 = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_QTHRESH1 = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_QLEVEL0 = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_QLEVEL1 = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARITY_LOG = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_PACKETS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMBINED = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARITY_EVENTS = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_FRAME_EVENTS = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MISMATCH_EVENTS = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_NO_COPY_EVENTS = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_BEATS_PASSED = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_ENTRY0 = 12'h080;

  localparam int PROCESS_W = comb_process_w(PROCS);
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4844_4310;
  localparam int REG_WORDS = 48;
  localparam int LOG_VALID_BIT = 31;
  localparam int RELEASE_ALL_BIT = 8;

  // Table registers in address order, one 7-bit field a byte
  localparam int TABLE_REGS = 4;
  localparam int TABLE_BYTES = TABLE_REGS * APB_STRB_W;
  localparam int REG_QTHRESH0 = 0;
  localparam int REG_QLEVEL0 = 2;

  // Counters in address order, all 32 bits and saturating
  localparam int COUNTERS = 7;
  localparam int COUNT_PACKETS = 0;
  localparam int COUNT_COMBINED = 1;
  localparam int COUNT_PARITY = 2;
  localparam int COUNT_FRAME = 3;
  localparam int COUNT_MISMATCH = 4;
  localparam int COUNT_NO_COPY = 5;
  localparam int COUNT_PASSED = 6;
  localparam int COUNT_W = 32;
  localparam int EVENT_COUNT_W = $clog2(HALVES + 1);
  localparam logic [COUNTERS-1:0][APB_ADDR_W-1:0] COUNT_ADDR = {
    ADDR_BEATS_PASSED,
    ADDR_NO_COPY_EVENTS,
    ADDR_MISMATCH_EVENTS,
    ADDR_FRAME_EVENTS,
    ADDR_PARITY_EVENTS,
    ADDR_COMBINED,
    ADDR_PACKETS
  };

  typedef struct packed {
    logic              valid;
    logic              half;
    logic [NB_W-1:0]   index;
    logic [PROC_W-1:0] proc;
  } log_t;

  function automatic int index_of(input logic [APB_ADDR_W-1:0] address);
    return int'(address) >> 2;
  endfunction

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  comb_table_t                                table_q;
  log_t                                       parity_log;
  logic        [   COUNTERS-1:0][COUNT_W-1:0] count_value;
  logic        [COMB_EVENTS-1:0]              irq_status;
  logic        [COMB_EVENTS-1:0]              irq_enable;

  // ---------------------------------------------------------------------------
  // Transfer control
  // ---------------------------------------------------------------------------
  logic                                       busy;
  logic                                       write_ok;
  logic                                       table_write;
  logic                                       table_refused;
  logic                                       pslverr_q;
  logic        [ APB_ADDR_W-1:0]              word_addr;
  logic        [ APB_DATA_W-1:0]              strobe_mask;
  // Only the release and clear bits are taken from it
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ APB_DATA_W-1:0]              masked_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       transfer_begin;
  logic                                       transfer_end;

  assign word_addr = {paddr[APB_ADDR_W-1:2], 2'b00};
  for (genvar byte_index = 0; byte_index < APB_STRB_W; byte_index++) begin : g_strobe
    assign strobe_mask[8*byte_index+:8] = {8{pstrb[byte_index]}};
  end
  assign masked_wdata   = pwdata & strobe_mask;

  // A transfer whose setup phase fell in reset is taken up in its access phase
  assign transfer_begin = psel && !busy;
  assign transfer_end   = psel && penable && pready;

  // ---------------------------------------------------------------------------
  // Read mux and access rules
  // ---------------------------------------------------------------------------
  logic [TABLE_BYTES-1:0][   LEVEL_W-1:0] table_field;
  logic [ TABLE_REGS-1:0][APB_DATA_W-1:0] table_value;
  logic [      PROCS-1:0][APB_DATA_W-1:0] entry_value;
  logic [ APB_DATA_W-1:0]                 status_value;
  logic [ APB_DATA_W-1:0]                 log_value;
  logic [ APB_DATA_W-1:0]                 read_value;
  logic                                   mapped;
  logic                                   entry_addr;
  logic                                   table_addr;

  // Byte view of the table: T1 to T7 in bytes 0 to 6, R0 to R7 in bytes 8 to 15
  always_comb begin
    table_field = '0;
    for (int field = 0; field < THRESHOLDS; field++) begin
      table_field[REG_QTHRESH0*APB_STRB_W+field] = table_q.threshold[field];
    end
    for (int field = 0; field < LEVELS; field++) begin
      table_field[REG_QLEVEL0*APB_STRB_W+field] = table_q.level[field];
    end
  end

  for (genvar register = 0; register < TABLE_REGS; register++) begin : g_table_value
    for (genvar byte_index = 0; byte_index < APB_STRB_W; byte_index++) begin : g_byte
      assign table_value[register][8*byte_index+:8] = {
        1'b0, table_field[register*APB_STRB_W+byte_index]
      };
    end
  end

  for (genvar proc = 0; proc < PROCS; proc++) begin : g_entry_value
    assign entry_value[proc] = {
      12'd0,
      entry_regs_entry[proc].copies,
      3'd0,
      entry_regs_entry[proc].nb_m1,
      7'd0,
      entry_regs_entry[proc].valid
    };
  end

  assign status_value = {19'd0, ENTRIES_W'(entry_regs_valid_count), 4'd0, entry_regs_in_flight};
  assign log_value = {
    parity_log.valid, 14'd0, parity_log.half, 3'd0, parity_log.index, 4'd0, parity_log.proc
  };

  assign entry_addr = (word_addr >= ADDR_ENTRY0) &&
                      (word_addr < ADDR_ENTRY0 + APB_ADDR_W'(4 * PROCS));
  assign table_addr = (word_addr == ADDR_QTHRESH0) || (word_addr == ADDR_QTHRESH1) ||
                      (word_addr == ADDR_QLEVEL0) || (word_addr == ADDR_QLEVEL1);

  always_comb begin
    read_value = '0;
    mapped     = 1'b1;
    unique case (word_addr)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_STATUS: read_value = status_value;
      ADDR_RELEASE: read_value = '0;
      ADDR_QTHRESH0: read_value = table_value[0];
      ADDR_QTHRESH1: read_value = table_value[1];
      ADDR_QLEVEL0: read_value = table_value[2];
      ADDR_QLEVEL1: read_value = table_value[3];
      ADDR_IRQ_STATUS: read_value = APB_DATA_W'(irq_status);
      ADDR_IRQ_ENABLE: read_value = APB_DATA_W'(irq_enable);
      ADDR_PARITY_LOG: read_value = log_value;
      ADDR_PACKETS: read_value = count_value[COUNT_PACKETS];
      ADDR_COMBINED: read_value = count_value[COUNT_COMBINED];
      ADDR_PARITY_EVENTS: read_value = count_value[COUNT_PARITY];
      ADDR_FRAME_EVENTS: read_value = count_value[COUNT_FRAME];
      ADDR_MISMATCH_EVENTS: read_value = count_value[COUNT_MISMATCH];
      ADDR_NO_COPY_EVENTS: read_value = count_value[COUNT_NO_COPY];
      ADDR_BEATS_PASSED: read_value = count_value[COUNT_PASSED];
      default: begin
        if (entry_addr) begin
          read_value = entry_value[word_addr[2+:PROCESS_W]];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // APB response
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      write_ok    <= 1'b0;
      table_write <= 1'b0;
      pready      <= 1'b0;
      pslverr_q   <= 1'b0;
      prdata      <= '0;
    end else begin
      if (transfer_end) begin
        busy        <= 1'b0;
        table_write <= 1'b0;
        pready      <= 1'b0;
        pslverr_q   <= 1'b0;
        prdata      <= '0;
      end else if (transfer_begin) begin
        busy        <= 1'b1;
        write_ok    <= pwrite && mapped;
        table_write <= pwrite && table_addr;
        pready      <= 1'b1;
        pslverr_q   <= !mapped;
        prdata      <= pwrite ? '0 : read_value;
      end
    end
  end

  // A table write is judged on the entries and packets of its access cycle,
  // so its error response is formed from flops in that cycle.
  assign table_refused = table_write && !entry_regs_idle;
  assign pslverr       = pslverr_q || table_refused;

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  logic                 write_commit;
  logic [REG_WORDS-1:0] write_hit;
  logic [REG_WORDS-1:0] clear_hit;

  assign write_commit = transfer_end && pwrite && write_ok;

  always_comb begin
    write_hit = '0;
    if (write_commit && index_of(word_addr) < REG_WORDS) begin
      write_hit[index_of(word_addr)] = 1'b1;
    end
  end

  // Counters clear on any write that has a strobe set
  assign clear_hit = (pstrb != '0) ? write_hit : '0;

  // Quantizer table, written a byte at a time
  logic [TABLE_BYTES-1:0] table_byte_write;

  for (genvar register = 0; register < TABLE_REGS; register++) begin : g_table_write
    for (genvar byte_index = 0; byte_index < APB_STRB_W; byte_index++) begin : g_byte
      assign table_byte_write[register*APB_STRB_W+byte_index] = write_hit[index_of(
          ADDR_QTHRESH0+APB_ADDR_W'(4*register)
      )] && pstrb[byte_index] && !table_refused;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= COMB_TABLE_RESET;
    end else begin
      for (int field = 0; field < THRESHOLDS; field++) begin
        if (table_byte_write[REG_QTHRESH0*APB_STRB_W+field]) begin
          table_q.threshold[field] <= pwdata[8*(field%APB_STRB_W)+:LEVEL_W];
        end
      end
      for (int field = 0; field < LEVELS; field++) begin
        if (table_byte_write[REG_QLEVEL0*APB_STRB_W+field]) begin
          table_q.level[field] <= pwdata[8*(field%APB_STRB_W)+:LEVEL_W];
        end
      end
    end
  end

  assign ctrl_merge_table = table_q;

  // Release of one process or of all
  always_comb begin
    regs_entry_release = '0;
    if (write_hit[index_of(ADDR_RELEASE)] && pstrb[0]) begin
      if (masked_wdata[RELEASE_ALL_BIT]) begin
        regs_entry_release = '1;
      end else begin
        regs_entry_release[pwdata[PROC_W-1:0]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic                     parity_any;
  logic [EVENT_COUNT_W-1:0] parity_events;
  logic                     frame_event;
  logic                     mismatch_event;
  logic                     no_copy_event;
  logic                     combined_event;

  assign parity_any = merge_ctrl_parity_fail_s2 != '0;
  assign parity_events = EVENT_COUNT_W'(merge_ctrl_parity_fail_s2[0]) +
                         EVENT_COUNT_W'(merge_ctrl_parity_fail_s2[1]);
  assign frame_event = merge_ctrl_commit_valid_s4 && merge_ctrl_commit_s4.frame_error;
  assign mismatch_event = merge_ctrl_commit_valid_s4 &&
                          (merge_ctrl_commit_s4.copy == COPY_MISMATCH);
  assign no_copy_event = merge_ctrl_commit_valid_s4 && (merge_ctrl_commit_s4.copy == COPY_MISSING);
  assign combined_event = merge_ctrl_commit_valid_s4 && (merge_ctrl_commit_s4.copy == COPY_USED);

  // ---------------------------------------------------------------------------
  // Parity log
  // ---------------------------------------------------------------------------
  logic log_clear;
  logic log_open;
  log_t log_new;

  // Half 0 is logged when both halves fail
  assign log_new = '{
          valid: 1'b1,
          half: !merge_ctrl_parity_fail_s2[0],
          index: merge_ctrl_parity_s2.index,
          proc: merge_ctrl_parity_s2.proc
      };

  // An event in the cycle of a clearing write is not shown yet, so it is
  // logged after the clear
  assign log_clear = write_hit[index_of(ADDR_PARITY_LOG)] && masked_wdata[LOG_VALID_BIT];
  assign log_open = !parity_log.valid || log_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_log <= '0;
    end else if (parity_any && log_open) begin
      parity_log <= log_new;
    end else if (log_clear) begin
      parity_log.valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Events are registered first so that every incrementer starts at a flop. A
  // counter therefore shows an event a cycle after the log does, and an event
  // in the access cycle of a clearing write or the cycle before is counted
  // after the clear.
  logic [COUNTERS-1:0][EVENT_COUNT_W-1:0] count_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_event <= '0;
    end else begin
      count_event[COUNT_PACKETS]  <= EVENT_COUNT_W'(merge_ctrl_commit_valid_s4);
      count_event[COUNT_COMBINED] <= EVENT_COUNT_W'(combined_event);
      count_event[COUNT_PARITY]   <= parity_events;
      count_event[COUNT_FRAME]    <= EVENT_COUNT_W'(frame_event);
      count_event[COUNT_MISMATCH] <= EVENT_COUNT_W'(mismatch_event);
      count_event[COUNT_NO_COPY]  <= EVENT_COUNT_W'(no_copy_event);
      count_event[COUNT_PASSED]   <= EVENT_COUNT_W'(merge_ctrl_passed_s3);
    end
  end

  // At most two events come in one cycle, so each counter steps by one or two
  // through two incrementers, which synthesis builds far shallower than a
  // general adder, and saturates where the stepped bits are all ones.
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_count
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] step_one;
    logic [COUNT_W-1:0] step_two;
    logic               two;
    logic               overflow;

    assign two      = count_event[counter] == EVENT_COUNT_W'(HALVES);
    assign step_one = count + 1'b1;
    assign step_two = {count[COUNT_W-1:1] + 1'b1, count[0]};
    assign overflow = two ? &count[COUNT_W-1:1] : &count;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count <= '0;
      end else if (clear_hit[index_of(COUNT_ADDR[counter])]) begin
        count <= COUNT_W'(count_event[counter]);
      end else if (count_event[counter] != '0) begin
        count <= overflow ? '1 : (two ? step_two : step_one);
      end
    end

    assign count_value[counter] = count;
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  logic [COMB_EVENTS-1:0] irq_set;
  logic [COMB_EVENTS-1:0] irq_clear;

  always_comb begin
    irq_set                 = '0;
    irq_set[EVENT_PARITY]   = parity_any;
    irq_set[EVENT_FRAME]    = frame_event;
    irq_set[EVENT_MISMATCH] = mismatch_event;
    irq_set[EVENT_NO_COPY]  = no_copy_event;
  end

  assign irq_clear = write_hit[index_of(ADDR_IRQ_STATUS)] ? masked_wdata[COMB_EVENTS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable <= '0;
    end else if (write_hit[index_of(ADDR_IRQ_ENABLE)] && pstrb[0]) begin
      irq_enable <= pwdata[COMB_EVENTS-1:0];
    end
  end

  assign irq = |(irq_status & irq_enable);

endmodule
