// =============================================================================
// tb_ingest.sv : self-checking testbench of the input unit
// =============================================================================

module tb_ingest;
  import hdo_pkg::*;

  localparam int NMAX = hdo_pkg::NMAX;
  localparam longint WATCHDOG_CYCLES = 600_000;
  localparam int DRAIN_CYCLES_MAX = 5000;
  localparam int RANDOM_FRAMES = 1500;

  typedef logic [NMAX-1:0] hd_bank_t;
  typedef logic [NMAX-1:0][MAG_W-1:0] mag_bank_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;
  int     seed;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #1 clk = !clk;
      if (clk) cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("ERROR watchdog: %0d cycles", cycle);
        $display("FAIL");
        $fatal(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                            ctrl_all_flush;
  logic                                            s_axis_tvalid;
  logic                                            s_axis_tready;
  logic      [    BEAT_W-1:0]                      s_axis_tdata;
  logic                                            s_axis_tlast;
  logic      [   TUSER_W-1:0]                      s_axis_tuser;
  logic                                            ctrl_ingest_admit_ok;
  slot_cfg_t [           1:0]                      ctrl_ingest_slot_cfg;
  logic      [MAG_BITS_W-1:0]                      ctrl_ingest_mag_bits;
  logic      [     SAT_W-1:0]                      ctrl_ingest_sat_limit;
  logic                                            ingest_ctrl_admit;
  token_t                                          ingest_ctrl_admit_token;
  logic                                            ingest_ctrl_discard;
  logic      [  CONTEXTS-1:0][NMAX-1:0]            ingest_all_hd;
  logic      [  CONTEXTS-1:0][NMAX-1:0][MAG_W-1:0] ingest_all_mag;
  logic                                            ingest_rank_valid;
  logic                                            rank_ingest_ready;
  token_t                                          ingest_rank_token;

  hdo_ingest #(
      .NMAX(NMAX)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_flush         (ctrl_all_flush),
      .s_axis_tvalid          (s_axis_tvalid),
      .s_axis_tready          (s_axis_tready),
      .s_axis_tdata           (s_axis_tdata),
      .s_axis_tlast           (s_axis_tlast),
      .s_axis_tuser           (s_axis_tuser),
      .ctrl_ingest_admit_ok   (ctrl_ingest_admit_ok),
      .ctrl_ingest_slot_cfg   (ctrl_ingest_slot_cfg),
      .ctrl_ingest_mag_bits   (ctrl_ingest_mag_bits),
      .ctrl_ingest_sat_limit  (ctrl_ingest_sat_limit),
      .ingest_ctrl_admit      (ingest_ctrl_admit),
      .ingest_ctrl_admit_token(ingest_ctrl_admit_token),
      .ingest_ctrl_discard    (ingest_ctrl_discard),
      .ingest_all_hd          (ingest_all_hd),
      .ingest_all_mag         (ingest_all_mag),
      .ingest_rank_valid      (ingest_rank_valid),
      .rank_ingest_ready      (rank_ingest_ready),
      .ingest_rank_token      (ingest_rank_token)
  );

  // ---------------------------------------------------------------------------
  // Reference model of the stream rules
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [BEAT_W-1:0]  data;
    logic               last;
    logic [TUSER_W-1:0] user;
  } beat_t;

  typedef struct {
    token_t    token;
    hd_bank_t  hd;
    mag_bank_t mag;
  } job_t;

  typedef enum int {
    MODEL_OUTSIDE,
    MODEL_FRAME,
    MODEL_DISCARD
  } model_state_e;

  model_state_e model_state;
  logic         model_held;
  beat_t        model_held_beat;
  logic         model_ctx;
  job_t         model_job;
  int           model_beat;
  int           model_last_beat;
  job_t         expected_tokens   [$];
  int           expected_discards;
  int           seen_discards;
  int           admissions;
  int           tokens_checked;
  int           good_tokens;

  function automatic logic config_fails(input slot_cfg_t cfg, input stop_rule_e stop_rule,
                                        input logic [PAT_W-1:0] budget_m1);
    int n;
    int k;
    int d;
    n = int'(cfg.param.n);
    k = int'(cfg.param.k);
    d = int'(cfg.param.d);
    if (!cfg.enable) return 1'b1;
    if (k < 1 || k > KMAX || n < k || n > NMAX || d < 1 || d > n - k + 1) return 1'b1;
    if (stop_rule == STOP_RESERVED) return 1'b1;
    return int'(cfg.param.base) + int'(budget_m1) + 1 > PATTERNS;
  endfunction

  // Symbols of one beat into the job's expected bank
  function automatic void model_write(input int beat_number, input logic [BEAT_W-1:0] data);
    for (int lane = 0; lane < SYMS_PER_BEAT; lane++) begin
      int position;
      int value;
      int magnitude;
      position = beat_number * SYMS_PER_BEAT + lane;
      if (position >= int'(model_job.token.desc.slot_param.n) || position >= NMAX) continue;
      value = int'($signed(data[lane*LANE_W+:SOFT_W]));
      magnitude = (value < 0) ? -value : value;
      model_job.hd[position] = (value < 0);
      model_job.mag[position] = MAG_W'((magnitude > MAG_MAX) ? MAG_MAX : magnitude);
      if (magnitude >= MAG_MAX) model_job.token.sat_count++;
      model_job.token.mag_sum += METRIC_W'((magnitude > MAG_MAX) ? MAG_MAX : magnitude);
      if (model_job.mag[position] > model_job.token.mag_max) begin
        model_job.token.mag_max = model_job.mag[position];
      end
    end
  endfunction

  function automatic void model_end(input cause_e cause);
    if (cause != CAUSE_NONE) model_job.token.cause = cause;
    expected_tokens.push_back(model_job);
  endfunction

  function automatic void model_admit();
    slot_cfg_t cfg;
    job_word_t word;
    token_t    token;
    word = job_word_t'(model_held_beat.user[TUSER_W-1:1]);
    cfg  = ctrl_ingest_slot_cfg[word.slot];
    if (!model_held) begin
      $display("ERROR cycle %0d: admission with no first beat held", cycle);
      errors++;
    end
    token = '0;
    token.ctx = model_ctx;
    token.desc.job_word = word;
    token.desc.slot_param = cfg.param;
    token.desc.mag_bits = ctrl_ingest_mag_bits;
    token.desc.sat_limit = ctrl_ingest_sat_limit;
    token.cause = config_fails(cfg, word.stop_rule, word.budget_m1) ? CAUSE_CONFIG : CAUSE_NONE;
    if (ingest_ctrl_admit_token !== token) begin
      $display("ERROR cycle %0d: admit token %h, expected %h", cycle, ingest_ctrl_admit_token,
               token);
      errors++;
    end
    admissions++;
    model_ctx = !model_ctx;
    model_held = 1'b0;
    model_job.token = token;
    model_job.hd = '0;
    model_job.mag = '0;
    if (token.cause == CAUSE_CONFIG) begin
      model_end(CAUSE_NONE);
      model_state = model_held_beat.last ? MODEL_OUTSIDE : MODEL_DISCARD;
      return;
    end
    model_last_beat = (int'(cfg.param.n) - 1) / SYMS_PER_BEAT;
    model_write(0, model_held_beat.data);
    if (model_held_beat.last) begin
      model_end((model_last_beat == 0) ? CAUSE_NONE : CAUSE_LENGTH);
      model_state = MODEL_OUTSIDE;
    end else if (model_last_beat == 0) begin
      model_end(CAUSE_LENGTH);
      model_state = MODEL_DISCARD;
    end else begin
      model_beat  = 1;
      model_state = MODEL_FRAME;
    end
  endfunction

  function automatic void model_accept(input beat_t beat);
    logic sof;
    sof = beat.user[0];
    unique case (model_state)
      MODEL_FRAME: begin
        if (sof) begin
          model_end(CAUSE_LENGTH);
          model_held      = 1'b1;
          model_held_beat = beat;
          model_state     = MODEL_OUTSIDE;
        end else begin
          model_write(model_beat, beat.data);
          if (beat.last) begin
            model_end((model_beat == model_last_beat) ? CAUSE_NONE : CAUSE_LENGTH);
            model_state = MODEL_OUTSIDE;
          end else if (model_beat == model_last_beat) begin
            model_end(CAUSE_LENGTH);
            model_state = MODEL_DISCARD;
          end else begin
            model_beat++;
          end
        end
      end
      MODEL_DISCARD: begin
        if (sof) begin
          model_held      = 1'b1;
          model_held_beat = beat;
          model_state     = MODEL_OUTSIDE;
        end else begin
          expected_discards++;
          if (beat.last) model_state = MODEL_OUTSIDE;
        end
      end
      default: begin
        if (sof) begin
          model_held      = 1'b1;
          model_held_beat = beat;
        end else begin
          expected_discards++;
        end
      end
    endcase
  endfunction

  function automatic void check_token();
    job_t expected;
    if (expected_tokens.size() == 0) begin
      $display("ERROR cycle %0d: token with no job ended", cycle);
      errors++;
      return;
    end
    expected = expected_tokens.pop_front();
    tokens_checked++;
    if (expected.token.cause != CAUSE_NONE) begin
      // sums of a failed frame are not used downstream
      expected.token.sat_count = ingest_rank_token.sat_count;
      expected.token.mag_sum   = ingest_rank_token.mag_sum;
      expected.token.mag_max   = ingest_rank_token.mag_max;
    end
    if (ingest_rank_token !== expected.token) begin
      $display("ERROR cycle %0d: token %h, expected %h", cycle, ingest_rank_token, expected.token);
      errors++;
    end
    if (expected.token.cause == CAUSE_NONE) begin
      good_tokens++;
      if (ingest_all_hd[expected.token.ctx] !== expected.hd ||
          ingest_all_mag[expected.token.ctx] !== expected.mag) begin
        $display("ERROR cycle %0d: symbol bank %0d differs", cycle, expected.token.ctx);
        errors++;
      end
    end
  endfunction

  // Events are taken in the order the unit sees them in one cycle
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (ingest_ctrl_discard) seen_discards++;
      if (ingest_rank_valid && rank_ingest_ready && !ctrl_all_flush) check_token();
      if (ingest_ctrl_admit) model_admit();
      if (s_axis_tvalid && s_axis_tready) begin
        model_state_e state_before;
        beat_t        beat;
        state_before = model_state;
        beat = '{s_axis_tdata, s_axis_tlast, s_axis_tuser};
        model_accept(beat);
        if (ctrl_all_flush && state_before == MODEL_FRAME) begin
          model_state = (beat.last || beat.user[0]) ? MODEL_OUTSIDE : MODEL_DISCARD;
        end
      end else if (ctrl_all_flush && model_state == MODEL_FRAME) begin
        model_state = MODEL_DISCARD;
      end
      if (ctrl_all_flush) expected_tokens.delete();
    end
  end

  // ---------------------------------------------------------------------------
  // Stream source, admission and ranking side
  // ---------------------------------------------------------------------------
  beat_t source_queue[$];
  int    source_gap_percent;
  int    admit_percent;
  int    ready_percent;

  always @(negedge clk) begin
    if (!rst_n) begin
      s_axis_tvalid <= 1'b0;
    end else if (!s_axis_tvalid || s_axis_tready) begin
      if (source_queue.size() != 0 && $urandom_range(99) >= source_gap_percent) begin
        beat_t beat;
        beat = source_queue.pop_front();
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= beat.data;
        s_axis_tlast  <= beat.last;
        s_axis_tuser  <= beat.user;
      end else begin
        s_axis_tvalid <= 1'b0;
        s_axis_tdata  <= BEAT_W'({$urandom, $urandom});
      end
    end
    ctrl_ingest_admit_ok <= ($urandom_range(99) < admit_percent);
    rank_ingest_ready    <= ($urandom_range(99) < ready_percent);
  end

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  typedef enum int {
    FRAME_GOOD,
    FRAME_SHORT,
    FRAME_LONG,
    FRAME_CUT,
    FRAME_GARBAGE,
    FRAME_BAD_STOP
  } frame_kind_e;

  function automatic logic [BEAT_W-1:0] random_data();
    logic [BEAT_W-1:0] data;
    data = BEAT_W'({$urandom, $urandom});
    for (int lane = 0; lane < SYMS_PER_BEAT; lane++) begin
      unique case ($urandom_range(
          7
      ))
        0: data[lane*LANE_W+:SOFT_W] = 6'h20;
        1: data[lane*LANE_W+:SOFT_W] = 6'h21;
        2: data[lane*LANE_W+:SOFT_W] = 6'h1F;
        3: data[lane*LANE_W+:SOFT_W] = 6'h00;
        default: ;
      endcase
    end
    return data;
  endfunction

  function automatic logic [TUSER_W-1:0] random_user(input logic sof, input logic slot,
                                                     input stop_rule_e stop_rule);
    tuser_t user;
    user = tuser_t'(TUSER_W'($urandom));
    user.sof = sof;
    user.job_word.slot = slot;
    user.job_word.stop_rule = stop_rule;
    return user;
  endfunction

  // Beats of one frame for the slot, shaped by kind
  task automatic queue_frame(input frame_kind_e kind, input logic slot);
    int         beats;
    int         cut;
    stop_rule_e stop_rule;
    beats = (int'(ctrl_ingest_slot_cfg[slot].param.n) + SYMS_PER_BEAT - 1) / SYMS_PER_BEAT;
    if (beats < 1) beats = 1;
    stop_rule = stop_rule_e'($urandom_range(2));
    if (kind == FRAME_BAD_STOP) stop_rule = STOP_RESERVED;
    unique case (kind)
      FRAME_SHORT: cut = (beats > 1) ? $urandom_range(beats - 1, 1) : 1;
      FRAME_LONG:  cut = beats + $urandom_range(3, 1);
      FRAME_CUT:   cut = $urandom_range(beats, 1);
      default:     cut = beats;
    endcase
    if (kind == FRAME_GARBAGE) begin
      repeat ($urandom_range(
          3, 1
      )) begin
        source_queue.push_back('{random_data(), 1'($urandom_range(1)),
                               random_user(1'b0, slot, stop_rule)});
      end
      return;
    end
    for (int beat = 0; beat < cut; beat++) begin
      beat_t value;
      value.data = random_data();
      value.user = random_user(beat == 0, slot, stop_rule);
      value.last = (kind != FRAME_CUT) && (beat == cut - 1);
      source_queue.push_back(value);
    end
  endtask

  // A fault of 0 to 4 breaks one configuration check, any other value none
  function automatic slot_cfg_t random_cfg(input int fault);
    slot_cfg_t cfg;
    int        n;
    int        k;
    n = $urandom_range(NMAX, 1);
    k = $urandom_range((n < KMAX) ? n : KMAX, 1);
    cfg.enable = 1'b1;
    cfg.param.n = N_W'(n);
    cfg.param.k = K_W'(k);
    cfg.param.d = D_W'($urandom_range(n - k + 1, 1));
    cfg.param.base = PAT_W'(4 * $urandom_range(32));
    unique case (fault)
      0: cfg.enable = 1'b0;
      1: cfg.param.k = '0;
      2: cfg.param.n = N_W'(NMAX + 1);
      3: cfg.param.d = D_W'(n - k + 2);
      4: cfg.param.base = PAT_W'(PATTERNS - 4);
      default: ;
    endcase
    return cfg;
  endfunction

  task automatic wait_drained();
    int waited;
    waited = 0;
    while (source_queue.size() != 0 || s_axis_tvalid || expected_tokens.size() != 0 ||
           ingest_rank_valid) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_CYCLES_MAX) begin
        $display("ERROR cycle %0d: traffic never drained", cycle);
        $display("FAIL");
        $fatal(1);
      end
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic pulse_flush();
    @(negedge clk);
    ctrl_all_flush = 1'b1;
    @(negedge clk);
    ctrl_all_flush = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n                 = 1'b0;
    errors                = 0;
    seed                  = 1;
    ctrl_all_flush        = 1'b0;
    model_state           = MODEL_OUTSIDE;
    model_held            = 1'b0;
    model_ctx             = 1'b0;
    expected_discards     = 0;
    seen_discards         = 0;
    admissions            = 0;
    tokens_checked        = 0;
    good_tokens           = 0;
    source_gap_percent    = 0;
    admit_percent         = 100;
    ready_percent         = 100;
    ctrl_ingest_mag_bits  = MAG_BITS_W'(5);
    ctrl_ingest_sat_limit = SAT_W'(8);
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    ctrl_ingest_slot_cfg[0] = random_cfg(-1);
    ctrl_ingest_slot_cfg[0].param.n = N_W'(NMAX);
    ctrl_ingest_slot_cfg[1] = random_cfg(-1);
    ctrl_ingest_slot_cfg[1].param.n = N_W'(24);
    ctrl_ingest_slot_cfg[1].param.k = K_W'(12);
    ctrl_ingest_slot_cfg[1].param.d = D_W'(8);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // a run of full frames with no stalls
    repeat (6) queue_frame(FRAME_GOOD, 1'b0);
    repeat (6) queue_frame(FRAME_GOOD, 1'b1);
    wait_drained();

    // every frame error between good frames
    for (int kind = FRAME_SHORT; kind <= FRAME_BAD_STOP; kind++) begin
      queue_frame(FRAME_GOOD, 1'b0);
      queue_frame(frame_kind_e'(kind), 1'b0);
      queue_frame(FRAME_GOOD, 1'b1);
      queue_frame(frame_kind_e'(kind), 1'b1);
      queue_frame(FRAME_GOOD, 1'b0);
    end
    wait_drained();

    // configuration errors of each kind
    for (int fault = 0; fault < 10; fault++) begin
      ctrl_ingest_slot_cfg[1] = random_cfg(fault % 5);
      queue_frame(FRAME_GOOD, 1'b1);
      queue_frame(FRAME_GOOD, 1'b0);
      wait_drained();
    end

    // random traffic with gaps, slow admission and backpressure
    source_gap_percent = 30;
    admit_percent      = 40;
    ready_percent      = 50;
    for (int frame = 0; frame < RANDOM_FRAMES; frame++) begin
      if ($urandom_range(9) == 0) begin
        ctrl_ingest_slot_cfg[$urandom_range(1)] = random_cfg($urandom_range(14));
      end
      if ($urandom_range(9) == 0) begin
        ctrl_ingest_mag_bits  = MAG_BITS_W'($urandom_range(5, 3));
        ctrl_ingest_sat_limit = SAT_W'($urandom);
      end
      queue_frame(($urandom_range(3) == 0) ? frame_kind_e'($urandom_range(FRAME_BAD_STOP
                  )) : FRAME_GOOD, 1'($urandom_range(1)));
      while (source_queue.size() > 8) @(negedge clk);
      if ($urandom_range(49) == 0) begin
        repeat ($urandom_range(20)) @(negedge clk);
        pulse_flush();
      end
    end
    wait_drained();

    // reset in mid-frame with the source still sending
    ctrl_ingest_slot_cfg[0] = random_cfg(-1);
    source_gap_percent = 0;
    admit_percent = 100;
    ready_percent = 100;
    for (int trial = 0; trial < 20; trial++) begin
      queue_frame(FRAME_GOOD, 1'b0);
      queue_frame(FRAME_GOOD, 1'b0);
      repeat ($urandom_range(30, 1)) @(negedge clk);
      rst_n = 1'b0;
      model_state = MODEL_OUTSIDE;
      model_held = 1'b0;
      model_ctx = 1'b0;
      expected_tokens.delete();
      repeat ($urandom_range(3, 1)) @(negedge clk);
      // the discard pulse of a beat taken just before reset is cut off
      expected_discards = seen_discards;
      rst_n = 1'b1;
      wait_drained();
    end

    if (seen_discards != expected_discards) begin
      $display("ERROR discarded beats %0d, expected %0d", seen_discards, expected_discards);
      errors++;
    end
    $display("admissions: %0d, tokens: %0d, decodable: %0d, discarded beats: %0d, errors: %0d",
             admissions, tokens_checked, good_tokens, seen_discards, errors);
    if (errors == 0 && good_tokens > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1);
    end
  end

endmodule
