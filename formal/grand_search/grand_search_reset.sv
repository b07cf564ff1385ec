// =============================================================================
// grand_search_reset.sv : enumerator records held through a search reset
// =============================================================================

module grand_search_reset
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter int NMAX = 16,
    parameter int RMAX = 4
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  ctrl_all_flush,
    input logic                                                  gather_search_valid,
    input grand_token_t                                          gather_search_token,
    input logic         [GRAND_CONTEXTS-1:0][NMAX-1:0][RMAX-1:0] gather_all_column,
    input logic         [GRAND_CONTEXTS-1:0][RMAX-1:0]           gather_all_syndrome,
    input logic                                                  ctrl_search_ready
);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic          search_gather_ready;
  logic          search_ctrl_start;
  logic          search_ctrl_valid;
  grand_record_t search_ctrl_record;

  hdo_grand_search #(
      .NMAX(NMAX),
      .RMAX(RMAX)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_all_flush     (ctrl_all_flush),
      .gather_search_valid(gather_search_valid),
      .search_gather_ready(search_gather_ready),
      .gather_search_token(gather_search_token),
      .gather_all_column  (gather_all_column),
      .gather_all_syndrome(gather_all_syndrome),
      .search_ctrl_start  (search_ctrl_start),
      .search_ctrl_valid  (search_ctrl_valid),
      .ctrl_search_ready  (ctrl_search_ready),
      .search_ctrl_record (search_ctrl_record)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Every input, the reset included, is free in every cycle, and the proof
  // starts from any state. The enumerator's records have no reset and load
  // only on start or while running, so they hold their power-up value through
  // any reset of the search.
  logic past_valid = 1'b0;
  logic idle;

  assign idle = !dut.u_enum.start && !dut.u_enum.running;

  always_comb begin
    if (!rst_n) begin
      p_quiet_in_reset : assert (idle);
    end
  end

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    if (past_valid && $past(idle)) begin
      p_stack_held : assert (dut.u_enum.stack_q == $past(dut.u_enum.stack_q));
      p_flags_held : assert (dut.u_enum.flags_copy == $past(dut.u_enum.flags_copy));
      p_rem_held : assert (dut.u_enum.rem_copy == $past(dut.u_enum.rem_copy));
      p_refill_held : assert (dut.u_enum.refill_copy == $past(dut.u_enum.refill_copy));
      p_ahead_held : assert (dut.u_enum.ahead == $past(dut.u_enum.ahead));
    end
  end

endmodule
