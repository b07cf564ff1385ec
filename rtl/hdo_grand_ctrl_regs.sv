// =============================================================================
// hdo_grand_ctrl_regs.sv : APB4 registers, counters, ECC log, interrupt
// =============================================================================

module hdo_grand_ctrl_regs
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
(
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

    // Configuration
    output grand_slot_cfg_t [GRAND_SLOTS-1:0] ctrl_ingest_slot_cfg,
    output logic            [     NPOS_W-1:0] ctrl_ingest_sat_limit,

    // Job events
    input logic ingest_ctrl_admit,
    input logic ingest_ctrl_discard,
    input logic result_all_commit,
    input logic result_all_commit_error,

    // Sequencer
    output logic                    regs_seq_abort,
    input  logic [GRAND_JOBS_W-1:0] seq_regs_jobs,
    input  logic                    seq_all_abort_pending,
    input  logic                    seq_regs_abort_done,
    input  logic [ GRAND_SLOTS-1:0] seq_regs_slot_gather,

    // Column access
    output logic                  regs_mem_start,
    output logic                  regs_mem_write,
    output logic                  regs_mem_slot,
    output logic [POSITION_W-1:0] regs_mem_column,
    output logic [COL_DATA_W-1:0] regs_mem_wdata,
    input  logic                  mem_regs_done,
    input  logic [COL_DATA_W-1:0] mem_regs_rdata,
    input  logic                  mem_regs_corrected,
    input  logic                  mem_regs_uncorrectable,

    // Gather ECC events, one per column of a row
    input grand_ecc_event_t [COLS_PER_ROW-1:0] gather_ctrl_ecc
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONTROL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOT0_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOT0_GEOM = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOT1_CTRL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOT1_GEOM = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_ADDR = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_CMD = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_STATUS = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_DATA = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_LOG = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_CORRECTED = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_UNCORRECTABLE = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_JOBS_ADMITTED = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULTS = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRORS = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_BEATS_DISCARDED = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h074;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4844_4710;
  localparam logic [NPOS_W-1:0] SAT_LIMIT_RESET = 9'h1FF;
  localparam int IRQ_W = 5;

  // Counters in address order, the two ECC counters saturating at 16 bits
  // and the rest wrapping at 32 bits
  localparam int COUNTERS = 6;
  localparam int COUNT_CORRECTED = 0;
  localparam int COUNT_UNCORRECTABLE = 1;
  localparam int COUNT_ADMITTED = 2;
  localparam int COUNT_RESULTS = 3;
  localparam int COUNT_ERRORS = 4;
  localparam int COUNT_DISCARDED = 5;
  localparam int ECC_COUNT_W = 16;
  localparam int JOB_COUNT_W = 32;
  localparam logic [COUNTERS-1:0][APB_ADDR_W-1:0] COUNT_ADDR = {
    ADDR_BEATS_DISCARDED,
    ADDR_ERRORS,
    ADDR_RESULTS,
    ADDR_JOBS_ADMITTED,
    ADDR_ECC_UNCORRECTABLE,
    ADDR_ECC_CORRECTED
  };

  typedef enum logic [1:0] {
    MEM_IDLE,
    MEM_CHECK,
    MEM_WAIT
  } mem_phase_e;

  typedef struct packed {
    logic                  valid;
    logic                  uncorrectable;
    logic                  slot;
    logic [POSITION_W-1:0] column;
    logic [COL_SYN_W-1:0]  syndrome;
  } log_t;

  function automatic logic [APB_DATA_W-1:0] merge_bytes(input logic [APB_DATA_W-1:0] old_value,
                                                        input logic [APB_DATA_W-1:0] new_value,
                                                        input logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int byte_index = 0; byte_index < APB_STRB_W; byte_index++) begin
      merged[8*byte_index+:8] = strobe[byte_index] ? new_value[8*byte_index+:8]
                                                   : old_value[8*byte_index+:8];
    end
    return merged;
  endfunction

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  logic            [     NPOS_W-1:0]                  sat_limit;
  grand_slot_cfg_t [GRAND_SLOTS-1:0]                  slot_cfg;
  logic                                               mem_slot;
  logic            [ POSITION_W-1:0]                  mem_column;
  logic            [ COL_DATA_W-1:0]                  mem_data;
  logic                                               mem_status_corrected;
  logic                                               mem_status_uncorrectable;
  log_t                                               ecc_log;
  logic            [   COUNTERS-1:0][JOB_COUNT_W-1:0] count_value;
  logic            [      IRQ_W-1:0]                  irq_status;
  logic            [      IRQ_W-1:0]                  irq_enable;

  // ---------------------------------------------------------------------------
  // Transfer control
  // ---------------------------------------------------------------------------
  logic                                               busy;
  logic                                               write_ok;
  mem_phase_e                                         mem_phase;
  logic                                               mem_command_write;
  logic            [ APB_ADDR_W-1:0]                  word_addr;
  logic            [ APB_DATA_W-1:0]                  strobe_mask;
  // Only the command, abort and clear bits are taken from it
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [ APB_DATA_W-1:0]                  masked_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                               transfer_begin;
  logic                                               transfer_end;
  logic                                               mem_cmd_begin;

  assign word_addr = {paddr[APB_ADDR_W-1:2], 2'b00};
  for (genvar byte_index = 0; byte_index < APB_STRB_W; byte_index++) begin : g_strobe
    assign strobe_mask[8*byte_index+:8] = {8{pstrb[byte_index]}};
  end
  assign masked_wdata   = pwdata & strobe_mask;

  // A transfer whose setup phase fell in reset is taken up in its access phase
  assign transfer_begin = psel && !busy;
  assign transfer_end   = psel && penable && pready;
  assign mem_cmd_begin  = transfer_begin && pwrite && (word_addr == ADDR_MEM_CMD);

  // ---------------------------------------------------------------------------
  // Read mux and access rules
  // ---------------------------------------------------------------------------
  logic [ APB_DATA_W-1:0]                 read_value;
  logic                                   mapped;
  logic                                   write_refused;
  logic [ APB_DATA_W-1:0]                 config_value;
  logic [GRAND_SLOTS-1:0][APB_DATA_W-1:0] geom_value;
  logic [ APB_DATA_W-1:0]                 mem_addr_value;

  assign config_value   = {15'd0, sat_limit, 8'd0};
  assign mem_addr_value = {15'd0, mem_slot, 8'd0, mem_column};

  for (genvar slot = 0; slot < GRAND_SLOTS; slot++) begin : g_geom_value
    assign geom_value[slot] = {10'd0, slot_cfg[slot].param.r, 7'd0, slot_cfg[slot].param.n};
  end

  always_comb begin
    read_value = '0;
    mapped     = 1'b1;
    unique case (word_addr)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_CONTROL: read_value = '0;
      ADDR_STATUS: read_value = {27'd0, seq_regs_slot_gather, seq_all_abort_pending, seq_regs_jobs};
      ADDR_CONFIG: read_value = config_value;
      ADDR_SLOT0_CTRL: read_value = {31'd0, slot_cfg[0].enable};
      ADDR_SLOT0_GEOM: read_value = geom_value[0];
      ADDR_SLOT1_CTRL: read_value = {31'd0, slot_cfg[1].enable};
      ADDR_SLOT1_GEOM: read_value = geom_value[1];
      ADDR_MEM_ADDR: read_value = mem_addr_value;
      ADDR_MEM_CMD: read_value = '0;
      ADDR_MEM_STATUS: read_value = {30'd0, mem_status_uncorrectable, mem_status_corrected};
      ADDR_MEM_DATA: read_value = mem_data;
      ADDR_ECC_LOG:
      read_value = {
        ecc_log.valid,
        8'd0,
        ecc_log.uncorrectable,
        5'd0,
        ecc_log.slot,
        ecc_log.column,
        1'b0,
        ecc_log.syndrome
      };
      ADDR_ECC_CORRECTED: read_value = count_value[COUNT_CORRECTED];
      ADDR_ECC_UNCORRECTABLE: read_value = count_value[COUNT_UNCORRECTABLE];
      ADDR_JOBS_ADMITTED: read_value = count_value[COUNT_ADMITTED];
      ADDR_RESULTS: read_value = count_value[COUNT_RESULTS];
      ADDR_ERRORS: read_value = count_value[COUNT_ERRORS];
      ADDR_BEATS_DISCARDED: read_value = count_value[COUNT_DISCARDED];
      ADDR_IRQ_STATUS: read_value = {27'd0, irq_status};
      ADDR_IRQ_ENABLE: read_value = {27'd0, irq_enable};
      default: mapped = 1'b0;
    endcase
  end

  assign write_refused = ((word_addr == ADDR_SLOT0_GEOM) && slot_cfg[0].enable) ||
                         ((word_addr == ADDR_SLOT1_GEOM) && slot_cfg[1].enable);

  // ---------------------------------------------------------------------------
  // Column command rules
  // ---------------------------------------------------------------------------
  logic mem_write_bit;
  logic mem_read_bit;
  logic mem_cmd_refused;

  assign mem_write_bit = masked_wdata[0];
  assign mem_read_bit = masked_wdata[1];
  assign mem_cmd_refused = (mem_write_bit == mem_read_bit) ||
                           (mem_write_bit &&
                            (slot_cfg[mem_slot].enable || seq_regs_slot_gather[mem_slot]));

  assign regs_mem_start = (mem_phase == MEM_CHECK) && !mem_cmd_refused;
  assign regs_mem_write = mem_write_bit;
  assign regs_mem_slot = mem_slot;
  assign regs_mem_column = mem_column;
  assign regs_mem_wdata = mem_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_command_write <= 1'b0;
    end else if (regs_mem_start) begin
      mem_command_write <= mem_write_bit;
    end
  end

  // ---------------------------------------------------------------------------
  // APB response
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      write_ok  <= 1'b0;
      mem_phase <= MEM_IDLE;
      pready    <= 1'b0;
      pslverr   <= 1'b0;
      prdata    <= '0;
    end else begin
      if (transfer_end) begin
        busy    <= 1'b0;
        pready  <= 1'b0;
        pslverr <= 1'b0;
        prdata  <= '0;
      end else if (mem_cmd_begin) begin
        busy      <= 1'b1;
        write_ok  <= 1'b0;
        mem_phase <= MEM_CHECK;
      end else if (transfer_begin) begin
        busy     <= 1'b1;
        write_ok <= pwrite && mapped && !write_refused;
        pready   <= 1'b1;
        pslverr  <= !mapped || (pwrite && write_refused);
        prdata   <= pwrite ? '0 : read_value;
      end

      // A command is checked in its access phase, by which time an admission
      // allowed during the previous transfer has set its gather status
      if (mem_phase == MEM_CHECK) begin
        mem_phase <= mem_cmd_refused ? MEM_IDLE : MEM_WAIT;
        pready    <= mem_cmd_refused;
        pslverr   <= mem_cmd_refused;
      end
      if (mem_phase == MEM_WAIT && mem_regs_done) begin
        mem_phase <= MEM_IDLE;
        pready    <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  localparam int REG_WORDS = 32;

  logic                 write_commit;
  logic [REG_WORDS-1:0] write_hit;
  logic [REG_WORDS-1:0] clear_hit;

  function automatic int index_of(input logic [APB_ADDR_W-1:0] address);
    return int'(address) >> 2;
  endfunction

  assign write_commit = transfer_end && pwrite && write_ok;

  always_comb begin
    write_hit = '0;
    if (write_commit && index_of(word_addr) < REG_WORDS) begin
      write_hit[index_of(word_addr)] = 1'b1;
    end
  end

  // Counters clear on any write that has a strobe set
  assign clear_hit = (pstrb != '0) ? write_hit : '0;

  assign regs_seq_abort = write_hit[index_of(ADDR_CONTROL)] && masked_wdata[0];

  // Reserved bits of a merged write are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] config_merged;
  logic [APB_DATA_W-1:0] mem_addr_merged;
  /* verilator lint_on UNUSEDSIGNAL */

  assign config_merged   = merge_bytes(config_value, pwdata, pstrb);
  assign mem_addr_merged = merge_bytes(mem_addr_value, pwdata, pstrb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_limit <= SAT_LIMIT_RESET;
    end else if (write_hit[index_of(ADDR_CONFIG)]) begin
      sat_limit <= config_merged[8+:NPOS_W];
    end
  end

  for (genvar slot = 0; slot < GRAND_SLOTS; slot++) begin : g_slot
    localparam logic [APB_ADDR_W-1:0] SLOT_OFFSET = APB_ADDR_W'(slot * 16);
    // Reserved bits of a merged write are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [APB_DATA_W-1:0] geom_merged;
    /* verilator lint_on UNUSEDSIGNAL */

    assign geom_merged = merge_bytes(geom_value[slot], pwdata, pstrb);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_cfg[slot].enable <= 1'b0;
      end else if (write_hit[index_of(ADDR_SLOT0_CTRL+SLOT_OFFSET)] && pstrb[0]) begin
        slot_cfg[slot].enable <= pwdata[0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_cfg[slot].param <= '0;
      end else if (write_hit[index_of(ADDR_SLOT0_GEOM+SLOT_OFFSET)]) begin
        slot_cfg[slot].param.n <= geom_merged[0+:NPOS_W];
        slot_cfg[slot].param.r <= geom_merged[16+:R_W];
      end
    end
  end

  assign ctrl_ingest_slot_cfg  = slot_cfg;
  assign ctrl_ingest_sat_limit = sat_limit;

  // ---------------------------------------------------------------------------
  // Column access registers
  // ---------------------------------------------------------------------------
  logic mem_read_done;

  assign mem_read_done = (mem_phase == MEM_WAIT) && mem_regs_done && !mem_command_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_slot   <= 1'b0;
      mem_column <= '0;
    end else if (write_hit[index_of(ADDR_MEM_ADDR)]) begin
      mem_slot   <= mem_addr_merged[16];
      mem_column <= mem_addr_merged[POSITION_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_data <= '0;
    end else if (mem_read_done) begin
      mem_data <= mem_regs_rdata;
    end else if (write_hit[index_of(ADDR_MEM_DATA)]) begin
      mem_data <= merge_bytes(mem_data, pwdata, pstrb);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_status_corrected     <= 1'b0;
      mem_status_uncorrectable <= 1'b0;
    end else if (mem_read_done) begin
      mem_status_corrected     <= mem_regs_corrected;
      mem_status_uncorrectable <= mem_regs_uncorrectable;
    end
  end

  // ---------------------------------------------------------------------------
  // ECC events
  // ---------------------------------------------------------------------------
  log_t                   corrected_last;
  log_t                   uncorrectable_last;
  logic [COL_COUNT_W-1:0] corrected_events;
  logic [COL_COUNT_W-1:0] uncorrectable_events;
  logic                   log_clear;
  logic                   log_open;

  // Columns come in position order, so the last valid one of each kind has
  // the highest position of its kind in the row
  always_comb begin
    corrected_last       = '0;
    uncorrectable_last   = '0;
    corrected_events     = '0;
    uncorrectable_events = '0;
    for (int column = 0; column < COLS_PER_ROW; column++) begin
      if (gather_ctrl_ecc[column].valid && gather_ctrl_ecc[column].uncorrectable) begin
        uncorrectable_last = '{
            valid: 1'b1,
            uncorrectable: 1'b1,
            slot: gather_ctrl_ecc[column].slot,
            column: gather_ctrl_ecc[column].column,
            syndrome: gather_ctrl_ecc[column].syndrome
        };
        uncorrectable_events = uncorrectable_events + 1'b1;
      end
      if (gather_ctrl_ecc[column].valid && !gather_ctrl_ecc[column].uncorrectable) begin
        corrected_last = '{
            valid: 1'b1,
            uncorrectable: 1'b0,
            slot: gather_ctrl_ecc[column].slot,
            column: gather_ctrl_ecc[column].column,
            syndrome: gather_ctrl_ecc[column].syndrome
        };
        corrected_events = corrected_events + 1'b1;
      end
    end
  end

  // A corrected event is judged against the log as it stands after a clear in
  // the same cycle, so a clearing write lets it replace an uncorrectable entry
  assign log_clear = write_hit[index_of(ADDR_ECC_LOG)] && masked_wdata[31];
  assign log_open  = !ecc_log.valid || !ecc_log.uncorrectable || log_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_log <= '0;
    end else if (uncorrectable_last.valid) begin
      ecc_log <= uncorrectable_last;
    end else if (corrected_last.valid && log_open) begin
      ecc_log <= corrected_last;
    end else if (log_clear) begin
      ecc_log.valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Events are registered first so that every incrementer starts at a flop. A
  // counter therefore shows an event a cycle after the log does, and an event
  // in the access cycle of a clearing write or the cycle before is counted
  // after the clear.
  logic [COUNTERS-1:0][COL_COUNT_W-1:0] count_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_event <= '0;
    end else begin
      count_event[COUNT_CORRECTED]     <= corrected_events;
      count_event[COUNT_UNCORRECTABLE] <= uncorrectable_events;
      count_event[COUNT_ADMITTED]      <= COL_COUNT_W'(ingest_ctrl_admit);
      count_event[COUNT_RESULTS]       <= COL_COUNT_W'(result_all_commit);
      count_event[COUNT_ERRORS]        <= COL_COUNT_W'(result_all_commit_error);
      count_event[COUNT_DISCARDED]     <= COL_COUNT_W'(ingest_ctrl_discard);
    end
  end

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_count
    localparam bit SATURATE = counter < COUNT_ADMITTED;
    localparam int WIDTH = SATURATE ? ECC_COUNT_W : JOB_COUNT_W;
    logic [WIDTH-1:0] count;
    logic [  WIDTH:0] sum;

    // Job and beat events come one at a time, so those counters step by one
    if (SATURATE) begin : g_add
      assign sum = {1'b0, count} + (WIDTH + 1)'(count_event[counter]);
    end else begin : g_step
      assign sum = {1'b0, count} + 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count <= '0;
      end else if (clear_hit[index_of(COUNT_ADDR[counter])]) begin
        count <= WIDTH'(count_event[counter]);
      end else if (count_event[counter] != '0) begin
        count <= (SATURATE && sum[WIDTH]) ? '1 : sum[WIDTH-1:0];
      end
    end

    assign count_value[counter] = JOB_COUNT_W'(count);
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  assign irq_set = {
    seq_regs_abort_done,
    result_all_commit_error,
    uncorrectable_events != '0,
    corrected_events != '0,
    result_all_commit
  };
  assign irq_clear = write_hit[index_of(ADDR_IRQ_STATUS)] ? masked_wdata[IRQ_W-1:0] : '0;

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
      irq_enable <= pwdata[IRQ_W-1:0];
    end
  end

  assign irq = |(irq_status & irq_enable);

endmodule
