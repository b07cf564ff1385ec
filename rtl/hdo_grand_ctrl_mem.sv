// =============================================================================
// hdo_grand_ctrl_mem.sv : column memory, gather reads and column access
// =============================================================================

module hdo_grand_ctrl_mem
  import hdo_grand_pkg::*;
#(
    parameter int NMAX = hdo_grand_pkg::GRAND_NMAX
) (
    input logic clk,
    // Read by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic rst_n_ram,

    // Column access from the register file
    input  logic                  regs_mem_start,
    input  logic                  regs_mem_write,
    input  logic                  regs_mem_slot,
    input  logic [POSITION_W-1:0] regs_mem_column,
    input  logic [COL_DATA_W-1:0] regs_mem_wdata,
    output logic                  mem_regs_done,
    output logic [COL_DATA_W-1:0] mem_regs_rdata,
    output logic                  mem_regs_corrected,
    output logic                  mem_regs_uncorrectable,

    // Gather reads
    input  logic                  rank_ctrl_mem_claim,
    output logic                  ctrl_rank_mem_ready,
    input  logic                  rank_ctrl_read_valid,
    input  logic [COL_ADDR_W-1:0] rank_ctrl_read_addr,
    output logic [ COL_ROW_W-1:0] ctrl_gather_read_data
);

  if (NMAX > COL_SLOT_ROWS * COLS_PER_ROW) begin : g_size_check
    $error("hdo_grand_ctrl_mem: %0d columns do not fit in a slot of the memory", NMAX);
  end

  // One state a cycle from the row read to the end of the access
  typedef enum logic [2:0] {
    ACCESS_IDLE,
    ACCESS_WAIT,
    ACCESS_ROW_READ,
    ACCESS_ROW_DATA,
    ACCESS_COLUMN_WRITE,
    ACCESS_COLUMN_CHECK,
    ACCESS_COLUMN_DONE
  } access_state_e;

  // ---------------------------------------------------------------------------
  // Column access
  // ---------------------------------------------------------------------------
  access_state_e                  state;
  logic                           access_write;
  logic          [COL_ADDR_W-1:0] access_row;
  logic          [COL_LANE_W-1:0] access_lane;
  logic          [COL_DATA_W-1:0] access_wdata;
  logic                           access_busy;
  logic                           row_read_issue;
  logic                           row_write_issue;

  // A claim covers every row read of its job, so an access that starts only
  // without a claim never meets a gather read on the port.
  assign row_read_issue = (state == ACCESS_WAIT) && !rank_ctrl_mem_claim;
  assign row_write_issue = (state == ACCESS_ROW_DATA) && access_write;
  assign access_busy = (state != ACCESS_IDLE) && (state != ACCESS_WAIT);
  assign ctrl_rank_mem_ready = rank_ctrl_mem_claim && !access_busy;

  // Reset with the pin flops, from rst_n_ram. An access under way when rst_n
  // falls runs on until that reset arrives, so a write that reaches the pins
  // meanwhile is performed whole.
  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      state <= ACCESS_IDLE;
    end else begin
      unique case (state)
        ACCESS_IDLE: begin
          if (regs_mem_start) begin
            state <= ACCESS_WAIT;
          end
        end
        ACCESS_WAIT: begin
          if (row_read_issue) begin
            state <= ACCESS_ROW_READ;
          end
        end
        ACCESS_ROW_READ: state <= ACCESS_ROW_DATA;
        ACCESS_ROW_DATA: state <= access_write ? ACCESS_COLUMN_WRITE : ACCESS_COLUMN_CHECK;
        ACCESS_COLUMN_CHECK: state <= ACCESS_COLUMN_DONE;
        ACCESS_COLUMN_WRITE, ACCESS_COLUMN_DONE: state <= ACCESS_IDLE;
        default: state <= ACCESS_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      access_write <= 1'b0;
    end else if (regs_mem_start && (state == ACCESS_IDLE)) begin
      access_write <= regs_mem_write;
    end
  end

  // The access address and data are loaded with the state's move from idle
  always_ff @(posedge clk) begin
    if (regs_mem_start && (state == ACCESS_IDLE)) begin
      access_row   <= {regs_mem_slot, regs_mem_column[POSITION_W-1:COL_LANE_W]};
      access_lane  <= regs_mem_column[COL_LANE_W-1:0];
      access_wdata <= regs_mem_wdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Row merge
  // ---------------------------------------------------------------------------
  // The seven other columns go back exactly as read, check bits included.
  // Passing them through the encoder would hide an error already stored.
  logic [COL_CODE_W-1:0] write_code;
  logic [ COL_ROW_W-1:0] ram_wdata_s0;

  hdo_secded_enc #(
      .DATA_W(COL_DATA_W)
  ) u_enc (
      .data(access_wdata),
      .code(write_code)
  );

  always_comb begin
    ram_wdata_s0 = ctrl_gather_read_data;
    for (int lane = 0; lane < COLS_PER_ROW; lane++) begin
      if (access_lane == COL_LANE_W'(lane)) begin
        ram_wdata_s0[COL_CODE_W*lane+:COL_CODE_W] = write_code;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RAM
  // ---------------------------------------------------------------------------
  // Every flop on a RAM pin, and every flop that reaches one through logic
  // alone, is reset synchronously from rst_n_ram or holds data without reset.
  // An asynchronous reset therefore never moves a pin or a pin flop input
  // between clock edges. The other columns of a write come from the RAM output,
  // which changes only at the edge of a read.
  logic                  ram_ce_s0;
  logic                  ram_we_s0;
  logic [COL_ADDR_W-1:0] ram_addr_s0;
  logic                  ram_ce_s1;
  logic                  ram_we_s1;
  logic [COL_ADDR_W-1:0] ram_addr_s1;
  logic [ COL_ROW_W-1:0] ram_wdata_s1;

  assign ram_ce_s0   = rank_ctrl_read_valid || row_read_issue || row_write_issue;
  assign ram_we_s0   = row_write_issue;
  assign ram_addr_s0 = rank_ctrl_read_valid ? rank_ctrl_read_addr : access_row;

  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      ram_ce_s1   <= 1'b0;
      ram_we_s1   <= 1'b0;
      ram_addr_s1 <= '0;
    end else begin
      ram_ce_s1 <= ram_ce_s0;
      ram_we_s1 <= ram_we_s0;
      if (ram_ce_s0) begin
        ram_addr_s1 <= ram_addr_s0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      ram_wdata_s1 <= '0;
    end else if (ram_we_s0) begin
      ram_wdata_s1 <= ram_wdata_s0;
    end
  end

  // Testbenches flip bits inside this model, so the instance name is fixed
  hdo_ram_sp #(
      .WORDS(COL_ROWS),
      .BITS (COL_ROW_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce_s1),
      .we   (ram_we_s1),
      .addr (ram_addr_s1),
      .wdata(ram_wdata_s1),
      .rdata(ctrl_gather_read_data)
  );

  // ---------------------------------------------------------------------------
  // Column read
  // ---------------------------------------------------------------------------
  // The column is registered off the macro before its syndrome tree
  logic [COL_CODE_W-1:0] column_code;
  logic [COL_DATA_W-1:0] column_data;
  logic                  column_corrected;
  logic                  column_uncorrectable;
  // The register file reports the flags only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ COL_SYN_W-1:0] column_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if ((state == ACCESS_ROW_DATA) && !access_write) begin
      column_code <= ctrl_gather_read_data[COL_CODE_W*access_lane+:COL_CODE_W];
    end
  end

  hdo_secded_dec #(
      .DATA_W(COL_DATA_W)
  ) u_dec (
      .clk          (clk),
      .enable       (state == ACCESS_COLUMN_CHECK),
      .code         (column_code),
      .data         (column_data),
      .corrected    (column_corrected),
      .uncorrectable(column_uncorrectable),
      .syndrome     (column_syndrome)
  );

  assign mem_regs_done          = (state == ACCESS_COLUMN_WRITE) || (state == ACCESS_COLUMN_DONE);
  assign mem_regs_rdata         = column_data;
  assign mem_regs_corrected     = (state == ACCESS_COLUMN_DONE) && column_corrected;
  assign mem_regs_uncorrectable = (state == ACCESS_COLUMN_DONE) && column_uncorrectable;

endmodule
