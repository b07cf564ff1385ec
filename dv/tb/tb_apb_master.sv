// =============================================================================
// tb_apb_master.sv : APB4 requester for register commands
// =============================================================================

module tb_apb_master
  import hdo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_STRB_W-1:0] pstrb,
    output logic [           2:0] pprot,
    input  logic [APB_DATA_W-1:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr,

    output logic busy,
    output logic done
);

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  apb_state_e                   state;
  int unsigned                  requested;
  int unsigned                  completed;
  logic                         request_write;
  logic        [APB_ADDR_W-1:0] request_addr;
  logic        [APB_DATA_W-1:0] request_data;
  logic        [APB_STRB_W-1:0] request_strb;
  bit          [           2:0] request_prot;
  bit          [           2:0] prot;
  bit          [           2:0] transfer_prot;
  logic        [APB_DATA_W-1:0] response_data;
  logic                         response_error;

  assign busy  = requested != completed;
  assign pprot = transfer_prot;

  // PPROT of the transfers posted from now on, 0 unless a case sets it
  function automatic void set_prot(input bit [2:0] value);
    prot = value;
  endfunction

  // Called on the falling edge, so the setup phase starts at the next rising
  // edge. The caller waits with collect.
  function automatic void post(input logic write, input logic [APB_ADDR_W-1:0] addr,
                               input logic [APB_DATA_W-1:0] data,
                               input logic [APB_STRB_W-1:0] strb);
    request_write = write;
    request_addr  = addr;
    request_data  = data;
    request_strb  = write ? strb : '0;
    request_prot  = prot;
    requested++;
  endfunction

  // Transfers posted and not yet completed, at most two. A second one goes
  // from the access phase of the first straight into its setup phase.
  function automatic int unsigned outstanding();
    return requested - completed;
  endfunction

  // A reset drops the transfer, which then ends with the reset response
  task automatic collect(output logic [APB_DATA_W-1:0] read_data, output logic error);
    while (completed != requested) @(negedge clk);
    read_data = response_data;
    error     = response_error;
  endtask

  // Setup, access, then wait for PREADY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= APB_IDLE;
      psel           <= 1'b0;
      penable        <= 1'b0;
      pwrite         <= 1'b0;
      paddr          <= '0;
      pwdata         <= '0;
      pstrb          <= '0;
      transfer_prot  <= '0;
      completed      <= requested;
      response_data  <= '0;
      response_error <= 1'b0;
      done           <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        APB_SETUP: begin
          penable <= 1'b1;
          state   <= APB_ACCESS;
        end
        APB_ACCESS: begin
          if (pready) begin
            psel           <= 1'b0;
            penable        <= 1'b0;
            response_data  <= prdata;
            response_error <= pslverr;
            completed      <= completed + 1;
            done           <= 1'b1;
            state          <= APB_IDLE;
          end
        end
        default: ;
      endcase

      // A posted transfer starts from idle, or straight from the last access
      // cycle of the one before it
      if ((state == APB_IDLE && requested != completed)
          || (state == APB_ACCESS && pready && requested - completed > 1)) begin
        psel          <= 1'b1;
        penable       <= 1'b0;
        pwrite        <= request_write;
        paddr         <= request_addr;
        pwdata        <= request_data;
        pstrb         <= request_strb;
        transfer_prot <= request_prot;
        state         <= APB_SETUP;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completer outputs
  // ---------------------------------------------------------------------------
  property known_response;
    @(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(
        pready
    ) && (!pready || !$isunknown(
        {prdata, pslverr}
    ));
  endproperty

  assert property (known_response)
  else tb_top_pkg::fail("APB pready, prdata or pslverr unknown in the access phase");

endmodule
