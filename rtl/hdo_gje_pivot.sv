// =============================================================================
// hdo_gje_pivot.sv : reduction column pipeline and pivot loop
// =============================================================================

module hdo_gje_pivot #(
    parameter int NMAX = hdo_pkg::NMAX,
    parameter int KMAX = hdo_pkg::KMAX
) (
    input logic clk,
    input logic rst_n,

    // Job control
    input logic                      flush,
    input logic                      job_idle,
    input logic [$clog2(KMAX+1)-1:0] job_k,

    // Column issue
    input logic                    issue_valid,
    input logic [$clog2(NMAX)-1:0] issue_col,
    input logic                    issue_last,

    // Working array
    input logic [KMAX-1:0][NMAX-1:0] array,

    // Retired column
    output logic                    retire_last_s5,
    output logic                    pivot_valid_s5,
    output logic [        KMAX-1:0] pivot_onehot_s5,
    output logic [        KMAX-1:0] pivot_colc_s5,
    output logic [$clog2(NMAX)-1:0] pivot_col_s5,

    output logic complete
);

  localparam int POS_W = $clog2(NMAX);
  localparam int CNT_W = $clog2(KMAX + 1);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Log-depth prefix OR keeps the find-first off a ripple chain
  function automatic logic [KMAX-1:0] find_first(input logic [KMAX-1:0] bits);
    logic [KMAX-1:0] prefix;
    prefix = bits;
    for (int step = 1; step < KMAX; step = step * 2) begin
      prefix = prefix | (prefix << step);
    end
    return bits & ~(prefix << 1);
  endfunction

  // Row operation of one landed pivot applied to a column
  function automatic logic [KMAX-1:0] correct(
      input logic [KMAX-1:0] column, input logic [KMAX-1:0] onehot, input logic [KMAX-1:0] colc);
    if (|(column & onehot)) begin
      return column ^ (colc & ~onehot);
    end
    return column;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: column number
  // ---------------------------------------------------------------------------
  logic             valid_s1;
  logic             last_s1;
  logic [POS_W-1:0] col_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= issue_valid && !flush && !job_idle;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      last_s1 <= issue_last;
      col_s1  <= issue_col;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: column select
  // ---------------------------------------------------------------------------
  logic             valid_s2;
  logic             last_s2;
  logic [POS_W-1:0] col_s2;
  logic [ NMAX-1:0] select_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && !flush && !job_idle;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      last_s2   <= last_s1;
      col_s2    <= col_s1;
      select_s2 <= {{(NMAX - 1) {1'b0}}, 1'b1} << col_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: column extract
  // ---------------------------------------------------------------------------
  logic             valid_s3;
  logic             last_s3;
  logic [POS_W-1:0] col_s3;
  logic [ KMAX-1:0] column_s3;
  logic [ KMAX-1:0] extract;

  always_comb begin
    for (int row = 0; row < KMAX; row++) begin
      extract[row] = |(array[row] & select_s2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2 && !flush && !job_idle;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      last_s3   <= last_s2;
      col_s3    <= col_s2;
      column_s3 <= extract;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: correct for the two pivots still in flight
  // ---------------------------------------------------------------------------
  logic             valid_s4;
  logic             last_s4;
  logic [POS_W-1:0] col_s4;
  logic [ KMAX-1:0] column_s4;
  logic [ KMAX-1:0] older_fixed;
  logic [ KMAX-1:0] newer_fixed;

  logic [ KMAX-1:0] late_onehot_s5;
  logic [ KMAX-1:0] late_onehot_s6;
  logic [ KMAX-1:0] pivot_colc_s6;

  assign older_fixed = correct(column_s3, late_onehot_s6, pivot_colc_s6);
  assign newer_fixed = correct(older_fixed, late_onehot_s5, pivot_colc_s5);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3 && !flush && !job_idle;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      last_s4   <= last_s3;
      col_s4    <= col_s3;
      column_s4 <= newer_fixed;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: pivot loop
  // ---------------------------------------------------------------------------
  logic             late_bit;
  logic [ KMAX-1:0] column_keep;
  logic [ KMAX-1:0] column_flip;
  logic [ KMAX-1:0] free_keep;
  logic [ KMAX-1:0] free_flip;
  logic [ KMAX-1:0] first_keep;
  logic [ KMAX-1:0] first_flip;
  logic [ KMAX-1:0] first;
  logic [ KMAX-1:0] column_final;
  logic             found;
  logic             retire;
  logic             take;
  logic             last_needed;
  logic [CNT_W-1:0] k_minus_one;
  logic [ KMAX-1:0] pivot_mask;
  logic [CNT_W-1:0] pivot_count;

  // The previous pivot lands too late to correct first, so both outcomes of
  // its bit are searched and the bit only drives the final mux.
  assign late_bit     = |(column_s4 & late_onehot_s5);
  assign column_keep  = column_s4;
  assign column_flip  = column_s4 ^ (pivot_colc_s5 & ~late_onehot_s5);
  assign free_keep    = column_keep & ~pivot_mask;
  assign free_flip    = column_flip & ~pivot_mask;
  assign first_keep   = find_first(free_keep);
  assign first_flip   = find_first(free_flip);

  assign first        = late_bit ? first_flip : first_keep;
  assign column_final = late_bit ? column_flip : column_keep;
  assign found        = late_bit ? |free_flip : |free_keep;

  assign retire       = valid_s4 && !complete;
  assign take         = retire && found;
  assign last_needed  = pivot_count == k_minus_one;

  // The late rows are copies of the pivot row for the loop alone, zero when
  // no pivot landed. They keep the valid bit and the fan-out to the array off
  // the late-bit path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_last_s5 <= 1'b0;
      pivot_valid_s5 <= 1'b0;
      late_onehot_s5 <= '0;
      late_onehot_s6 <= '0;
    end else if (flush || job_idle) begin
      retire_last_s5 <= 1'b0;
      pivot_valid_s5 <= 1'b0;
      late_onehot_s5 <= '0;
      late_onehot_s6 <= '0;
    end else begin
      retire_last_s5 <= retire && last_s4;
      pivot_valid_s5 <= take;
      late_onehot_s5 <= retire ? first : '0;
      late_onehot_s6 <= late_onehot_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (retire) begin
      pivot_onehot_s5 <= first;
      pivot_colc_s5   <= column_final;
      pivot_col_s5    <= col_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (pivot_valid_s5) begin
      pivot_colc_s6 <= pivot_colc_s5;
    end
  end

  // ---------------------------------------------------------------------------
  // Pivot rows and count
  // ---------------------------------------------------------------------------
  // Cleared in every idle cycle rather than on the job start, so the start
  // handshake drives only a few flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pivot_mask  <= '0;
      pivot_count <= '0;
      complete    <= 1'b0;
      k_minus_one <= '0;
    end else if (job_idle) begin
      pivot_mask  <= '0;
      pivot_count <= '0;
      complete    <= job_k == '0;
      k_minus_one <= job_k - 1'b1;
    end else begin
      // A retire without a pivot has an empty first, so the mask takes the
      // early retire as its enable instead of the late take.
      if (retire) begin
        pivot_mask <= pivot_mask | first;
      end
      if (take) begin
        pivot_count <= pivot_count + 1'b1;
        complete    <= last_needed;
      end
    end
  end

endmodule
