// =============================================================================
// tb_axis_source.sv : AXI4-Stream source with random idle gaps
// =============================================================================

module tb_axis_source
  import hdo_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int  USER_W = TUSER_W,
    parameter type BEAT_T = beat_t
) (
    input logic        clk,
    input logic        rst_n,
    input int unsigned seed,
    input int unsigned gap_percent,

    output logic              tvalid,
    input  logic              tready,
    output logic [BEAT_W-1:0] tdata,
    output logic              tlast,
    output logic [USER_W-1:0] tuser,

    output logic idle
);

  BEAT_T           queue            [$];
  longint unsigned random_state;
  longint unsigned presented = 0;
  longint unsigned prompt_until = 0;

  function automatic void queue_beat(input BEAT_T beat);
    queue.push_back(beat);
  endfunction

  // The next beat is presented at the next chance, without a random gap
  function automatic void present_next();
    prompt_until = presented + 1;
  endfunction

  // Beats not yet presented are dropped when the peers are reset
  function automatic void flush();
    queue.delete();
  endfunction

  assign idle = queue.size() == 0 && !tvalid;

  // Present the next beat after a handshake or an idle cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid       <= 1'b0;
      tdata        <= '0;
      tlast        <= 1'b0;
      tuser        <= '0;
      random_state <= random_seed(seed, 1);
    end else begin
      random_state <= random_next(random_state);
      if (!tvalid || tready) begin
        if (queue.size() != 0 && (presented < prompt_until || !random_chance(
                random_state, gap_percent
            ))) begin
          presented <= presented + 1;
          tvalid    <= 1'b1;
          tdata  <= queue[0].data;
          tlast  <= queue[0].last;
          tuser  <= queue[0].user;
          void'(queue.pop_front());
        end else begin
          tvalid <= 1'b0;
        end
      end
    end
  end

endmodule
