// =============================================================================
// hdo_ctrl_mem.sv : code and pattern RAMs, SECDED and port arbitration
// =============================================================================

module hdo_ctrl_mem
  import hdo_pkg::*;
#(
    parameter int NMAX     = hdo_pkg::NMAX,
    parameter int KMAX     = hdo_pkg::KMAX,
    parameter int LANES    = hdo_pkg::LANES,
    parameter int PATTERNS = hdo_pkg::PATTERNS
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_ram,
    input logic ctrl_all_flush,

    // Admission
    input logic   ingest_ctrl_admit,
    // Only the load parameters are used
    /* verilator lint_off UNUSEDSIGNAL */
    input token_t ingest_ctrl_admit_token,
    /* verilator lint_on UNUSEDSIGNAL */

    // Working-array load
    output logic                      ctrl_gje_load_start,
    output logic                      ctrl_gje_load_valid,
    output logic   [$clog2(KMAX)-1:0] ctrl_gje_load_row,
    output logic   [        NMAX-1:0] ctrl_gje_load_data,
    output logic                      ctrl_gje_load_done,
    output cause_e                    ctrl_gje_load_cause,

    // Pattern reads
    input  logic                                      cand_ctrl_pat_req,
    input  logic     [PAT_ADDR_W-1:0]                 cand_ctrl_pat_addr,
    output logic                                      ctrl_cand_pat_gnt,
    output logic                                      ctrl_cand_pat_valid,
    output logic     [     LANES-1:0][PAT_DATA_W-1:0] ctrl_cand_pat_data,
    output pat_ecc_t [     LANES-1:0]                 ctrl_cand_pat_ecc,

    // Register access
    input  logic                        regs_mem_req,
    input  logic                        regs_mem_write,
    input  mem_sel_e                    regs_mem_select,
    input  logic       [ECC_ADDR_W-1:0] regs_mem_address,
    input  logic       [GEN_DATA_W-1:0] regs_mem_wdata,
    output logic                        mem_regs_done,
    output logic       [GEN_DATA_W-1:0] mem_regs_rdata,
    output logic                        mem_regs_corrected,
    output logic                        mem_regs_uncorrectable,
    output logic       [           1:0] mem_regs_slot_load,
    output ecc_event_t                  mem_regs_ecc
);

  localparam int SLOTS = 2;
  localparam int RAMS = SLOTS + 1;
  localparam int PATTERN_RAM = SLOTS;
  localparam int ROW_W = $clog2(KMAX);
  localparam int PATTERN_WORDS = PATTERNS / LANES;
  localparam int PATTERN_ADDR_W = $clog2(PATTERN_WORDS);
  localparam int PATTERN_BITS = LANES * PAT_CODE_W;
  localparam int LANE_STRIDE = APB_DATA_W;
  localparam int GAP_W = 4;
  localparam logic [GAP_W-1:0] GAP_MAX = '1;
  localparam int QUEUE_DEPTH = 2;

  if (LANES * LANE_STRIDE != GEN_DATA_W) begin : g_lane_check
    $error("hdo_ctrl_mem: the pattern word must fill the four data registers");
  end

  // ---------------------------------------------------------------------------
  // Load queue
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic           slot;
    logic           skip;
    logic [N_W-1:0] n;
    logic [K_W-1:0] k;
  } load_req_t;

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_ISSUE,
    LOAD_DRAIN
  } load_state_e;

  load_req_t       queue       [QUEUE_DEPTH];
  load_req_t       queue_in;
  load_req_t       queue_head;
  logic            queue_write;
  logic            queue_read;
  logic      [1:0] queue_count;
  logic            queue_pop;

  assign queue_in.slot = ingest_ctrl_admit_token.desc.job_word.slot;
  assign queue_in.skip = ingest_ctrl_admit_token.cause == CAUSE_CONFIG;
  assign queue_in.n    = ingest_ctrl_admit_token.desc.slot_param.n;
  assign queue_in.k    = ingest_ctrl_admit_token.desc.slot_param.k;
  assign queue_head    = queue[queue_read];

  always_ff @(posedge clk) begin
    if (ingest_ctrl_admit) begin
      queue[queue_write] <= queue_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write <= 1'b0;
      queue_read  <= 1'b0;
      queue_count <= '0;
    end else if (ctrl_all_flush) begin
      queue_write <= 1'b0;
      queue_read  <= 1'b0;
      queue_count <= '0;
    end else if (ingest_ctrl_admit || queue_pop) begin
      queue_write <= queue_write ^ ingest_ctrl_admit;
      queue_read  <= queue_read ^ queue_pop;
      queue_count <= queue_count + 2'(ingest_ctrl_admit) - 2'(queue_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Load sequencer
  // ---------------------------------------------------------------------------
  load_state_e            load_state;
  logic                   load_slot;
  logic        [ N_W-1:0] load_n;
  logic        [ K_W-1:0] load_k;
  logic        [ K_W-1:0] load_row;
  logic                   load_error;
  logic                   load_issue;
  logic                   load_issue_last;
  logic        [RAMS-1:0] apb_take;
  logic                   load_valid_s5;
  logic                   load_last_s5;
  logic                   load_uncorrectable;

  assign queue_pop       = (load_state == LOAD_IDLE) && (queue_count != '0) && !ctrl_all_flush;
  assign load_issue      = (load_state == LOAD_ISSUE) && !apb_take[{1'b0, load_slot}];
  assign load_issue_last = (K_W + 1)'(load_row) + 1'b1 >= (K_W + 1)'(load_k);

  // The state, slot and row reach the slot RAM pins, so they take the RAM
  // reset like the pin flops.
  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      load_state <= LOAD_IDLE;
    end else if (ctrl_all_flush) begin
      load_state <= LOAD_IDLE;
    end else begin
      unique case (load_state)
        LOAD_IDLE: begin
          if (queue_pop && !queue_head.skip) begin
            load_state <= LOAD_ISSUE;
          end
        end
        LOAD_ISSUE: begin
          if (load_issue && load_issue_last) begin
            load_state <= LOAD_DRAIN;
          end
        end
        LOAD_DRAIN: begin
          if (load_valid_s5 && load_last_s5) begin
            load_state <= LOAD_IDLE;
          end
        end
        default: load_state <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      load_slot <= 1'b0;
    end else if (queue_pop) begin
      load_slot <= queue_head.slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_n <= '0;
      load_k <= '0;
    end else if (queue_pop) begin
      load_n <= queue_head.n;
      load_k <= queue_head.k;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      load_row <= '0;
    end else if (queue_pop) begin
      load_row <= '0;
    end else if (load_issue) begin
      load_row <= load_row + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_error <= 1'b0;
    end else if (queue_pop) begin
      load_error <= 1'b0;
    end else if (load_valid_s5 && load_uncorrectable) begin
      load_error <= 1'b1;
    end
  end

  // Start and done pulses
  logic load_finish;

  assign load_finish = (load_state == LOAD_DRAIN) && load_valid_s5 && load_last_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_gje_load_start <= 1'b0;
      ctrl_gje_load_done  <= 1'b0;
      ctrl_gje_load_cause <= CAUSE_NONE;
    end else begin
      ctrl_gje_load_start <= queue_pop && !queue_head.skip;
      ctrl_gje_load_done <= !ctrl_all_flush && ((queue_pop && queue_head.skip) || load_finish);
      ctrl_gje_load_cause <= (load_finish && (load_error || load_uncorrectable)) ?
          CAUSE_CODE_MEM : CAUSE_NONE;
    end
  end

  always_comb begin
    mem_regs_slot_load = '0;
    if (load_state != LOAD_IDLE) begin
      mem_regs_slot_load[load_slot] = 1'b1;
    end
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if ((entry < int'(queue_count)) && !queue[queue_read^1'(entry)].skip) begin
        mem_regs_slot_load[queue[queue_read^1'(entry)].slot] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register access and arbitration
  // ---------------------------------------------------------------------------
  logic                      apb_pending;
  logic                      apb_write;
  mem_sel_e                  apb_select;
  // The register file range-checks the address
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [ECC_ADDR_W-1:0] apb_address;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [GEN_DATA_W-1:0] apb_wdata;
  logic     [      RAMS-1:0] decoder_use;
  logic     [      RAMS-1:0] apb_take_next;
  logic     [     GAP_W-1:0] apb_gap       [RAMS];
  logic     [     GAP_W-1:0] decoder_idle  [RAMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pending <= 1'b0;
    end else if (regs_mem_req) begin
      apb_pending <= 1'b1;
    end else if (apb_take != '0) begin
      apb_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_mem_req) begin
      apb_write   <= regs_mem_write;
      apb_select  <= regs_mem_select;
      apb_address <= regs_mem_address;
      apb_wdata   <= regs_mem_wdata;
    end
  end

  assign decoder_use[0]           = (load_state == LOAD_ISSUE) && (load_slot == 1'b0);
  assign decoder_use[1]           = (load_state == LOAD_ISSUE) && (load_slot == 1'b1);
  assign decoder_use[PATTERN_RAM] = cand_ctrl_pat_req;

  // While the decoder uses a RAM, the register side gets its port at most once
  // in 16 cycles. A RAM idle for 16 cycles is handed over at once.
  for (genvar ram = 0; ram < RAMS; ram++) begin : g_arbiter
    assign apb_take_next[ram] = apb_pending && (int'(apb_select) == ram) && !apb_take[ram] &&
        ((apb_gap[ram] == GAP_MAX) || ((decoder_idle[ram] == GAP_MAX) && !decoder_use[ram]));

    always_ff @(posedge clk) begin
      if (!rst_n_ram) begin
        apb_take[ram] <= 1'b0;
      end else begin
        apb_take[ram] <= apb_take_next[ram];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        apb_gap[ram] <= GAP_MAX;
      end else if (apb_take[ram]) begin
        apb_gap[ram] <= GAP_W'(1);
      end else if (apb_gap[ram] != GAP_MAX) begin
        apb_gap[ram] <= apb_gap[ram] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        decoder_idle[ram] <= GAP_MAX;
      end else if (decoder_use[ram]) begin
        decoder_idle[ram] <= GAP_W'(1);
      end else if (decoder_idle[ram] != GAP_MAX) begin
        decoder_idle[ram] <= decoder_idle[ram] + 1'b1;
      end
    end
  end

  assign ctrl_cand_pat_gnt = !apb_take[PATTERN_RAM];

  // ---------------------------------------------------------------------------
  // Write encoders
  // ---------------------------------------------------------------------------
  logic [  GEN_CODE_W-1:0] generator_code;
  logic [PATTERN_BITS-1:0] pattern_code;

  hdo_secded_enc #(
      .DATA_W(GEN_DATA_W)
  ) u_generator_enc (
      .data(apb_wdata),
      .code(generator_code)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_pattern_enc
    hdo_secded_enc #(
        .DATA_W(PAT_DATA_W)
    ) u_pattern_enc (
        .data(apb_wdata[LANE_STRIDE*lane+:PAT_DATA_W]),
        .code(pattern_code[PAT_CODE_W*lane+:PAT_CODE_W])
    );
  end

  // ---------------------------------------------------------------------------
  // Code slot RAMs
  // ---------------------------------------------------------------------------
  // The pin flops are reset synchronously from rst_n_ram, and every flop
  // that reaches their inputs through logic is reset the same way or holds
  // data without a reset. An asynchronous reset then moves neither a pin nor
  // a pin flop input between clock edges, and a write being taken stays
  // whole.
  logic [SLOTS-1:0]                 slot_ce_s0;
  logic [SLOTS-1:0]                 slot_we_s0;
  logic [SLOTS-1:0][GEN_ADDR_W-1:0] slot_addr_s0;
  logic [SLOTS-1:0][GEN_CODE_W-1:0] slot_wdata_s0;
  logic [SLOTS-1:0]                 slot_ce_s1;
  logic [SLOTS-1:0]                 slot_we_s1;
  logic [SLOTS-1:0][GEN_ADDR_W-1:0] slot_addr_s1;
  logic [SLOTS-1:0][GEN_CODE_W-1:0] slot_wdata_s1;
  logic [SLOTS-1:0][GEN_CODE_W-1:0] slot_rdata_s2;
  logic [SLOTS-1:0]                 slot_load_s1;
  logic [SLOTS-1:0]                 slot_load_s2;
  logic [SLOTS-1:0]                 slot_load_s3;
  logic [SLOTS-1:0]                 slot_load_s4;
  logic [SLOTS-1:0]                 slot_apb_s1;
  logic [SLOTS-1:0]                 slot_apb_s2;
  logic [SLOTS-1:0]                 slot_apb_s3;
  logic [SLOTS-1:0]                 slot_apb_s4;
  logic [SLOTS-1:0][GEN_CODE_W-1:0] slot_code_s3;
  logic [SLOTS-1:0][GEN_DATA_W-1:0] slot_data_s4;
  logic [SLOTS-1:0]                 slot_corrected_s4;
  logic [SLOTS-1:0]                 slot_uncorrectable_s4;
  logic [SLOTS-1:0][ GEN_SYN_W-1:0] slot_syndrome_s4;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_ram
    logic slot_load_issue;

    assign slot_load_issue = load_issue && (load_slot == 1'(slot));
    assign slot_ce_s0[slot] = slot_load_issue || apb_take[slot];
    assign slot_we_s0[slot] = apb_take[slot] && apb_write;
    assign slot_addr_s0[slot]  = apb_take[slot] ? apb_address[GEN_ADDR_W-1:0]
                                                : load_row[GEN_ADDR_W-1:0];
    assign slot_wdata_s0[slot] = generator_code;

    always_ff @(posedge clk) begin
      if (!rst_n_ram) begin
        slot_ce_s1[slot]    <= 1'b0;
        slot_we_s1[slot]    <= 1'b0;
        slot_addr_s1[slot]  <= '0;
        slot_wdata_s1[slot] <= '0;
      end else begin
        slot_ce_s1[slot]    <= slot_ce_s0[slot];
        slot_we_s1[slot]    <= slot_we_s0[slot];
        slot_addr_s1[slot]  <= slot_addr_s0[slot];
        slot_wdata_s1[slot] <= slot_wdata_s0[slot];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_load_s1[slot] <= 1'b0;
        slot_load_s2[slot] <= 1'b0;
        slot_load_s3[slot] <= 1'b0;
        slot_load_s4[slot] <= 1'b0;
        slot_apb_s1[slot]  <= 1'b0;
        slot_apb_s2[slot]  <= 1'b0;
        slot_apb_s3[slot]  <= 1'b0;
        slot_apb_s4[slot]  <= 1'b0;
      end else begin
        slot_load_s1[slot] <= slot_load_issue && !ctrl_all_flush;
        slot_load_s2[slot] <= slot_load_s1[slot] && !ctrl_all_flush;
        slot_load_s3[slot] <= slot_load_s2[slot] && !ctrl_all_flush;
        slot_load_s4[slot] <= slot_load_s3[slot] && !ctrl_all_flush;
        slot_apb_s1[slot]  <= apb_take[slot] && !apb_write;
        slot_apb_s2[slot]  <= slot_apb_s1[slot];
        slot_apb_s3[slot]  <= slot_apb_s2[slot];
        slot_apb_s4[slot]  <= slot_apb_s3[slot];
      end
    end

    // The macro output is registered before the syndrome, because its wires
    // run across the die and the syndrome is a 137-input parity tree.
    always_ff @(posedge clk) begin
      if (slot_load_s2[slot] || slot_apb_s2[slot]) begin
        slot_code_s3[slot] <= slot_rdata_s2[slot];
      end
    end

    hdo_secded_dec #(
        .DATA_W(GEN_DATA_W)
    ) u_dec (
        .clk          (clk),
        .enable       (slot_load_s3[slot] || slot_apb_s3[slot]),
        .code         (slot_code_s3[slot]),
        .data         (slot_data_s4[slot]),
        .corrected    (slot_corrected_s4[slot]),
        .uncorrectable(slot_uncorrectable_s4[slot]),
        .syndrome     (slot_syndrome_s4[slot])
    );
  end

  // Testbenches flip bits inside these models, so the instance names are fixed
  hdo_ram_sp #(
      .WORDS(GEN_ROWS),
      .BITS (GEN_CODE_W)
  ) u_slot0_ram (
      .clk  (clk),
      .ce   (slot_ce_s1[0]),
      .we   (slot_we_s1[0]),
      .addr (slot_addr_s1[0]),
      .wdata(slot_wdata_s1[0]),
      .rdata(slot_rdata_s2[0])
  );

  hdo_ram_sp #(
      .WORDS(GEN_ROWS),
      .BITS (GEN_CODE_W)
  ) u_slot1_ram (
      .clk  (clk),
      .ce   (slot_ce_s1[1]),
      .we   (slot_we_s1[1]),
      .addr (slot_addr_s1[1]),
      .wdata(slot_wdata_s1[1]),
      .rdata(slot_rdata_s2[1])
  );

  // ---------------------------------------------------------------------------
  // Working-array load output
  // ---------------------------------------------------------------------------
  logic [GEN_DATA_W-1:0] load_data_s4;
  logic                  load_corrected_s4;
  logic                  load_uncorrectable_s4;
  logic [ GEN_SYN_W-1:0] load_syndrome_s4;
  logic [      NMAX-1:0] length_mask;
  logic [     ROW_W-1:0] load_row_s1;
  logic [     ROW_W-1:0] load_row_s2;
  logic [     ROW_W-1:0] load_row_s3;
  logic [     ROW_W-1:0] load_row_s4;
  logic                  load_last_s1;
  logic                  load_last_s2;
  logic                  load_last_s3;
  logic                  load_last_s4;
  logic                  load_valid_s4;

  assign load_valid_s4         = |slot_load_s4;
  assign load_data_s4          = slot_data_s4[load_slot];
  assign load_corrected_s4     = slot_corrected_s4[load_slot];
  assign load_uncorrectable_s4 = slot_uncorrectable_s4[load_slot];
  assign load_syndrome_s4      = slot_syndrome_s4[load_slot];

  for (genvar index = 0; index < NMAX; index++) begin : g_length_mask
    assign length_mask[index] = load_n > N_W'(index);
  end

  always_ff @(posedge clk) begin
    if (load_issue) begin
      load_row_s1  <= load_row[ROW_W-1:0];
      load_last_s1 <= load_issue_last;
    end
  end

  always_ff @(posedge clk) begin
    load_row_s2  <= load_row_s1;
    load_last_s2 <= load_last_s1;
    load_row_s3  <= load_row_s2;
    load_last_s3 <= load_last_s2;
    load_row_s4  <= load_row_s3;
    load_last_s4 <= load_last_s3;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_s5 <= 1'b0;
    end else begin
      load_valid_s5 <= load_valid_s4 && !ctrl_all_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid_s4) begin
      ctrl_gje_load_row  <= load_row_s4;
      load_last_s5       <= load_last_s4;
      load_uncorrectable <= load_uncorrectable_s4;
    end
  end

  // No enable here, to keep the valid bit off the load of 128 data flops
  always_ff @(posedge clk) begin
    ctrl_gje_load_data <= load_data_s4[NMAX-1:0] & length_mask;
  end

  assign ctrl_gje_load_valid = load_valid_s5;

  // Row events in row order, one a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_regs_ecc <= '0;
    end else begin
      mem_regs_ecc.valid         <= load_valid_s4 && !ctrl_all_flush &&
          (load_corrected_s4 || load_uncorrectable_s4);
      mem_regs_ecc.uncorrectable <= load_uncorrectable_s4;
      mem_regs_ecc.memory <= load_slot ? MEM_SLOT1 : MEM_SLOT0;
      mem_regs_ecc.address <= ECC_ADDR_W'(load_row_s4);
      mem_regs_ecc.syndrome <= load_syndrome_s4;
    end
  end

  // ---------------------------------------------------------------------------
  // Pattern RAM
  // ---------------------------------------------------------------------------
  logic                                      pattern_read;
  logic                                      pattern_ce_s0;
  logic                                      pattern_we_s0;
  logic [PATTERN_ADDR_W-1:0]                 pattern_addr_s0;
  logic [  PATTERN_BITS-1:0]                 pattern_wdata_s0;
  logic                                      pattern_ce_s1;
  logic                                      pattern_we_s1;
  logic [PATTERN_ADDR_W-1:0]                 pattern_addr_s1;
  logic [  PATTERN_BITS-1:0]                 pattern_wdata_s1;
  logic [  PATTERN_BITS-1:0]                 pattern_rdata_s2;
  logic                                      pattern_cand_s1;
  logic                                      pattern_cand_s2;
  logic                                      pattern_cand_s3;
  logic                                      pattern_apb_s1;
  logic                                      pattern_apb_s2;
  logic                                      pattern_apb_s3;
  logic [         LANES-1:0][PAT_DATA_W-1:0] pattern_data_s3;
  logic [         LANES-1:0]                 pattern_corrected_s3;
  logic [         LANES-1:0]                 pattern_uncorrectable_s3;
  logic [         LANES-1:0][ PAT_SYN_W-1:0] pattern_syndrome_s3;

  assign pattern_read = cand_ctrl_pat_req && ctrl_cand_pat_gnt;
  assign pattern_ce_s0 = pattern_read || apb_take[PATTERN_RAM];
  assign pattern_we_s0 = apb_take[PATTERN_RAM] && apb_write;
  assign pattern_addr_s0  = apb_take[PATTERN_RAM] ? apb_address[PATTERN_ADDR_W-1:0]
                                                  : cand_ctrl_pat_addr[PATTERN_ADDR_W-1:0];
  assign pattern_wdata_s0 = pattern_code;

  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      pattern_ce_s1    <= 1'b0;
      pattern_we_s1    <= 1'b0;
      pattern_addr_s1  <= '0;
      pattern_wdata_s1 <= '0;
    end else begin
      pattern_ce_s1    <= pattern_ce_s0;
      pattern_we_s1    <= pattern_we_s0;
      pattern_addr_s1  <= pattern_addr_s0;
      pattern_wdata_s1 <= pattern_wdata_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_cand_s1 <= 1'b0;
      pattern_cand_s2 <= 1'b0;
      pattern_cand_s3 <= 1'b0;
      pattern_apb_s1  <= 1'b0;
      pattern_apb_s2  <= 1'b0;
      pattern_apb_s3  <= 1'b0;
    end else begin
      pattern_cand_s1 <= pattern_read;
      pattern_cand_s2 <= pattern_cand_s1;
      pattern_cand_s3 <= pattern_cand_s2;
      pattern_apb_s1  <= apb_take[PATTERN_RAM] && !apb_write;
      pattern_apb_s2  <= pattern_apb_s1;
      pattern_apb_s3  <= pattern_apb_s2;
    end
  end

  hdo_ram_sp #(
      .WORDS(PATTERN_WORDS),
      .BITS (PATTERN_BITS)
  ) u_pattern_ram (
      .clk  (clk),
      .ce   (pattern_ce_s1),
      .we   (pattern_we_s1),
      .addr (pattern_addr_s1),
      .wdata(pattern_wdata_s1),
      .rdata(pattern_rdata_s2)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_pattern_dec
    hdo_secded_dec #(
        .DATA_W(PAT_DATA_W)
    ) u_dec (
        .clk          (clk),
        .enable       (pattern_cand_s2 || pattern_apb_s2),
        .code         (pattern_rdata_s2[PAT_CODE_W*lane+:PAT_CODE_W]),
        .data         (pattern_data_s3[lane]),
        .corrected    (pattern_corrected_s3[lane]),
        .uncorrectable(pattern_uncorrectable_s3[lane]),
        .syndrome     (pattern_syndrome_s3[lane])
    );

    assign ctrl_cand_pat_data[lane] = pattern_data_s3[lane];
    assign ctrl_cand_pat_ecc[lane] = pat_ecc_t'({
      pattern_corrected_s3[lane], pattern_uncorrectable_s3[lane], pattern_syndrome_s3[lane]
    });
  end

  assign ctrl_cand_pat_valid = pattern_cand_s3;

  // ---------------------------------------------------------------------------
  // Register access completion
  // ---------------------------------------------------------------------------
  logic apb_write_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_write_done <= 1'b0;
    end else begin
      apb_write_done <= (apb_take != '0) && apb_write;
    end
  end

  always_comb begin
    mem_regs_rdata         = '0;
    mem_regs_corrected     = 1'b0;
    mem_regs_uncorrectable = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_apb_s4[slot]) begin
        mem_regs_rdata         = slot_data_s4[slot];
        mem_regs_corrected     = slot_corrected_s4[slot];
        mem_regs_uncorrectable = slot_uncorrectable_s4[slot];
      end
    end
    if (pattern_apb_s3) begin
      for (int lane = 0; lane < LANES; lane++) begin
        mem_regs_rdata[LANE_STRIDE*lane+:PAT_DATA_W] = pattern_data_s3[lane];
      end
      mem_regs_corrected     = |pattern_corrected_s3;
      mem_regs_uncorrectable = |pattern_uncorrectable_s3;
    end
  end

  assign mem_regs_done = apb_write_done || (|slot_apb_s4) || pattern_apb_s3;

endmodule
