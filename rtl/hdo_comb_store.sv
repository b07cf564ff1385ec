// =============================================================================
// hdo_comb_store.sv : combining buffer banks, read and write issue
// =============================================================================

module hdo_comb_store
  import hdo_comb_pkg::*;
#(
    parameter  int PROCS     = COMB_PROCS,
    parameter  int BEATS_MAX = COMB_BEATS_MAX,
    localparam int ADDRESS_W = comb_word_addr_w(PROCS, BEATS_MAX)
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_ram,

    // Read requests
    input logic                 ingest_store_read_s0,
    input logic                 ingest_store_bank_s0,
    input logic [ADDRESS_W-1:0] ingest_store_addr_s0,

    // Read data
    output logic [CODES_W-1:0] store_merge_codes_s2,
    output logic [ HALVES-1:0] store_merge_parity_ok_s2,

    // Write requests
    input logic                 merge_store_write_s3,
    input logic                 merge_store_bank_s3,
    input logic [ADDRESS_W-1:0] merge_store_addr_s3,
    input logic [  CODES_W-1:0] merge_store_codes_s3
);

  localparam int HALF_W = HALF_LANES * CODE_W;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  logic [COMB_BANKS-1:0] read_issue_s0;
  logic [COMB_BANKS-1:0] write_issue_s3;
  logic [ ADDRESS_W-1:0] read_addr_s0;
  logic [    WORD_W-1:0] write_word_s3;

  assign read_addr_s0 = ingest_store_addr_s0;

  always_comb begin
    for (int bank = 0; bank < COMB_BANKS; bank++) begin
      read_issue_s0[bank]  = ingest_store_read_s0 && (ingest_store_bank_s0 == bank[0]);
      write_issue_s3[bank] = merge_store_write_s3 && (merge_store_bank_s3 == bank[0]);
    end
  end

  // Whole word with fresh even parity per half
  always_comb begin
    write_word_s3[CODES_W-1:0] = merge_store_codes_s3;
    for (int half = 0; half < HALVES; half++) begin
      write_word_s3[CODES_W+half] = ^merge_store_codes_s3[half*HALF_W+:HALF_W];
    end
  end

  // ---------------------------------------------------------------------------
  // RAM pins
  // ---------------------------------------------------------------------------
  // Every flop on a RAM pin is reset from rst_n_ram, synchronously, so an
  // asynchronous reset never moves a pin between clock edges. Their inputs
  // come from flops that are reset the same way or hold data without reset.
  // Reads and writes of a bank fall in opposite phases, so the address is an
  // AND-OR of the two requests. A collision is left visible on the pins for
  // the checker instead of being resolved by priority.
  logic [COMB_BANKS-1:0]                bank_ce;
  logic [COMB_BANKS-1:0]                bank_we;
  logic [COMB_BANKS-1:0][ADDRESS_W-1:0] bank_addr;
  logic [COMB_BANKS-1:0][   WORD_W-1:0] bank_wdata;
  logic [COMB_BANKS-1:0][   WORD_W-1:0] bank_rdata;

  // pin flop inputs
  logic [COMB_BANKS-1:0]                bank_ce_s0;
  logic [COMB_BANKS-1:0]                bank_we_s0;
  logic [COMB_BANKS-1:0][ADDRESS_W-1:0] bank_addr_s0;
  logic [COMB_BANKS-1:0][   WORD_W-1:0] bank_wdata_s0;

  always_comb begin
    for (int bank = 0; bank < COMB_BANKS; bank++) begin
      bank_ce_s0[bank]    = read_issue_s0[bank] || write_issue_s3[bank];
      bank_we_s0[bank]    = write_issue_s3[bank];
      bank_addr_s0[bank]  = bank_addr[bank];
      bank_wdata_s0[bank] = bank_wdata[bank];
      if (read_issue_s0[bank] || write_issue_s3[bank]) begin
        bank_addr_s0[bank] = ({ADDRESS_W{read_issue_s0[bank]}} & read_addr_s0) |
            ({ADDRESS_W{write_issue_s3[bank]}} & merge_store_addr_s3);
      end
      if (write_issue_s3[bank]) begin
        bank_wdata_s0[bank] = write_word_s3;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_ram) begin
      bank_ce    <= '0;
      bank_we    <= '0;
      bank_addr  <= '0;
      bank_wdata <= '0;
    end else begin
      bank_ce    <= bank_ce_s0;
      bank_we    <= bank_we_s0;
      bank_addr  <= bank_addr_s0;
      bank_wdata <= bank_wdata_s0;
    end
  end

  // Testbenches flip bits inside these models, so the names are fixed
  for (genvar bank = 0; bank < COMB_BANKS; bank++) begin : g_bank
    hdo_ram_sp #(
        .WORDS(comb_bank_words(PROCS, BEATS_MAX)),
        .BITS (WORD_W)
    ) u_ram (
        .clk  (clk),
        .ce   (bank_ce[bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_wdata[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Read data and parity check
  // ---------------------------------------------------------------------------
  logic [COMB_BANKS-1:0] read_s1;
  logic                  read_bank_s2;
  logic [    WORD_W-1:0] read_word_s2;

  assign read_s1 = bank_ce & ~bank_we;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_s2 <= 1'b0;
    end else if (|read_s1) begin
      read_bank_s2 <= read_s1[1];
    end
  end

  assign read_word_s2         = bank_rdata[read_bank_s2];
  assign store_merge_codes_s2 = read_word_s2[CODES_W-1:0];

  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      store_merge_parity_ok_s2[half] = !(^{read_word_s2[CODES_W+half],
                                           read_word_s2[half*HALF_W+:HALF_W]});
    end
  end

endmodule
