// =============================================================================
// tb_grand_search.sv : self-checking testbench of the search unit
// =============================================================================

module tb_grand_search;

  localparam int INSTANCES = 4;
  localparam longint WATCHDOG_CYCLES = 1_000_000;

  // Jobs that every instance must check before the run can pass
  localparam int MIN_JOBS = 60;

  // ---------------------------------------------------------------------------
  // Clock, cycle count and watchdog
  // ---------------------------------------------------------------------------
  logic   clk;
  longint cycle;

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
  // One search unit at each size
  // ---------------------------------------------------------------------------
  logic done        [INSTANCES];
  int   errors      [INSTANCES];
  int   jobs_checked[INSTANCES];

  tb_grand_search_env #(
      .NMAX       (16),
      .RMAX       (4),
      .RANDOM_JOBS(1500),
      .NAME       ("n16 r4")
  ) u_n16 (
      .clk         (clk),
      .cycle       (cycle),
      .done        (done[0]),
      .errors      (errors[0]),
      .jobs_checked(jobs_checked[0])
  );

  tb_grand_search_env #(
      .NMAX       (17),
      .RMAX       (4),
      .RANDOM_JOBS(1500),
      .NAME       ("n17 r4")
  ) u_n17 (
      .clk         (clk),
      .cycle       (cycle),
      .done        (done[1]),
      .errors      (errors[1]),
      .jobs_checked(jobs_checked[1])
  );

  // Nine-part heads as first matches need r of 9 or more at n = 17
  tb_grand_search_env #(
      .NMAX       (17),
      .RMAX       (12),
      .RANDOM_JOBS(800),
      .NAME       ("n17 r12")
  ) u_n17_wide (
      .clk         (clk),
      .cycle       (cycle),
      .done        (done[2]),
      .errors      (errors[2]),
      .jobs_checked(jobs_checked[2])
  );

  tb_grand_search_env #(
      .NMAX       (256),
      .RMAX       (32),
      .RANDOM_JOBS(1200),
      .NAME       ("n256 r32")
  ) u_n256 (
      .clk         (clk),
      .cycle       (cycle),
      .done        (done[3]),
      .errors      (errors[3]),
      .jobs_checked(jobs_checked[3])
  );

  // ---------------------------------------------------------------------------
  // Enumerator tables
  // ---------------------------------------------------------------------------
  // An entry that no reachable state selects must still be defined, because
  // synthesis is free to fill an undefined one. Verilator is two-state and
  // cannot see such an entry, so the check runs in the simulator only.
`ifndef VERILATOR
  localparam int LEVELS = hdo_grand_pkg::HEAD_LEVELS;

  logic [LEVELS-2:0]             step_unknown;
  logic [LEVELS-2:0][LEVELS-1:1] jump_unknown;

  for (genvar level = 0; level < LEVELS - 1; level++) begin : g_step_table
    assign step_unknown[level] = $isunknown(u_n256.dut.u_enum.g_level[level].g_moves.STEP_STACK);

    for (genvar j = 1; j < LEVELS; j++) begin : g_jump_table
      if (j < LEVELS - level) begin : g_open
        assign jump_unknown[level][j] = $isunknown(
            u_n256.dut.u_enum.g_level[level].g_moves.g_jump[j].g_open.JUMP_STACK
        );
      end else begin : g_closed
        assign jump_unknown[level][j] = 1'b0;
      end
    end
  end

  function automatic int table_errors();
    int count;
    count = 0;
    for (int level = 0; level < LEVELS - 1; level++) begin
      if (step_unknown[level]) begin
        $display("ERROR step table of level %0d has undefined entries", level);
        count++;
      end
      for (int j = 1; j < LEVELS; j++) begin
        if (jump_unknown[level][j]) begin
          $display("ERROR jump table of level %0d, j = %0d has undefined entries", level, j);
          count++;
        end
      end
    end
    if ($isunknown(u_n256.dut.u_enum.START_STACK)) begin
      $display("ERROR start table has undefined entries");
      count++;
    end
    if ($isunknown(u_n256.dut.u_enum.AHEAD)) begin
      $display("ERROR look-ahead table has undefined entries");
      count++;
    end
    if ($isunknown(u_n256.dut.u_enum.TOP_WEIGHT)) begin
      $display("ERROR top weight table has undefined entries");
      count++;
    end
    if ($isunknown(u_n256.dut.TAIL_ORDER) || $isunknown(u_n256.dut.ORDER_WEIGHT)) begin
      $display("ERROR tail order has undefined entries");
      count++;
    end
    return count;
  endfunction
`endif

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  initial begin
    int total_errors;
    int total_jobs;
    #2;
    for (int index = 0; index < INSTANCES; index++) wait (done[index]);

    total_errors = 0;
    total_jobs   = 0;
`ifndef VERILATOR
    total_errors = table_errors();
`endif
    for (int index = 0; index < INSTANCES; index++) begin
      total_errors += errors[index];
      total_jobs += jobs_checked[index];
      if (jobs_checked[index] < MIN_JOBS) begin
        $display("ERROR instance %0d checked %0d jobs, at least %0d expected", index,
                 jobs_checked[index], MIN_JOBS);
        total_errors++;
      end
    end
    $display("jobs checked: %0d, errors: %0d, cycles: %0d", total_jobs, total_errors, cycle);
    if (total_errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1);
    end
  end

endmodule
