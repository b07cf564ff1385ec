// =============================================================================
// hdo_comb_store_chk.sv : bank pin, issue and read data assertions
// =============================================================================

module hdo_comb_store_chk
  import hdo_comb_pkg::*;
#(
    parameter int ADDRESS_W = WORD_ADDR_W
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_ram,

    input logic [COMB_BANKS-1:0]                read_issue_s0,
    input logic [COMB_BANKS-1:0]                write_issue_s3,
    input logic [ ADDRESS_W-1:0]                read_addr_s0,
    input logic [COMB_BANKS-1:0]                bank_ce,
    input logic [COMB_BANKS-1:0]                bank_we,
    input logic [COMB_BANKS-1:0][ADDRESS_W-1:0] bank_addr,
    input logic [COMB_BANKS-1:0][   WORD_W-1:0] bank_wdata,
    input logic [COMB_BANKS-1:0][   WORD_W-1:0] bank_rdata,

    input logic [COMB_BANKS-1:0]                bank_ce_s0,
    input logic [COMB_BANKS-1:0]                bank_we_s0,
    input logic [COMB_BANKS-1:0][ADDRESS_W-1:0] bank_addr_s0,
    input logic [COMB_BANKS-1:0][   WORD_W-1:0] bank_wdata_s0,

    input logic [CODES_W-1:0] store_merge_codes_s2,
    input logic [ HALVES-1:0] store_merge_parity_ok_s2
);

  localparam int HALF_W = HALF_LANES * CODE_W;

  // Even parity of each half of a word
  function automatic logic [HALVES-1:0] parity_ok(logic [WORD_W-1:0] word);
    for (int half = 0; half < HALVES; half++) begin
      parity_ok[half] = (^word[half*HALF_W+:HALF_W]) == word[CODES_W+half];
    end
  endfunction

  for (genvar bank = 0; bank < COMB_BANKS; bank++) begin : g_bank

    // -------------------------------------------------------------------------
    // Pins
    // -------------------------------------------------------------------------
    a_pins_reset :
    assert property (@(posedge clk) !rst_n_ram |=> !bank_ce[bank] && !bank_we[bank]);

    a_enable_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {bank_ce[bank], bank_we[bank]}
    ));

    a_enable_requested :
    assert property (@(posedge clk) disable iff (!rst_n) bank_ce[bank] |-> $past(
        read_issue_s0[bank] || write_issue_s3[bank]
    ));

    a_write_requested :
    assert property (@(posedge clk) disable iff (!rst_n) bank_we[bank] |-> bank_ce[bank] && $past(
        write_issue_s3[bank]
    ));

    a_write_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_ce[bank] && bank_we[bank] |-> parity_ok(
        bank_wdata[bank]
    ) == '1);

    // -------------------------------------------------------------------------
    // Pin flop inputs
    // -------------------------------------------------------------------------
    // Until the RAM reset reaches the pin flops, their inputs must also move
    // only at clock edges, or an asynchronous reset can tear the access that
    // the next edge takes.
    hdo_ram_pin_chk #(
        .PINS_W(2 + ADDRESS_W + WORD_W)
    ) u_pins_s0_chk (
        .clk   (clk),
        .enable(rst_n_ram),
        .pins  ({bank_ce_s0[bank], bank_we_s0[bank], bank_addr_s0[bank], bank_wdata_s0[bank]})
    );

    // -------------------------------------------------------------------------
    // Requests
    // -------------------------------------------------------------------------
    a_read_write_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(read_issue_s0[bank] && write_issue_s3[bank]));

    a_read_issued :
    assert property (@(posedge clk) disable iff (!rst_n) read_issue_s0[bank] |=>
        bank_ce[bank] && !bank_we[bank] && bank_addr[bank] == $past(
        read_addr_s0
    ));

    // The word read in s1 is given in s2, with its parity checked per half
    a_read_data :
    assert property (@(posedge clk) disable iff (!rst_n) read_issue_s0[bank] |=> ##1
        store_merge_codes_s2 == bank_rdata[bank][CODES_W-1:0] &&
        store_merge_parity_ok_s2 == parity_ok(
        bank_rdata[bank]
    ));
  end

endmodule

bind hdo_comb_store hdo_comb_store_chk #(
    .ADDRESS_W(ADDRESS_W)
) u_store_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .rst_n_ram               (rst_n_ram),
    .read_issue_s0           (read_issue_s0),
    .write_issue_s3          (write_issue_s3),
    .read_addr_s0            (read_addr_s0),
    .bank_ce                 (bank_ce),
    .bank_we                 (bank_we),
    .bank_addr               (bank_addr),
    .bank_wdata              (bank_wdata),
    .bank_rdata              (bank_rdata),
    .bank_ce_s0              (bank_ce_s0),
    .bank_we_s0              (bank_we_s0),
    .bank_addr_s0            (bank_addr_s0),
    .bank_wdata_s0           (bank_wdata_s0),
    .store_merge_codes_s2    (store_merge_codes_s2),
    .store_merge_parity_ok_s2(store_merge_parity_ok_s2)
);
