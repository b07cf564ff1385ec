// =============================================================================
// tb_axis_sink.sv : AXI4-Stream sink with random backpressure
// =============================================================================

module tb_axis_sink
  import hdo_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int RESULT_BEATS = MaxResultBeats
) (
    input logic        clk,
    input logic        rst_n,
    input int unsigned seed,
    input int unsigned stall_percent,

    input  logic              tvalid,
    output logic              tready,
    input  logic [BEAT_W-1:0] tdata,
    input  logic              tlast,

    // One pulse per collected result
    output logic                                       result_valid,
    output int unsigned                                result_beats,
    output logic                                       result_last,
    output logic        [RESULT_BEATS-1:0][BEAT_W-1:0] result_words,
    output logic                                       beat_accepted
);

  longint unsigned                                random_state;
  int unsigned                                    beats;
  logic            [RESULT_BEATS-1:0][BEAT_W-1:0] words;

  // Hold control. The sequencer sets the limit, and only the process below
  // counts accepted beats, so each variable has one writer.
  bit                                             hold = 0;
  longint unsigned                                hold_limit = 0;
  longint unsigned                                beats_taken = 0;
  longint unsigned                                taken_next;

  assign beat_accepted = tvalid && tready;
  assign taken_next    = beats_taken + longint'(beat_accepted);

  // Let the given number of beats through, then keep TREADY low
  function automatic void hold_after(input int unsigned count);
    hold       = 1;
    hold_limit = beats_taken + longint'(count);
  endfunction

  function automatic void release_hold();
    hold = 0;
  endfunction

  // Random ready, or held
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready       <= 1'b0;
      random_state <= random_seed(seed, 2);
    end else begin
      random_state <= random_next(random_state);
      beats_taken  <= taken_next;
      if (hold) tready <= taken_next < hold_limit;
      else tready <= !random_chance(random_state, stall_percent);
    end
  end

  // Collect beats up to TLAST, or up to the longest result without it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats        <= 0;
      words        <= '0;
      result_valid <= 1'b0;
      result_beats <= 0;
      result_last  <= 1'b0;
      result_words <= '0;
    end else begin
      result_valid <= 1'b0;
      if (tvalid && tready) begin
        if (tlast || beats == RESULT_BEATS - 1) begin
          result_valid <= 1'b1;
          result_beats <= beats + 1;
          result_last <= tlast;
          result_words <= words;
          result_words[beats] <= tdata;
          beats <= 0;
          words <= '0;
        end else begin
          words[beats] <= tdata;
          beats        <= beats + 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Source-side stability
  // ---------------------------------------------------------------------------
  property held_while_stalled;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
        tdata
    ) && $stable(
        tlast
    );
  endproperty

  assert property (held_while_stalled)
  else fail("m_axis beat changed or withdrawn while stalled");

  property known_when_valid;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        tvalid
    ) && (!tvalid || !$isunknown(
        {tdata, tlast}
    ));
  endproperty

  assert property (known_when_valid)
  else fail("m_axis tvalid, tdata or tlast unknown");

endmodule
