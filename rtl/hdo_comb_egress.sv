// =============================================================================
// hdo_comb_egress.sv : output FIFO and soft-value stream
// =============================================================================

module hdo_comb_egress
  import hdo_pkg::*;
  import hdo_comb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Output beats
    input logic           merge_egress_push_s3,
    input comb_out_beat_t merge_egress_beat_s3,

    // Credit return
    output logic egress_ingest_pop,

    // Soft values out
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [BEAT_W-1:0] m_axis_tdata,
    output logic              m_axis_tlast,
    output logic [DOWN_W-1:0] m_axis_tuser
);

  localparam int POINTER_W = $clog2(COMB_FIFO_DEPTH);
  localparam int COUNT_W = $clog2(COMB_FIFO_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  comb_out_beat_t                 beats         [COMB_FIFO_DEPTH];
  logic           [POINTER_W-1:0] write_pointer;
  logic           [POINTER_W-1:0] read_pointer;
  logic           [  COUNT_W-1:0] count;
  logic                           pop;

  // The beats have no reset, because a slot is presented only after a push
  // has written it. Ingest's credits keep every push off a full FIFO.
  always_ff @(posedge clk) begin
    if (merge_egress_push_s3) begin
      beats[write_pointer] <= merge_egress_beat_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
    end else if (merge_egress_push_s3) begin
      write_pointer <= write_pointer + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer <= '0;
    end else if (pop) begin
      read_pointer <= read_pointer + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (merge_egress_push_s3 != pop) begin
      count <= pop ? count - 1'b1 : count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------
  comb_out_beat_t head;

  assign head              = beats[read_pointer];
  assign m_axis_tvalid     = count != '0;
  assign m_axis_tdata      = head.data;
  assign m_axis_tuser      = head.down;

  // The head slot is unknown out of reset, and TLAST is a control output
  assign m_axis_tlast      = m_axis_tvalid && head.last;

  assign pop               = m_axis_tvalid && m_axis_tready;
  assign egress_ingest_pop = pop;

endmodule
