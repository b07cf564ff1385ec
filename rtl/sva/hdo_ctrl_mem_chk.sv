// =============================================================================
// hdo_ctrl_mem_chk.sv : RAM arbitration, read latency and load assertions
// =============================================================================

module hdo_ctrl_mem_chk
  import hdo_pkg::*;
#(
    parameter int KMAX           = hdo_pkg::KMAX,
    parameter int SLOTS          = 2,
    parameter int PATTERN_ADDR_W = hdo_pkg::PAT_ADDR_W,
    parameter int PATTERN_BITS   = hdo_pkg::PAT_RAM_W
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_ram,
    input logic ctrl_all_flush,

    input logic                    ingest_ctrl_admit,
    input logic                    admit_config,
    input logic                    ctrl_gje_load_start,
    input logic                    ctrl_gje_load_valid,
    input logic [$clog2(KMAX)-1:0] ctrl_gje_load_row,
    input logic                    ctrl_gje_load_done,

    input logic cand_ctrl_pat_req,
    input logic ctrl_cand_pat_gnt,
    input logic ctrl_cand_pat_valid,

    input logic       apb_pending,
    input logic [2:0] apb_take,
    input logic [2:0] decoder_use,
    input logic       load_issue,
    input logic       load_slot,
    input logic [1:0] slot_we_s1,
    input logic [1:0] mem_regs_slot_load,

    input logic [         SLOTS-1:0]                 slot_ce_s0,
    input logic [         SLOTS-1:0]                 slot_we_s0,
    input logic [         SLOTS-1:0][GEN_ADDR_W-1:0] slot_addr_s0,
    input logic [         SLOTS-1:0][GEN_CODE_W-1:0] slot_wdata_s0,
    input logic                                      pattern_ce_s0,
    input logic                                      pattern_we_s0,
    input logic [PATTERN_ADDR_W-1:0]                 pattern_addr_s0,
    input logic [  PATTERN_BITS-1:0]                 pattern_wdata_s0
);

  localparam int SPACING = 16;

  logic refused;
  logic [2:0] lost;

  assign refused = cand_ctrl_pat_req && !ctrl_cand_pat_gnt;
  assign lost    = apb_take & decoder_use;

  // ---------------------------------------------------------------------------
  // Pattern read port
  // ---------------------------------------------------------------------------
  // The request takes the RAM reset, so after a one-cycle reset it can still
  // be high at the edge that ends the reset, where the pin flops drop it. The
  // antecedent samples rst_n to leave that edge out.
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cand_ctrl_pat_req && ctrl_cand_pat_gnt |-> ##PAT_RD_LATENCY ctrl_cand_pat_valid);

  a_valid_from_grant :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_cand_pat_valid |-> $past(
      cand_ctrl_pat_req && ctrl_cand_pat_gnt, PAT_RD_LATENCY
  ));

  // ---------------------------------------------------------------------------
  // Arbitration bound
  // ---------------------------------------------------------------------------
  a_refusal_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) refused |=> !refused [* SPACING - 1]);

  for (genvar ram = 0; ram < 3; ram++) begin : g_ram
    a_loss_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) lost[ram] |=> !lost[ram] [* SPACING - 1]);
  end

  a_register_wait :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      apb_pending
  ) |-> ##[0:SPACING] (apb_take != '0));

  a_one_taker :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(apb_take));

  a_load_yields :
  assert property (@(posedge clk) disable iff (!rst_n) load_issue |-> !apb_take[{1'b0, load_slot}]);

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    a_no_write_under_load :
    assert property (@(posedge clk) disable iff (!rst_n) slot_we_s1[slot] |-> !$past(
        mem_regs_slot_load[slot]
    ));
  end

  // ---------------------------------------------------------------------------
  // RAM pin flop inputs
  // ---------------------------------------------------------------------------
  // Until the RAM reset reaches the pin flops, their inputs must also move
  // only at clock edges, or an asynchronous reset can tear the access that
  // the next edge takes.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_pins
    hdo_ram_pin_chk #(
        .PINS_W(2 + GEN_ADDR_W + GEN_CODE_W)
    ) u_pins_s0_chk (
        .clk   (clk),
        .enable(rst_n_ram),
        .pins  ({slot_ce_s0[slot], slot_we_s0[slot], slot_addr_s0[slot], slot_wdata_s0[slot]})
    );
  end

  hdo_ram_pin_chk #(
      .PINS_W(2 + PATTERN_ADDR_W + PATTERN_BITS)
  ) u_pattern_pins_s0_chk (
      .clk   (clk),
      .enable(rst_n_ram),
      .pins  ({pattern_ce_s0, pattern_we_s0, pattern_addr_s0, pattern_wdata_s0})
  );

  // ---------------------------------------------------------------------------
  // Working-array load
  // ---------------------------------------------------------------------------
  int outstanding;
  int next_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else if (ctrl_all_flush) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(ingest_ctrl_admit) - int'(ctrl_gje_load_done);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_row <= 0;
    end else if (ctrl_gje_load_start) begin
      next_row <= 0;
    end else if (ctrl_gje_load_valid) begin
      next_row <= next_row + 1;
    end
  end

  a_done_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_gje_load_done |-> outstanding > 0);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= CONTEXTS);

  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_gje_load_valid |-> int'(ctrl_gje_load_row) == next_row);

  a_rows_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_gje_load_start |-> !ctrl_gje_load_valid);

  a_rows_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_gje_load_valid |-> !$isunknown(
      ctrl_gje_load_row
  ));

  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) refused);

  c_config_job :
  cover property (@(posedge clk) disable iff (!rst_n) ingest_ctrl_admit && admit_config);

endmodule

bind hdo_ctrl_mem hdo_ctrl_mem_chk #(
    .KMAX          (KMAX),
    .SLOTS         (SLOTS),
    .PATTERN_ADDR_W(PATTERN_ADDR_W),
    .PATTERN_BITS  (PATTERN_BITS)
) u_mem_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .rst_n_ram          (rst_n_ram),
    .ctrl_all_flush     (ctrl_all_flush),
    .ingest_ctrl_admit  (ingest_ctrl_admit),
    .admit_config       (ingest_ctrl_admit_token.cause == CAUSE_CONFIG),
    .ctrl_gje_load_start(ctrl_gje_load_start),
    .ctrl_gje_load_valid(ctrl_gje_load_valid),
    .ctrl_gje_load_row  (ctrl_gje_load_row),
    .ctrl_gje_load_done (ctrl_gje_load_done),
    .cand_ctrl_pat_req  (cand_ctrl_pat_req),
    .ctrl_cand_pat_gnt  (ctrl_cand_pat_gnt),
    .ctrl_cand_pat_valid(ctrl_cand_pat_valid),
    .apb_pending        (apb_pending),
    .apb_take           (apb_take),
    .decoder_use        (decoder_use),
    .load_issue         (load_issue),
    .load_slot          (load_slot),
    .slot_we_s1         (slot_we_s1),
    .mem_regs_slot_load (mem_regs_slot_load),
    .slot_ce_s0         (slot_ce_s0),
    .slot_we_s0         (slot_we_s0),
    .slot_addr_s0       (slot_addr_s0),
    .slot_wdata_s0      (slot_wdata_s0),
    .pattern_ce_s0      (pattern_ce_s0),
    .pattern_we_s0      (pattern_we_s0),
    .pattern_addr_s0    (pattern_addr_s0),
    .pattern_wdata_s0   (pattern_wdata_s0)
);
