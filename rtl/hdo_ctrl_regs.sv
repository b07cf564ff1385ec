// =============================================================================
// hdo_ctrl_regs.sv : APB4 register file, counters, ECC log, interrupt
// =============================================================================

module hdo_ctrl_regs
  import hdo_pkg::*;
#(
    parameter int LANES    = hdo_pkg::LANES,
    parameter int PATTERNS = hdo_pkg::PATTERNS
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

    // Configuration
    output slot_cfg_t [           1:0] ctrl_ingest_slot_cfg,
    output logic      [MAG_BITS_W-1:0] ctrl_ingest_mag_bits,
    output logic      [     SAT_W-1:0] ctrl_ingest_sat_limit,

    // Job events
    input logic ingest_ctrl_admit,
    input logic ingest_ctrl_discard,
    input logic result_all_commit,
    input logic result_all_commit_error,

    // Sequencer
    output logic       regs_seq_abort,
    input  logic [1:0] seq_regs_jobs,
    input  logic       seq_regs_abort_pending,
    input  logic       seq_regs_abort_done,

    // Memory access
    input  logic     [           1:0] mem_regs_slot_load,
    output logic                      regs_mem_req,
    output logic                      regs_mem_write,
    output mem_sel_e                  regs_mem_select,
    output logic     [ECC_ADDR_W-1:0] regs_mem_address,
    output logic     [GEN_DATA_W-1:0] regs_mem_wdata,
    input  logic                      mem_regs_done,
    input  logic     [GEN_DATA_W-1:0] mem_regs_rdata,
    input  logic                      mem_regs_corrected,
    input  logic                      mem_regs_uncorrectable,

    // ECC events
    input ecc_event_t             mem_regs_ecc,
    input ecc_event_t [LANES-1:0] stop_ctrl_ecc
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
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOT0_BASE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOT1_CTRL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOT1_GEOM = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOT1_BASE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_ADDR = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_CMD = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_STATUS = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_DATA0 = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_DATA1 = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_DATA2 = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_DATA3 = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_LOG = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_CORRECTED = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_UNCORRECTABLE = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_JOBS_ADMITTED = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULTS = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRORS = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_BEATS_DISCARDED = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h074;

  // Job and beat counters, in address order
  localparam int COUNT_ADMITTED = 0;
  localparam int COUNT_RESULTS = 1;
  localparam int COUNT_ERRORS = 2;
  localparam int COUNT_DISCARDED = 3;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4844_4F10;
  localparam logic [MAG_BITS_W-1:0] MAG_BITS_RESET = 3'd5;
  localparam logic [MAG_BITS_W-1:0] MAG_BITS_MIN = 3'd3;
  localparam logic [MAG_BITS_W-1:0] MAG_BITS_MAX = 3'd5;
  localparam logic [SAT_W-1:0] SAT_LIMIT_RESET = 8'hFF;
  localparam int ECC_COUNT_W = 16;
  localparam int JOB_COUNT_W = 32;
  localparam int JOB_COUNTERS = 4;
  localparam int EVENTS = LANES + 1;
  localparam int EVENT_COUNT_W = $clog2(EVENTS + 1);
  localparam int PATTERN_WORDS = PATTERNS / LANES;
  localparam int MEM_DATA_WORDS = GEN_DATA_W / APB_DATA_W;

  typedef enum logic [1:0] {
    MEM_IDLE,
    MEM_CHECK,
    MEM_WAIT
  } mem_phase_e;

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
  logic       [    MAG_BITS_W-1:0]                  mag_bits;
  logic       [         SAT_W-1:0]                  sat_limit;
  slot_cfg_t  [               1:0]                  slot_cfg;
  mem_sel_e                                         mem_select;
  logic       [    ECC_ADDR_W-1:0]                  mem_address;
  logic       [MEM_DATA_WORDS-1:0][ APB_DATA_W-1:0] mem_data;
  logic                                             mem_status_corrected;
  logic                                             mem_status_uncorrectable;
  ecc_event_t                                       ecc_log;
  logic       [   ECC_COUNT_W-1:0]                  ecc_corrected_count;
  logic       [   ECC_COUNT_W-1:0]                  ecc_uncorrectable_count;
  logic       [  JOB_COUNTERS-1:0][JOB_COUNT_W-1:0] job_count;
  logic       [               4:0]                  irq_status;
  logic       [               4:0]                  irq_enable;

  // ---------------------------------------------------------------------------
  // Transfer control
  // ---------------------------------------------------------------------------
  logic                                             busy;
  logic                                             write_ok;
  mem_phase_e                                       mem_phase;
  logic       [    APB_ADDR_W-1:0]                  word_addr;
  logic       [    APB_DATA_W-1:0]                  strobe_mask;
  // Only the command, abort and clear bits are taken from it
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [    APB_DATA_W-1:0]                  masked_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             transfer_begin;
  logic                                             transfer_end;
  logic                                             mem_cmd_begin;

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
  logic [APB_DATA_W-1:0] read_value;
  logic                  mapped;
  logic                  write_refused;
  // Reserved bits of a merged write are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] config_merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  slot_locked;

  assign config_merged = merge_bytes({16'd0, sat_limit, 5'd0, mag_bits}, pwdata, pstrb);

  always_comb begin
    read_value = '0;
    mapped     = 1'b1;
    unique case (word_addr)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_CONTROL: read_value = '0;
      ADDR_STATUS:
      read_value = {
        27'd0, mem_regs_slot_load[1], mem_regs_slot_load[0], seq_regs_abort_pending, seq_regs_jobs
      };
      ADDR_CONFIG: read_value = {16'd0, sat_limit, 5'd0, mag_bits};
      ADDR_SLOT0_CTRL: read_value = {31'd0, slot_cfg[0].enable};
      ADDR_SLOT0_GEOM:
      read_value = {8'd0, slot_cfg[0].param.d, 1'b0, slot_cfg[0].param.k, slot_cfg[0].param.n};
      ADDR_SLOT0_BASE: read_value = {22'd0, slot_cfg[0].param.base};
      ADDR_SLOT1_CTRL: read_value = {31'd0, slot_cfg[1].enable};
      ADDR_SLOT1_GEOM:
      read_value = {8'd0, slot_cfg[1].param.d, 1'b0, slot_cfg[1].param.k, slot_cfg[1].param.n};
      ADDR_SLOT1_BASE: read_value = {22'd0, slot_cfg[1].param.base};
      ADDR_MEM_ADDR: read_value = {14'd0, mem_select, 6'd0, mem_address};
      ADDR_MEM_CMD: read_value = '0;
      ADDR_MEM_STATUS: read_value = {30'd0, mem_status_uncorrectable, mem_status_corrected};
      ADDR_MEM_DATA0: read_value = mem_data[0];
      ADDR_MEM_DATA1: read_value = mem_data[1];
      ADDR_MEM_DATA2: read_value = mem_data[2];
      ADDR_MEM_DATA3: read_value = mem_data[3];
      ADDR_ECC_LOG:
      read_value = {
        ecc_log.valid,
        8'd0,
        ecc_log.uncorrectable,
        ecc_log.memory,
        ecc_log.address,
        1'b0,
        ecc_log.syndrome
      };
      ADDR_ECC_CORRECTED: read_value = {16'd0, ecc_corrected_count};
      ADDR_ECC_UNCORRECTABLE: read_value = {16'd0, ecc_uncorrectable_count};
      ADDR_JOBS_ADMITTED: read_value = job_count[COUNT_ADMITTED];
      ADDR_RESULTS: read_value = job_count[COUNT_RESULTS];
      ADDR_ERRORS: read_value = job_count[COUNT_ERRORS];
      ADDR_BEATS_DISCARDED: read_value = job_count[COUNT_DISCARDED];
      ADDR_IRQ_STATUS: read_value = {27'd0, irq_status};
      ADDR_IRQ_ENABLE: read_value = {27'd0, irq_enable};
      default: mapped = 1'b0;
    endcase
  end

  always_comb begin
    slot_locked = 1'b0;
    if (word_addr == ADDR_SLOT0_GEOM || word_addr == ADDR_SLOT0_BASE) begin
      slot_locked = slot_cfg[0].enable;
    end
    if (word_addr == ADDR_SLOT1_GEOM || word_addr == ADDR_SLOT1_BASE) begin
      slot_locked = slot_cfg[1].enable;
    end
  end

  assign write_refused = slot_locked || ((word_addr == ADDR_CONFIG) && (
      config_merged[MAG_BITS_W-1:0] < MAG_BITS_MIN || config_merged[MAG_BITS_W-1:0] > MAG_BITS_MAX));

  // ---------------------------------------------------------------------------
  // Memory command rules
  // ---------------------------------------------------------------------------
  logic mem_write_bit;
  logic mem_read_bit;
  logic mem_cmd_refused;
  logic mem_generator;
  logic mem_slot;

  assign mem_write_bit = masked_wdata[0];
  assign mem_read_bit  = masked_wdata[1];
  assign mem_generator = (mem_select == MEM_SLOT0) || (mem_select == MEM_SLOT1);
  assign mem_slot      = mem_select == MEM_SLOT1;

  always_comb begin
    mem_cmd_refused = 1'b0;
    if (mem_write_bit == mem_read_bit) begin
      mem_cmd_refused = 1'b1;
    end
    if (mem_select == MEM_NONE) begin
      mem_cmd_refused = 1'b1;
    end
    if (mem_generator && (int'(mem_address) >= GEN_ROWS)) begin
      mem_cmd_refused = 1'b1;
    end
    if ((mem_select == MEM_PATTERN) && (int'(mem_address) >= PATTERN_WORDS)) begin
      mem_cmd_refused = 1'b1;
    end
    if (mem_generator && mem_write_bit &&
        (slot_cfg[mem_slot].enable || mem_regs_slot_load[mem_slot])) begin
      mem_cmd_refused = 1'b1;
    end
  end

  assign regs_mem_req     = (mem_phase == MEM_CHECK) && !mem_cmd_refused;
  assign regs_mem_write   = mem_write_bit;
  assign regs_mem_select  = mem_select;
  assign regs_mem_address = mem_address;
  assign regs_mem_wdata   = mem_data;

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

      // Memory commands check at the access phase, after any admission
      // that the previous transfer allowed has reached the load status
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
  logic write_commit;

  assign write_commit = transfer_end && pwrite && write_ok;

  localparam int REG_WORDS = 32;

  function automatic int index_of(input logic [APB_ADDR_W-1:0] address);
    return int'(address) >> 2;
  endfunction

  logic [REG_WORDS-1:0] write_hit;
  logic [REG_WORDS-1:0] clear_hit;

  always_comb begin
    write_hit = '0;
    if (write_commit && index_of(word_addr) < REG_WORDS) begin
      write_hit[index_of(word_addr)] = 1'b1;
    end
  end

  // Counters clear on any write that has a strobe set
  assign clear_hit = (pstrb != '0) ? write_hit : '0;

  assign regs_seq_abort = write_hit[index_of(ADDR_CONTROL)] && masked_wdata[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_bits  <= MAG_BITS_RESET;
      sat_limit <= SAT_LIMIT_RESET;
    end else if (write_hit[index_of(ADDR_CONFIG)]) begin
      mag_bits  <= config_merged[MAG_BITS_W-1:0];
      sat_limit <= config_merged[15:8];
    end
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    localparam logic [APB_ADDR_W-1:0] SLOT_OFFSET = APB_ADDR_W'(slot * 16);
    // Reserved bits of a merged write are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [APB_DATA_W-1:0] geom_merged;
    logic [APB_DATA_W-1:0] base_merged;
    /* verilator lint_on UNUSEDSIGNAL */

    assign geom_merged = merge_bytes(
        {
          8'd0, slot_cfg[slot].param.d, 1'b0, slot_cfg[slot].param.k, slot_cfg[slot].param.n
        },
        pwdata,
        pstrb
    );
    assign base_merged = merge_bytes({22'd0, slot_cfg[slot].param.base}, pwdata, pstrb);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_cfg[slot].enable <= 1'b0;
      end else if (write_hit[index_of(ADDR_SLOT0_CTRL+SLOT_OFFSET)] && pstrb[0]) begin
        slot_cfg[slot].enable <= pwdata[0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_cfg[slot].param.n <= '0;
        slot_cfg[slot].param.k <= '0;
        slot_cfg[slot].param.d <= '0;
      end else if (write_hit[index_of(ADDR_SLOT0_GEOM+SLOT_OFFSET)]) begin
        slot_cfg[slot].param.n <= geom_merged[7:0];
        slot_cfg[slot].param.k <= geom_merged[14:8];
        slot_cfg[slot].param.d <= geom_merged[23:16];
      end
    end

    // Base is a multiple of four, so its two low bits are not stored
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_cfg[slot].param.base <= '0;
      end else if (write_hit[index_of(ADDR_SLOT0_BASE+SLOT_OFFSET)]) begin
        slot_cfg[slot].param.base <= {base_merged[PAT_W-1:2], 2'b00};
      end
    end
  end

  assign ctrl_ingest_slot_cfg  = slot_cfg;
  assign ctrl_ingest_mag_bits  = mag_bits;
  assign ctrl_ingest_sat_limit = sat_limit;

  // ---------------------------------------------------------------------------
  // Indirect memory registers
  // ---------------------------------------------------------------------------
  // Reserved bits of a merged write are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] mem_addr_merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  mem_read_done;

  assign mem_addr_merged = merge_bytes({14'd0, mem_select, 6'd0, mem_address}, pwdata, pstrb);
  assign mem_read_done   = (mem_phase == MEM_WAIT) && mem_regs_done && !regs_mem_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_select  <= MEM_SLOT0;
      mem_address <= '0;
    end else if (write_hit[index_of(ADDR_MEM_ADDR)]) begin
      mem_select  <= mem_sel_e'(mem_addr_merged[17:16]);
      mem_address <= mem_addr_merged[ECC_ADDR_W-1:0];
    end
  end

  for (genvar word = 0; word < MEM_DATA_WORDS; word++) begin : g_mem_data
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mem_data[word] <= '0;
      end else if (mem_read_done) begin
        mem_data[word] <= mem_regs_rdata[APB_DATA_W*word+:APB_DATA_W];
      end else if (write_hit[index_of(ADDR_MEM_DATA0+APB_ADDR_W'(4*word))]) begin
        mem_data[word] <= merge_bytes(mem_data[word], pwdata, pstrb);
      end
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
  ecc_event_t [       EVENTS-1:0] events;
  ecc_event_t                     last_event;
  logic       [EVENT_COUNT_W-1:0] corrected_events;
  logic       [EVENT_COUNT_W-1:0] uncorrectable_events;

  assign events = {stop_ctrl_ecc, mem_regs_ecc};

  // Later entries win, so the highest pattern lane stays in the log
  always_comb begin
    last_event           = '0;
    corrected_events     = '0;
    uncorrectable_events = '0;
    for (int index = 0; index < EVENTS; index++) begin
      if (events[index].valid) begin
        last_event = events[index];
        if (events[index].uncorrectable) begin
          uncorrectable_events = uncorrectable_events + 1'b1;
        end else begin
          corrected_events = corrected_events + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_log <= '0;
    end else if (last_event.valid) begin
      ecc_log <= last_event;
    end else if (write_hit[index_of(ADDR_ECC_LOG)] && masked_wdata[31]) begin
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
  logic [ JOB_COUNTERS-1:0] job_event;
  logic [EVENT_COUNT_W-1:0] corrected_event_count;
  logic [EVENT_COUNT_W-1:0] uncorrectable_event_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_event                 <= '0;
      corrected_event_count     <= '0;
      uncorrectable_event_count <= '0;
    end else begin
      job_event[COUNT_ADMITTED]  <= ingest_ctrl_admit;
      job_event[COUNT_RESULTS]   <= result_all_commit;
      job_event[COUNT_ERRORS]    <= result_all_commit_error;
      job_event[COUNT_DISCARDED] <= ingest_ctrl_discard;
      corrected_event_count      <= corrected_events;
      uncorrectable_event_count  <= uncorrectable_events;
    end
  end

  function automatic logic [ECC_COUNT_W-1:0] saturating_add(
      input logic [ECC_COUNT_W-1:0] value, input logic [EVENT_COUNT_W-1:0] increment);
    logic [ECC_COUNT_W:0] sum;
    sum = {1'b0, value} + (ECC_COUNT_W + 1)'(increment);
    return sum[ECC_COUNT_W] ? '1 : sum[ECC_COUNT_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corrected_count <= '0;
    end else if (clear_hit[index_of(ADDR_ECC_CORRECTED)]) begin
      ecc_corrected_count <= ECC_COUNT_W'(corrected_event_count);
    end else begin
      ecc_corrected_count <= saturating_add(ecc_corrected_count, corrected_event_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_uncorrectable_count <= '0;
    end else if (clear_hit[index_of(ADDR_ECC_UNCORRECTABLE)]) begin
      ecc_uncorrectable_count <= ECC_COUNT_W'(uncorrectable_event_count);
    end else begin
      ecc_uncorrectable_count <= saturating_add(ecc_uncorrectable_count, uncorrectable_event_count);
    end
  end

  // Job and beat counters sit at consecutive words from JOBS_ADMITTED
  for (genvar counter = 0; counter < JOB_COUNTERS; counter++) begin : g_job_count
    localparam logic [APB_ADDR_W-1:0] COUNT_ADDR = ADDR_JOBS_ADMITTED + APB_ADDR_W'(4 * counter);
    logic [JOB_COUNT_W-1:0] count;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count <= '0;
      end else if (clear_hit[index_of(COUNT_ADDR)]) begin
        count <= JOB_COUNT_W'(job_event[counter]);
      end else if (job_event[counter]) begin
        count <= count + 1'b1;
      end
    end

    assign job_count[counter] = count;
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  logic [4:0] irq_set;
  logic [4:0] irq_clear;

  assign irq_set = {
    seq_regs_abort_done,
    result_all_commit_error,
    uncorrectable_events != '0,
    corrected_events != '0,
    result_all_commit
  };
  assign irq_clear = write_hit[index_of(ADDR_IRQ_STATUS)] ? masked_wdata[4:0] : '0;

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
      irq_enable <= pwdata[4:0];
    end
  end

  assign irq = |(irq_status & irq_enable);

endmodule
