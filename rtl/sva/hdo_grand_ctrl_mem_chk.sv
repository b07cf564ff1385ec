// =============================================================================
// hdo_grand_ctrl_mem_chk.sv : column memory port and write-back assertions
// =============================================================================

module hdo_grand_ctrl_mem_chk
  import hdo_grand_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_n_ram,

    input logic                  regs_mem_start,
    input logic                  regs_mem_write,
    input logic                  regs_mem_slot,
    input logic [POSITION_W-1:0] regs_mem_column,
    input logic [COL_DATA_W-1:0] regs_mem_wdata,
    input logic                  mem_regs_done,

    input logic                  rank_ctrl_mem_claim,
    input logic                  ctrl_rank_mem_ready,
    input logic                  rank_ctrl_read_valid,
    input logic [COL_ADDR_W-1:0] rank_ctrl_read_addr,
    input logic [ COL_ROW_W-1:0] ctrl_gather_read_data,

    input logic                  row_read_issue,
    input logic                  access_busy,
    input logic                  access_idle,
    input logic                  ram_ce_s0,
    input logic                  ram_we_s0,
    input logic [COL_ADDR_W-1:0] ram_addr_s0,
    input logic [ COL_ROW_W-1:0] ram_wdata_s0,
    input logic                  ram_ce_s1,
    input logic                  ram_we_s1,
    input logic [COL_ADDR_W-1:0] ram_addr_s1,
    input logic [ COL_ROW_W-1:0] ram_wdata_s1
);

  // Longest access, counted from its start, that the specification allows
  localparam int ACCESS_CYCLES_MAX = 48;

  // ---------------------------------------------------------------------------
  // RAM pin inputs
  // ---------------------------------------------------------------------------
  // Pin flop inputs move only at edges while the RAM reset is high
  hdo_ram_pin_chk #(
      .PINS_W(2 + COL_ADDR_W + COL_ROW_W)
  ) u_pin_inputs_chk (
      .clk   (clk),
      .enable(rst_n_ram),
      .pins  ({ram_ce_s0, ram_we_s0, ram_addr_s0, ram_wdata_s0})
  );

  // ---------------------------------------------------------------------------
  // Port sharing
  // ---------------------------------------------------------------------------
  a_no_start_under_claim :
  assert property (@(posedge clk) disable iff (!rst_n) row_read_issue |-> !rank_ctrl_mem_claim);

  a_ready_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_rank_mem_ready |-> rank_ctrl_mem_claim && !access_busy);

  a_read_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rank_ctrl_read_valid |-> ctrl_rank_mem_ready);

  a_read_pins :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_ctrl_read_valid |=> ram_ce_s1 && !ram_we_s1 && ram_addr_s1 == $past(
      rank_ctrl_read_addr
  ));

  // The RAM output changes only after a read, so this also fixes the data
  // cycle at GRAND_MEM_LATENCY.
  a_read_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_ce_s1 && !ram_we_s1) |=> ctrl_gather_read_data === $past(
      ctrl_gather_read_data
  ));

  // ---------------------------------------------------------------------------
  // Column access
  // ---------------------------------------------------------------------------
  // The access state takes the RAM reset
  logic settled;

  hdo_reset_settled u_settled (
      .clk    (clk),
      .rst_n  (rst_n),
      .settled(settled)
  );

  logic access_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_open <= 1'b0;
    end else if (regs_mem_start) begin
      access_open <= 1'b1;
    end else if (mem_regs_done) begin
      access_open <= 1'b0;
    end
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_mem_start |-> access_idle && !access_open);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) settled && mem_regs_done |-> access_open);

  a_access_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_mem_start |-> ##[1:ACCESS_CYCLES_MAX] mem_regs_done);

  // ---------------------------------------------------------------------------
  // Read-modify-write shadow
  // ---------------------------------------------------------------------------
  logic                  start_write;
  logic [COL_ADDR_W-1:0] start_row;
  logic [COL_LANE_W-1:0] start_lane;
  logic [COL_DATA_W-1:0] start_wdata;
  logic [COL_CODE_W-1:0] start_code;
  logic                  shadow_pending;
  logic                  shadow_valid;
  logic [COL_ADDR_W-1:0] shadow_addr;
  logic [ COL_ROW_W-1:0] shadow_row;
  logic                  writes_in_access;

  always_ff @(posedge clk) begin
    if (regs_mem_start) begin
      start_write <= regs_mem_write;
      start_row   <= {regs_mem_slot, regs_mem_column[POSITION_W-1:COL_LANE_W]};
      start_lane  <= regs_mem_column[COL_LANE_W-1:0];
      start_wdata <= regs_mem_wdata;
    end
  end

  hdo_secded_enc #(
      .DATA_W(COL_DATA_W)
  ) u_enc (
      .data(start_wdata),
      .code(start_code)
  );

  // Every row read at the pins is caught one cycle later, as the RAM gives it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_pending <= 1'b0;
      shadow_valid   <= 1'b0;
    end else begin
      shadow_pending <= ram_ce_s1 && !ram_we_s1;
      if (shadow_pending) begin
        shadow_valid <= 1'b1;
      end else if (ram_ce_s1 && ram_we_s1) begin
        shadow_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ram_ce_s1 && !ram_we_s1) begin
      shadow_addr <= ram_addr_s1;
    end
    if (shadow_pending) begin
      shadow_row <= ctrl_gather_read_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_in_access <= 1'b0;
    end else if (regs_mem_start) begin
      writes_in_access <= 1'b0;
    end else if (ram_ce_s1 && ram_we_s1) begin
      writes_in_access <= 1'b1;
    end
  end

  a_write_from_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && ram_ce_s1 && ram_we_s1 |-> access_open && start_write && !writes_in_access);

  a_write_after_its_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && ram_ce_s1 && ram_we_s1 |->
      shadow_valid && !shadow_pending && shadow_addr == start_row &&
      ram_addr_s1 == start_row);

  for (genvar lane = 0; lane < COLS_PER_ROW; lane++) begin : g_lane
    logic [COL_CODE_W-1:0] written;
    logic [COL_CODE_W-1:0] read;

    assign written = ram_wdata_s1[COL_CODE_W*lane+:COL_CODE_W];
    assign read    = shadow_row[COL_CODE_W*lane+:COL_CODE_W];

    a_column_merge :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled && ram_ce_s1 && ram_we_s1 |->
        written == ((start_lane == COL_LANE_W'(lane)) ? start_code : read));
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_wait_for_claim :
  cover property (@(posedge clk) disable iff (!rst_n) access_open && !access_busy &&
      rank_ctrl_mem_claim);

  c_claim_waits :
  cover property (@(posedge clk) disable iff (!rst_n) rank_ctrl_mem_claim && access_busy);

endmodule

bind hdo_grand_ctrl_mem hdo_grand_ctrl_mem_chk u_mem_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rst_n_ram            (rst_n_ram),
    .regs_mem_start       (regs_mem_start),
    .regs_mem_write       (regs_mem_write),
    .regs_mem_slot        (regs_mem_slot),
    .regs_mem_column      (regs_mem_column),
    .regs_mem_wdata       (regs_mem_wdata),
    .mem_regs_done        (mem_regs_done),
    .rank_ctrl_mem_claim  (rank_ctrl_mem_claim),
    .ctrl_rank_mem_ready  (ctrl_rank_mem_ready),
    .rank_ctrl_read_valid (rank_ctrl_read_valid),
    .rank_ctrl_read_addr  (rank_ctrl_read_addr),
    .ctrl_gather_read_data(ctrl_gather_read_data),
    .row_read_issue       (row_read_issue),
    .access_busy          (access_busy),
    .access_idle          (state == ACCESS_IDLE),
    .ram_ce_s0            (ram_ce_s0),
    .ram_we_s0            (ram_we_s0),
    .ram_addr_s0          (ram_addr_s0),
    .ram_wdata_s0         (ram_wdata_s0),
    .ram_ce_s1            (ram_ce_s1),
    .ram_we_s1            (ram_we_s1),
    .ram_addr_s1          (ram_addr_s1),
    .ram_wdata_s1         (ram_wdata_s1)
);
