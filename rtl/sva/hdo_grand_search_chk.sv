// =============================================================================
// hdo_grand_search_chk.sv : assertions for the guess search
// =============================================================================

module hdo_grand_search_chk
  import hdo_pkg::*;
  import hdo_grand_pkg::*;
#(
    parameter  int NMAX = hdo_grand_pkg::GRAND_NMAX,
    parameter  int RMAX = hdo_grand_pkg::GRAND_RMAX,
    localparam int BANK = (NMAX < BANK_RANKS) ? NMAX : BANK_RANKS
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_flush,

    input logic         gather_search_valid,
    input logic         search_gather_ready,
    input grand_token_t gather_search_token,

    input logic [GRAND_CONTEXTS-1:0][BANK-1:0][RMAX-1:0] gather_all_column,
    input logic [GRAND_CONTEXTS-1:0][RMAX-1:0]           gather_all_s0,

    input logic          search_ctrl_start,
    input logic          search_ctrl_valid,
    input logic          ctrl_search_ready,
    input grand_record_t search_ctrl_record,

    // Enumerator and pipeline taps
    input logic                               head_valid,
    input logic [HEAD_LEVELS-1:0][PART_W-1:0] head_part,
    input logic [       LW_W-1:0]             head_weight,
    input logic [         LW_W:0]             best_lw,
    input logic                               valid_s3,
    input logic [       RMAX-1:0]             syndrome_s3
);

  localparam int LEVELS = HEAD_LEVELS;
  localparam int SYNDROME_DELAY = 3;

  logic accept;
  logic deliver;

  assign accept  = gather_search_valid && search_gather_ready;
  assign deliver = search_ctrl_valid && ctrl_search_ready;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) search_ctrl_start == accept)
  else $error("search: start pulse does not match the token handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      search_ctrl_valid && !ctrl_search_ready && !ctrl_all_flush
      |=> search_ctrl_valid && $stable(
      search_ctrl_record
  ))
  else $error("search: record changed or dropped while waiting");

  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_flush |=> !search_ctrl_valid)
  else $error("search: record after a flush");

  // ---------------------------------------------------------------------------
  // Jobs jobs_inside
  // ---------------------------------------------------------------------------
  logic         [       1:0] jobs_inside;
  grand_token_t [       1:0] queue;
  logic                      search_ctx;
  logic         [PART_W-1:0] search_cap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_inside <= '0;
    end else if (ctrl_all_flush) begin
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
      queue[2'(jobs_inside)-2'(deliver)] <= gather_search_token;
      search_ctx <= gather_search_token.ctx;
      if (gather_search_token.slot_param.n < NPOS_W'(gather_search_token.job_word.lim)) begin
        search_cap <= PART_W'(gather_search_token.slot_param.n);
      end else begin
        search_cap <= gather_search_token.job_word.lim;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) accept |-> jobs_inside < 2)
  else $error("search: token taken with two jobs jobs_inside");

  assert property (@(posedge clk) disable iff (!rst_n) search_ctrl_valid |-> jobs_inside != 0)
  else $error("search: record without a token");

  assert property (@(posedge clk) disable iff (!rst_n)
      search_ctrl_valid |-> search_ctrl_record.token == queue[0])
  else $error("search: record out of job order");

  // ---------------------------------------------------------------------------
  // Record contents
  // ---------------------------------------------------------------------------
  grand_guess_t            guess;
  logic         [LW_W+1:0] guess_sum;
  logic         [HW_W-1:0] guess_count;
  logic                    guess_shape;

  assign guess = search_ctrl_record.guess;

  always_comb begin
    guess_sum   = '0;
    guess_count = '0;
    guess_shape = 1'b1;
    for (int level = 0; level < LEVELS; level++) begin
      guess_sum = guess_sum + (LW_W + 2)'(guess.parts[level]);
      if (guess.parts[level] != 0) begin
        guess_count = guess_count + HW_W'(1);
        if (guess.parts[level] < PART_W'(HEAD_PART_MIN)) guess_shape = 1'b0;
        if (level > 0 && guess.parts[level] >= guess.parts[level-1]) guess_shape = 1'b0;
      end
      if (level > 0 && guess.parts[level] != 0 && guess.parts[level-1] == 0) begin
        guess_shape = 1'b0;
      end
    end
    for (int bit_index = 0; bit_index < TAIL_RANKS; bit_index++) begin
      if (guess.tail[bit_index]) begin
        guess_sum   = guess_sum + (LW_W + 2)'(bit_index + 1);
        guess_count = guess_count + HW_W'(1);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      search_ctrl_valid && (search_ctrl_record.token.cause != CAUSE_NONE || !guess.found)
      |-> guess == '0)
  else $error("search: guess on an unsearched or abandoned job");

  assert property (@(posedge clk) disable iff (!rst_n)
      search_ctrl_valid && guess.found
      |-> guess_shape && guess_sum == (LW_W + 2)'(guess.lw) && guess_count == guess.hw
          && guess.lw <= search_ctrl_record.token.job_word.lim)
  else $error("search: record lw or hw does not match its parts and tail");

  // ---------------------------------------------------------------------------
  // Heads
  // ---------------------------------------------------------------------------
  logic                     head_seen;
  logic [         LW_W-1:0] last_weight;
  logic [LEVELS*PART_W-1:0] last_key;
  logic [LEVELS*PART_W-1:0] head_key;
  logic [         LW_W+1:0] head_sum;
  logic                     head_shape;
  logic [         RMAX-1:0] head_shadow;

  always_comb begin
    head_sum    = '0;
    head_shape  = 1'b1;
    head_shadow = gather_all_s0[search_ctx];
    for (int level = 0; level < LEVELS; level++) begin
      head_key[(LEVELS-1-level)*PART_W+:PART_W] = head_part[level];
      head_sum = head_sum + (LW_W + 2)'(head_part[level]);
      if (head_part[level] != 0) begin
        if (head_part[level] < PART_W'(HEAD_PART_MIN) || head_part[level] > search_cap) begin
          head_shape = 1'b0;
        end
        if (level > 0 && head_part[level] >= head_part[level-1]) head_shape = 1'b0;
        for (int rank = 0; rank < BANK; rank++) begin
          if (head_part[level] == PART_W'(rank + 1)) begin
            head_shadow = head_shadow ^ gather_all_column[search_ctx][rank];
          end
        end
      end
      if (level > 0 && head_part[level] != 0 && head_part[level-1] == 0) head_shape = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_seen <= 1'b0;
    end else if (accept || ctrl_all_flush) begin
      head_seen <= 1'b0;
    end else if (head_valid) begin
      head_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid) begin
      last_weight <= head_weight;
      last_key    <= head_key;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && head_seen
      |-> head_weight > last_weight || (head_weight == last_weight && head_key > last_key))
  else $error("search: heads out of head order");

  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> (LW_W + 1)'(head_weight) < best_lw && head_shape && head_sum == (LW_W + 2)'(head_weight))
  else $error("search: head outside its bound or malformed");

  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 |-> $past(
      head_valid, SYNDROME_DELAY
  ) && syndrome_s3 == $past(
      head_shadow, SYNDROME_DELAY
  ))
  else $error("search: head syndrome differs from its columns");

endmodule

bind hdo_grand_search hdo_grand_search_chk #(
    .NMAX(NMAX),
    .RMAX(RMAX)
) u_search_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_flush     (ctrl_all_flush),
    .gather_search_valid(gather_search_valid),
    .search_gather_ready(search_gather_ready),
    .gather_search_token(gather_search_token),
    .gather_all_column  (gather_all_column),
    .gather_all_s0      (gather_all_s0),
    .search_ctrl_start  (search_ctrl_start),
    .search_ctrl_valid  (search_ctrl_valid),
    .ctrl_search_ready  (ctrl_search_ready),
    .search_ctrl_record (search_ctrl_record),
    .head_valid         (head_valid),
    .head_part          (head_part),
    .head_weight        (head_weight),
    .best_lw            (best_lw),
    .valid_s3           (valid_s3),
    .syndrome_s3        (syndrome_s3)
);
