// =============================================================================
// grand_search_formal.sv : search unit proof harness with syndrome shadow
// =============================================================================

module grand_search_formal
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter int NMAX = 16,
    parameter int RMAX = 4
) (
    input logic                                                  clk,
    input logic                                                  ctrl_all_flush,
    input logic                                                  gather_search_valid,
    input grand_token_t                                          gather_search_token,
    input logic         [GRAND_CONTEXTS-1:0][NMAX-1:0][RMAX-1:0] gather_all_column,
    input logic         [GRAND_CONTEXTS-1:0][RMAX-1:0]           gather_all_syndrome,
    input logic                                                  ctrl_search_ready,

    // Free heads of the enumerator stand-in
    input logic                               head_free_valid,
    input logic                               head_free_stop,
    input logic [HEAD_LEVELS-1:0][PART_W-1:0] head_free_part
);

  localparam int LEVELS = HEAD_LEVELS;
  localparam int SUMS = HEAD_SUMS;
  localparam int COUNT_W = 10;
  localparam int SYNDROME_DELAY = 3;

  // Cycles from the end of the walk to the end of the job, for the six
  // pipeline stages behind the last head
  localparam int DRAIN = 6;

  // ---------------------------------------------------------------------------
  // Walk length
  // ---------------------------------------------------------------------------
  // One cycle a head, one an empty weight and one to stop, at n = NMAX
  typedef logic [SUMS-1:0][COUNT_W-1:0] walk_table_t;

  function automatic walk_table_t walk_lengths();
    walk_table_t table_out;
    int          ways      [SUMS];
    int          cap;
    int          top;
    int          total;
    for (int lim = 0; lim < SUMS; lim++) begin
      cap = (NMAX < lim) ? NMAX : lim;
      for (int sum = 0; sum < SUMS; sum++) ways[sum] = (sum == 0);
      top = 0;
      for (int part = HEAD_PART_MIN; part <= cap; part++) begin
        for (int sum = SUMS - 1; sum >= part; sum--) ways[sum] += ways[sum-part];
        if (part > cap - LEVELS) top += part;
      end
      total = 1;
      for (int sum = 0; sum <= lim; sum++) begin
        if (ways[sum] != 0) total += ways[sum];
        else if (sum >= HEAD_PART_MIN && sum <= top) total++;
      end
      table_out[lim] = COUNT_W'(total);
    end
    return table_out;
  endfunction

  localparam walk_table_t WALK = walk_lengths();

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic          rst_n;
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
  // Environment
  // ---------------------------------------------------------------------------
  // Reset holds in the first cycle only. Tokens carry n = NMAX. The bank and
  // s0 of the job being searched hold still from its acceptance on, as gather
  // publishes them, while the other context may change in any cycle.
  logic                                          started = 1'b0;
  logic                                          accept;
  logic                                          deliver;
  logic                                          hold_q;
  logic [GRAND_CONTEXTS-1:0][NMAX-1:0][RMAX-1:0] column_q;
  logic [GRAND_CONTEXTS-1:0][RMAX-1:0]           s0_q;

  assign rst_n   = started;
  assign accept  = gather_search_valid && search_gather_ready;
  assign deliver = search_ctrl_valid && ctrl_search_ready;

  always_ff @(posedge clk) begin
    started  <= 1'b1;
    hold_q   <= accept || dut.job_active;
    column_q <= gather_all_column;
    s0_q     <= gather_all_syndrome;
  end

  always_comb begin
    if (gather_search_valid) assume (gather_search_token.slot_param.n == NPOS_W'(NMAX));
    if (hold_q && dut.job_active) begin
      assume (gather_all_column[dut.job_token.ctx] == column_q[dut.job_token.ctx]);
      assume (gather_all_syndrome[dut.job_token.ctx] == s0_q[dut.job_token.ctx]);
    end
  end

  // ---------------------------------------------------------------------------
  // Jobs inside
  // ---------------------------------------------------------------------------
  logic         [        1:0] jobs_inside;
  grand_token_t [        1:0] queue;
  logic                       search_ctx;
  logic         [  LIM_W-1:0] search_lim;
  logic         [COUNT_W-1:0] age;
  logic                       waiting;

  // A finished job whose record waits for the one ahead is not timed
  assign waiting = dut.job_done && !dut.record_load;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_all_flush) begin
      jobs_inside <= '0;
    end else begin
      jobs_inside <= jobs_inside + 2'(accept) - 2'(deliver);
    end
  end

  always_ff @(posedge clk) begin
    if (deliver) begin
      queue[0] <= queue[1];
    end
    if (accept) begin
      queue[jobs_inside-2'(deliver)] <= gather_search_token;
      search_ctx                     <= gather_search_token.ctx;
      search_lim                     <= gather_search_token.job_word.lim;
      age                            <= '0;
    end else if (dut.job_active && !waiting && age != '1) begin
      age <= age + COUNT_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Syndrome shadow
  // ---------------------------------------------------------------------------
  logic [        RMAX-1:0]           head_shadow;
  logic [SYNDROME_DELAY:1]           shadow_valid;
  logic [SYNDROME_DELAY:1][RMAX-1:0] shadow;

  always_comb begin
    head_shadow = gather_all_syndrome[search_ctx];
    for (int level = 0; level < LEVELS; level++) begin
      for (int rank = 1; rank <= NMAX; rank++) begin
        if (int'(dut.head_part[level]) == rank) begin
          head_shadow = head_shadow ^ gather_all_column[search_ctx][rank-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_all_flush) begin
      shadow_valid <= '0;
    end else begin
      shadow_valid <= {shadow_valid[SYNDROME_DELAY-1:1], dut.head_valid};
    end
    shadow <= {shadow[SYNDROME_DELAY-1:1], head_shadow};
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] remaining;
  logic [ PART_W-1:0] search_cap;

  assign search_cap = (NMAX < int'(search_lim)) ? PART_W'(NMAX) : search_lim;

  always_comb begin
    remaining = '0;
    if (dut.valid_s6 || dut.job_tails_load) remaining = COUNT_W'(1);
    if (dut.valid_s5) remaining = COUNT_W'(2);
    if (dut.valid_s4) remaining = COUNT_W'(3);
    if (dut.valid_s3) remaining = COUNT_W'(4);
    if (dut.valid_s2) remaining = COUNT_W'(5);
    if (dut.valid_s1) remaining = COUNT_W'(6);
  end

  logic          record_wait_q;
  logic          flush_q;
  grand_record_t record_q;

  always_ff @(posedge clk) begin
    record_wait_q <= rst_n && search_ctrl_valid && !ctrl_search_ready && !ctrl_all_flush;
    flush_q       <= rst_n && ctrl_all_flush;
    record_q      <= search_ctrl_record;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_start : assert (search_ctrl_start == accept);
      p_room : assert (!accept || jobs_inside < 2'd2);
      p_record_job : assert (!search_ctrl_valid || jobs_inside != '0);
      p_record_order : assert (!search_ctrl_valid || search_ctrl_record.token == queue[0]);
      p_record_held :
      assert (!record_wait_q || (search_ctrl_valid && search_ctrl_record == record_q));
      p_flush : assert (!flush_q || !search_ctrl_valid);
      p_syndrome_valid : assert (dut.valid_s3 == shadow_valid[SYNDROME_DELAY]);
      p_syndrome : assert (!dut.valid_s3 || dut.syndrome_s3 == shadow[SYNDROME_DELAY]);
      p_job_time : assert (!dut.job_active || age <= WALK[search_lim] + COUNT_W'(DRAIN));

      // Helpers for the induction
      h_jobs : assert (jobs_inside == 2'(dut.job_active) + 2'(search_ctrl_valid));
      h_token : assert (!dut.job_active || dut.job_token == queue[2'(search_ctrl_valid)]);
      h_ctx : assert (!dut.job_active || search_ctx == dut.job_token.ctx);
      h_lim : assert (!dut.job_active || search_lim == dut.job_lim);
      h_enum : assert (!dut.enum_busy || dut.job_active);
      h_pipe : assert (!dut.pipe_busy || dut.job_active);
      h_tails : assert (!dut.job_tails_load || dut.job_active);
      h_cap : assert (!dut.job_active || dut.job_cap == search_cap);
      h_walk : assert (!dut.enum_busy || (age == dut.u_enum.cycles && age < WALK[search_lim]));
      h_first : assert (!dut.enum_busy || dut.u_enum.first == (dut.u_enum.cycles == '0));
      h_bound :
      assert (!dut.enum_busy || !dut.u_enum.first
          || dut.best_lw == BOUND_W'(search_lim) + BOUND_W'(1));
      h_length :
      assert (!dut.enum_busy || dut.u_enum.first || dut.u_enum.length == WALK[search_lim]);
      h_drain :
      assert (!dut.job_active || dut.enum_busy
          || age + remaining <= WALK[search_lim] + COUNT_W'(DRAIN));
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // The job bound is reached, and a second job is searched while the first
  // record waits.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_job_bound : cover (dut.job_active && age == WALK[search_lim] + COUNT_W'(DRAIN));
      c_head_syndrome : cover (dut.valid_s3 && dut.syndrome_s3 != '0);
      c_two_jobs : cover (jobs_inside == 2'd2 && dut.enum_busy);
      c_record_found : cover (deliver && search_ctrl_record.guess.found);
    end
  end

endmodule
