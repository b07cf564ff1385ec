// =============================================================================
// tb_ctrl_regs.sv : self-checking testbench of the register block
// =============================================================================

module tb_ctrl_regs;
  import hdo_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and limits
  // ---------------------------------------------------------------------------
  localparam int IRQ_W = 5;
  localparam int ECC_COUNT_W = 16;
  localparam int JOB_COUNT_W = 32;
  localparam int JOB_COUNTERS = 4;
  localparam int READY_WAIT_MAX = 40;
  localparam int RANDOM_CYCLES = 20_000;
  localparam int ERROR_PRINT_MAX = 20;
  localparam longint WATCHDOG_CYCLES = 200_000;

  // Register map
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_LOG = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_CORRECTED = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_JOBS_ADMITTED = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h074;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4844_4F10;
  localparam int LOG_VALID_BIT = 31;

  // ECC counters in address order
  localparam int CORRECTED = 0;
  localparam int UNCORRECTABLE = 1;

  // Job and beat counters in address order
  localparam int ADMITTED = 0;
  localparam int RESULTS = 1;
  localparam int ERRORS = 2;
  localparam int DISCARDED = 3;

  // IRQ_STATUS bits
  localparam int IRQ_RESULT = 0;
  localparam int IRQ_ECC_CORRECTED = 1;
  localparam int IRQ_ECC_UNCORRECTABLE = 2;
  localparam int IRQ_JOB_ERROR = 3;
  localparam int IRQ_ABORT_DONE = 4;

  // Counter values preloaded just before a wrap or saturation
  localparam logic [JOB_COUNT_W-1:0] JOB_NEAR_WRAP = 32'hFFFF_FFFE;
  localparam logic [ECC_COUNT_W-1:0] ECC_NEAR_FULL = 16'hFFFC;

  // Race targets: what a clearing write meets
  typedef enum logic [1:0] {
    RACE_LOG,
    RACE_ECC_COUNT,
    RACE_JOB_COUNT,
    RACE_IRQ
  } race_e;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;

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
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic       [APB_ADDR_W-1:0] paddr;
  logic       [APB_DATA_W-1:0] pwdata;
  logic       [APB_STRB_W-1:0] pstrb;
  logic       [APB_DATA_W-1:0] prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        irq;
  slot_cfg_t  [           1:0] ctrl_ingest_slot_cfg;
  logic       [MAG_BITS_W-1:0] ctrl_ingest_mag_bits;
  logic       [     SAT_W-1:0] ctrl_ingest_sat_limit;
  logic                        ingest_ctrl_admit;
  logic                        ingest_ctrl_discard;
  logic                        result_all_commit;
  logic                        result_all_commit_error;
  logic                        regs_seq_abort;
  logic       [           1:0] seq_regs_jobs;
  logic                        seq_regs_abort_pending;
  logic                        seq_regs_abort_done;
  logic       [           1:0] mem_regs_slot_load;
  logic                        regs_mem_req;
  // Meaningful only with a memory request, which is never made here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        regs_mem_write;
  mem_sel_e                    regs_mem_select;
  logic       [ECC_ADDR_W-1:0] regs_mem_address;
  logic       [GEN_DATA_W-1:0] regs_mem_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        mem_regs_done;
  logic       [GEN_DATA_W-1:0] mem_regs_rdata;
  logic                        mem_regs_corrected;
  logic                        mem_regs_uncorrectable;
  ecc_event_t                  mem_regs_ecc;
  ecc_event_t [     LANES-1:0] stop_ctrl_ecc;

  hdo_ctrl_regs dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .irq                    (irq),
      .ctrl_ingest_slot_cfg   (ctrl_ingest_slot_cfg),
      .ctrl_ingest_mag_bits   (ctrl_ingest_mag_bits),
      .ctrl_ingest_sat_limit  (ctrl_ingest_sat_limit),
      .ingest_ctrl_admit      (ingest_ctrl_admit),
      .ingest_ctrl_discard    (ingest_ctrl_discard),
      .result_all_commit      (result_all_commit),
      .result_all_commit_error(result_all_commit_error),
      .regs_seq_abort         (regs_seq_abort),
      .seq_regs_jobs          (seq_regs_jobs),
      .seq_regs_abort_pending (seq_regs_abort_pending),
      .seq_regs_abort_done    (seq_regs_abort_done),
      .mem_regs_slot_load     (mem_regs_slot_load),
      .regs_mem_req           (regs_mem_req),
      .regs_mem_write         (regs_mem_write),
      .regs_mem_select        (regs_mem_select),
      .regs_mem_address       (regs_mem_address),
      .regs_mem_wdata         (regs_mem_wdata),
      .mem_regs_done          (mem_regs_done),
      .mem_regs_rdata         (mem_regs_rdata),
      .mem_regs_corrected     (mem_regs_corrected),
      .mem_regs_uncorrectable (mem_regs_uncorrectable),
      .mem_regs_ecc           (mem_regs_ecc),
      .stop_ctrl_ecc          (stop_ctrl_ecc)
  );

  // No memory command is issued, so the memory side stays idle
  assign mem_regs_done          = 1'b0;
  assign mem_regs_rdata         = '0;
  assign mem_regs_corrected     = 1'b0;
  assign mem_regs_uncorrectable = 1'b0;
  assign mem_regs_slot_load     = '0;
  assign seq_regs_jobs          = '0;
  assign seq_regs_abort_pending = 1'b0;

  // ---------------------------------------------------------------------------
  // Reference model of the counters, the log and the interrupt
  // ---------------------------------------------------------------------------
  // An event at the block's inputs is committed at that clock edge. ECC_LOG
  // and IRQ_STATUS show it after that edge and the counters after the next
  // one. A clearing write acts at the edge that ends its access cycle, on what
  // the register shows before that edge.
  ecc_event_t                    model_log;
  logic       [ ECC_COUNT_W-1:0] model_ecc_count  [           2];
  logic       [ JOB_COUNT_W-1:0] model_job_count  [JOB_COUNTERS];
  logic       [       IRQ_W-1:0] model_irq_status;
  logic       [       IRQ_W-1:0] model_irq_enable;
  int                            model_ecc_seen   [           2];
  logic       [JOB_COUNTERS-1:0] model_job_seen;
  logic                          model_known;

  function automatic logic [APB_ADDR_W-1:0] ecc_count_addr(input int counter);
    return ADDR_ECC_CORRECTED + APB_ADDR_W'(4 * counter);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] job_count_addr(input int counter);
    return ADDR_JOBS_ADMITTED + APB_ADDR_W'(4 * counter);
  endfunction

  function automatic logic [ECC_COUNT_W-1:0] saturate(input logic [ECC_COUNT_W-1:0] value,
                                                      input int increment);
    int sum;
    sum = int'(value) + increment;
    return (sum > int'({ECC_COUNT_W{1'b1}})) ? '1 : ECC_COUNT_W'(sum);
  endfunction

  function automatic logic [APB_DATA_W-1:0] log_word(input ecc_event_t entry);
    logic [APB_DATA_W-1:0] word;
    word        = '0;
    word[8:0]   = entry.syndrome;
    word[19:10] = entry.address;
    word[21:20] = entry.memory;
    word[22]    = entry.uncorrectable;
    word[31]    = entry.valid;
    return word;
  endfunction

  function automatic logic [APB_DATA_W-1:0] model_read(input logic [APB_ADDR_W-1:0] address);
    logic [APB_ADDR_W-1:0] word_address;
    word_address = {address[APB_ADDR_W-1:2], 2'b00};
    if (word_address == ADDR_ID) return ID_VALUE;
    if (word_address == ADDR_ECC_LOG) return log_word(model_log);
    if (word_address == ADDR_IRQ_STATUS) return APB_DATA_W'(model_irq_status);
    if (word_address == ADDR_IRQ_ENABLE) return APB_DATA_W'(model_irq_enable);
    for (int counter = 0; counter < 2; counter++) begin
      if (word_address == ecc_count_addr(counter)) return APB_DATA_W'(model_ecc_count[counter]);
    end
    for (int counter = 0; counter < JOB_COUNTERS; counter++) begin
      if (word_address == job_count_addr(counter)) return model_job_count[counter];
    end
    $display("ERROR cycle %0d: the model has no register at %h", cycle, address);
    errors++;
    return '0;
  endfunction

  function automatic void model_reset();
    model_log        = '0;
    model_irq_status = '0;
    model_irq_enable = '0;
    model_job_seen   = '0;
    for (int counter = 0; counter < 2; counter++) begin
      model_ecc_count[counter] = '0;
      model_ecc_seen[counter]  = 0;
    end
    for (int counter = 0; counter < JOB_COUNTERS; counter++) begin
      model_job_count[counter] = '0;
    end
  endfunction

  function automatic void model_edge();
    logic                        write_done;
    logic       [APB_ADDR_W-1:0] address;
    ecc_event_t                  kept;
    int                          ecc_now    [2];
    logic       [     IRQ_W-1:0] irq_set;

    // Clearing writes
    write_done = psel && penable && pready && pwrite;
    address    = {paddr[APB_ADDR_W-1:2], 2'b00};
    if (write_done && pstrb != '0) begin
      for (int counter = 0; counter < 2; counter++) begin
        if (address == ecc_count_addr(counter)) model_ecc_count[counter] = '0;
      end
      for (int counter = 0; counter < JOB_COUNTERS; counter++) begin
        if (address == job_count_addr(counter)) model_job_count[counter] = '0;
      end
    end
    if (write_done && address == ADDR_ECC_LOG && pstrb[3] && pwdata[LOG_VALID_BIT]) begin
      model_log.valid = 1'b0;
    end
    if (write_done && address == ADDR_IRQ_STATUS && pstrb[0]) begin
      model_irq_status = model_irq_status & ~pwdata[IRQ_W-1:0];
    end
    if (write_done && address == ADDR_IRQ_ENABLE && pstrb[0]) begin
      model_irq_enable = pwdata[IRQ_W-1:0];
    end

    // Counters show the events of the previous edge
    for (int counter = 0; counter < 2; counter++) begin
      model_ecc_count[counter] = saturate(model_ecc_count[counter], model_ecc_seen[counter]);
    end
    for (int counter = 0; counter < JOB_COUNTERS; counter++) begin
      model_job_count[counter] = model_job_count[counter] + JOB_COUNT_W'(model_job_seen[counter]);
    end

    // Events of this edge
    kept       = '0;
    ecc_now[0] = 0;
    ecc_now[1] = 0;
    if (mem_regs_ecc.valid) begin
      kept = mem_regs_ecc;
      ecc_now[mem_regs_ecc.uncorrectable]++;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (stop_ctrl_ecc[lane].valid) begin
        ecc_now[stop_ctrl_ecc[lane].uncorrectable]++;
        if (!kept.valid || kept.memory != MEM_PATTERN ||
            stop_ctrl_ecc[lane].address > kept.address) begin
          kept = stop_ctrl_ecc[lane];
        end
      end
    end
    if (kept.valid) model_log = kept;

    irq_set                        = '0;
    irq_set[IRQ_RESULT]            = result_all_commit;
    irq_set[IRQ_ECC_CORRECTED]     = ecc_now[CORRECTED] != 0;
    irq_set[IRQ_ECC_UNCORRECTABLE] = ecc_now[UNCORRECTABLE] != 0;
    irq_set[IRQ_JOB_ERROR]         = result_all_commit_error;
    irq_set[IRQ_ABORT_DONE]        = seq_regs_abort_done;
    model_irq_status               = model_irq_status | irq_set;

    model_ecc_seen                 = ecc_now;
    model_job_seen[ADMITTED]       = ingest_ctrl_admit;
    model_job_seen[RESULTS]        = result_all_commit;
    model_job_seen[ERRORS]         = result_all_commit_error;
    model_job_seen[DISCARDED]      = ingest_ctrl_discard;
  endfunction

  // The interrupt is checked at every edge, against the model before it
  // steps, because both still hold the values of the cycle that ends.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      model_known = 1'b1;
    end else if (model_known) begin
      if (irq !== |(model_irq_status & model_irq_enable)) begin
        report_error($sformatf(
                     "irq %b, expected %b (IRQ_STATUS %b, IRQ_ENABLE %b)",
                     irq,
                     |(model_irq_status & model_irq_enable),
                     model_irq_status,
                     model_irq_enable
                     ));
      end
      model_edge();
    end
  end

  // Nothing here writes CONFIG, a slot, CONTROL or MEM_CMD, so those outputs
  // keep their reset values
  always @(posedge clk) begin
    if (model_known && rst_n) begin
      if (ctrl_ingest_mag_bits !== 3'd5 || ctrl_ingest_sat_limit !== 8'hFF ||
          ctrl_ingest_slot_cfg !== '0) begin
        report_error("configuration outputs left their reset values");
      end
      if (regs_seq_abort !== 1'b0 || regs_mem_req !== 1'b0) begin
        report_error("abort or memory request without a command");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int reads_checked;
  int reads_in_motion;

  function automatic void report_error(input string message);
    errors++;
    if (errors <= ERROR_PRINT_MAX) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check_value(input string what, input logic [APB_DATA_W-1:0] seen,
                                      input logic [APB_DATA_W-1:0] expected);
    if (seen !== expected) begin
      report_error($sformatf("%s is %h, expected %h", what, seen, expected));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // APB requester
  // ---------------------------------------------------------------------------
  // Tasks start and end on a falling edge. A read may return what the register
  // shows in any cycle of its transfer, so the model value of each is kept.
  logic [APB_DATA_W-1:0] read_data;

  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] address,
                            input logic [APB_DATA_W-1:0] data, input logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] shown   [$];
    logic                  matched;
    int                    waited;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = write ? strobe : '0;
    shown.push_back(model_read(address));
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    shown.push_back(model_read(address));
    while (pready !== 1'b1) begin
      @(negedge clk);
      shown.push_back(model_read(address));
      waited++;
      if (waited > READY_WAIT_MAX) begin
        $display("ERROR cycle %0d: no PREADY for %h", cycle, address);
        $display("FAIL");
        $fatal(1);
      end
    end
    read_data = prdata;
    if (pslverr !== 1'b0) begin
      report_error($sformatf("PSLVERR %b on %s of %h", pslverr, write ? "write" : "read", address));
    end
    if (!write) begin
      reads_checked++;
      if (shown[0] != shown[shown.size()-1]) reads_in_motion++;
      matched = 1'b0;
      foreach (shown[index]) matched |= read_data === shown[index];
      if (!matched) begin
        report_error($sformatf(
                     "read of %h gave %h, expected %h", address, read_data, shown[shown.size()-1]));
      end
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pstrb   = '0;
    paddr   = APB_ADDR_W'($urandom);
    pwdata  = $urandom;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] data);
    apb_access(1'b1, address, data, '1);
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data);
    apb_access(1'b0, address, '0, '0);
    data = read_data;
  endtask

  // A read checked against the model alone
  task automatic apb_check(input logic [APB_ADDR_W-1:0] address);
    apb_access(1'b0, address, '0, '0);
  endtask

  // Write the access cycle edge of a transfer started now, for the races
  task automatic apb_write_timed(input logic [APB_ADDR_W-1:0] address,
                                 input logic [APB_DATA_W-1:0] data, output longint done_edge);
    fork
      begin
        apb_write(address, data);
      end
      begin
        @(negedge clk);
        while (pready !== 1'b1) @(negedge clk);
        done_edge = cycle + 1;
      end
    join
  endtask

  // ---------------------------------------------------------------------------
  // Event sources
  // ---------------------------------------------------------------------------
  function automatic ecc_event_t generator_event(input logic uncorrectable);
    ecc_event_t entry;
    entry.valid         = 1'b1;
    entry.uncorrectable = uncorrectable;
    entry.memory        = ($urandom_range(1) == 1) ? MEM_SLOT1 : MEM_SLOT0;
    entry.address       = ECC_ADDR_W'($urandom_range(GEN_ROWS - 1));
    entry.syndrome      = ECC_SYN_W'($urandom);
    return entry;
  endfunction

  // Lane q of pattern word w carries entry 4w + q
  function automatic ecc_event_t pattern_event(input int word, input int lane,
                                               input logic uncorrectable);
    ecc_event_t entry;
    entry.valid         = 1'b1;
    entry.uncorrectable = uncorrectable;
    entry.memory        = MEM_PATTERN;
    entry.address       = ECC_ADDR_W'(LANES * word + lane);
    entry.syndrome      = ECC_SYN_W'($urandom_range((1 << PAT_SYN_W) - 1));
    return entry;
  endfunction

  function automatic ecc_event_t idle_event();
    ecc_event_t entry;
    entry       = ecc_event_t'($bits(ecc_event_t)'($urandom));
    entry.valid = 1'b0;
    return entry;
  endfunction

  function automatic void events_idle();
    mem_regs_ecc = idle_event();
    for (int lane = 0; lane < LANES; lane++) stop_ctrl_ecc[lane] = idle_event();
    ingest_ctrl_admit       = 1'b0;
    ingest_ctrl_discard     = 1'b0;
    result_all_commit       = 1'b0;
    result_all_commit_error = 1'b0;
    seq_regs_abort_done     = 1'b0;
  endfunction

  // Present the events set up by the caller for one cycle
  task automatic events_pulse();
    @(negedge clk);
    events_idle();
  endtask

  function automatic void job_event_set(input int counter);
    case (counter)
      ADMITTED: ingest_ctrl_admit = 1'b1;
      RESULTS:  result_all_commit = 1'b1;
      ERRORS: begin
        result_all_commit       = 1'b1;
        result_all_commit_error = 1'b1;
      end
      default:  ingest_ctrl_discard = 1'b1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Counter preload
  // ---------------------------------------------------------------------------
  // A force released in the same time step leaves the value in the flop until
  // the next clock edge, which is how both simulators take a deposit.
  //
  // The checker's counter step assertion would see the jump. Assertions are
  // turned off a cycle before the deposit, because $assertoff leaves an
  // attempt already started running, and back on a cycle after it.
  task automatic preload_job_count(input int counter);
    $assertoff;
    @(negedge clk);
    case (counter)
      ADMITTED: begin
        force dut.g_job_count[0].count = JOB_NEAR_WRAP;
        release dut.g_job_count[0].count;
      end
      RESULTS: begin
        force dut.g_job_count[1].count = JOB_NEAR_WRAP;
        release dut.g_job_count[1].count;
      end
      ERRORS: begin
        force dut.g_job_count[2].count = JOB_NEAR_WRAP;
        release dut.g_job_count[2].count;
      end
      default: begin
        force dut.g_job_count[3].count = JOB_NEAR_WRAP;
        release dut.g_job_count[3].count;
      end
    endcase
    model_job_count[counter] = JOB_NEAR_WRAP;
    @(negedge clk);
    $asserton;
  endtask

  task automatic preload_ecc_count(input int counter);
    @(negedge clk);
    if (counter == CORRECTED) begin
      force dut.ecc_corrected_count = ECC_NEAR_FULL;
      release dut.ecc_corrected_count;
    end else begin
      force dut.ecc_uncorrectable_count = ECC_NEAR_FULL;
      release dut.ecc_uncorrectable_count;
    end
    model_ecc_count[counter] = ECC_NEAR_FULL;
  endtask

  // ---------------------------------------------------------------------------
  // Races between an event and a clearing write
  // ---------------------------------------------------------------------------
  // covered[target][offset + 4] is set when an event met a clear with the
  // given offset in edges, the event's edge less the write's.
  localparam int OFFSET_MIN = -4;
  localparam int OFFSET_MAX = 4;
  localparam int OFFSETS = OFFSET_MAX - OFFSET_MIN + 1;
  localparam int OFFSET_NEEDED_MIN = -2;
  localparam int OFFSET_NEEDED_MAX = 1;

  logic [OFFSETS-1:0] covered[4];
  int                 races;

  // Expected outcome by offset: ECC_LOG.VALID and the IRQ_STATUS bit survive a
  // clear from offset 0, a counter from offset -1, because it shows the event
  // a cycle later.
  function automatic logic survives(input race_e target, input int offset);
    return (target == RACE_ECC_COUNT || target == RACE_JOB_COUNT) ? offset >= -1 : offset >= 0;
  endfunction

  // Settle, bring the target to a state that the clear changes, then start the
  // event and the clearing write with the given separation.
  task automatic race(input race_e target, input int index, input int event_delay,
                      input int write_delay);
    logic   [APB_ADDR_W-1:0] address;
    logic   [APB_DATA_W-1:0] clear_data;
    logic   [APB_DATA_W-1:0] seen;
    logic   [APB_DATA_W-1:0] expected;
    logic                    uncorrectable;
    longint                  event_edge;
    longint                  write_edge;
    int                      offset;

    uncorrectable = (target == RACE_ECC_COUNT) ? index[0] : (index == IRQ_ECC_UNCORRECTABLE);
    clear_data    = '0;
    unique case (target)
      RACE_LOG: begin
        address    = ADDR_ECC_LOG;
        clear_data = 32'h8000_0000;
      end
      RACE_ECC_COUNT: address = ecc_count_addr(index);
      RACE_JOB_COUNT: address = job_count_addr(index);
      default: begin
        address    = ADDR_IRQ_STATUS;
        clear_data = APB_DATA_W'(1 << index);
        apb_write(ADDR_IRQ_ENABLE, APB_DATA_W'(1 << index));
      end
    endcase

    // Earlier events to clear
    for (int count = 0; count < 3; count++) begin
      race_event_set(target, index, uncorrectable);
      events_pulse();
    end
    repeat (3) @(negedge clk);

    fork
      begin
        repeat (write_delay) @(negedge clk);
        apb_write_timed(address, clear_data, write_edge);
      end
      begin
        repeat (event_delay) @(negedge clk);
        race_event_set(target, index, uncorrectable);
        event_edge = cycle + 1;
        events_pulse();
      end
    join
    repeat (3) @(negedge clk);

    offset = int'(event_edge - write_edge);
    if (offset >= OFFSET_MIN && offset <= OFFSET_MAX) begin
      covered[int'(target)][offset-OFFSET_MIN] = 1'b1;
    end
    races++;

    // The model judges the read, and the rule by offset is checked on its own
    apb_read(address, seen);
    unique case (target)
      RACE_LOG: expected = {survives(target, offset), 31'd0};
      RACE_IRQ: expected = APB_DATA_W'(survives(target, offset)) << index;
      default:  expected = APB_DATA_W'(survives(target, offset));
    endcase
    if (target == RACE_LOG) seen = seen & 32'h8000_0000;
    if (target == RACE_IRQ) seen = seen & (APB_DATA_W'(1) << index);
    check_value($sformatf("race %s %0d at offset %0d", target.name(), index, offset), seen,
                expected);
    apb_write(ADDR_IRQ_ENABLE, '0);
  endtask

  function automatic void race_event_set(input race_e target, input int index,
                                         input logic uncorrectable);
    if (target == RACE_JOB_COUNT) begin
      job_event_set(index);
    end else if (target == RACE_IRQ && index == IRQ_RESULT) begin
      result_all_commit = 1'b1;
    end else if (target == RACE_IRQ && index == IRQ_JOB_ERROR) begin
      result_all_commit       = 1'b1;
      result_all_commit_error = 1'b1;
    end else if (target == RACE_IRQ && index == IRQ_ABORT_DONE) begin
      seq_regs_abort_done = 1'b1;
    end else if ($urandom_range(1) == 1) begin
      mem_regs_ecc = generator_event(uncorrectable);
    end else begin
      int lane;
      lane = $urandom_range(LANES - 1);
      stop_ctrl_ecc[lane] = pattern_event($urandom_range(PAT_WORDS - 1), lane, uncorrectable);
    end
  endfunction

  task automatic race_sweep(input race_e target, input int index);
    for (int event_delay = 0; event_delay <= 8; event_delay++) begin
      race(target, index, event_delay, 4);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Events that commit in one cycle
  // ---------------------------------------------------------------------------
  // The log keeps the pattern event of the highest entry, or the generator
  // event when no pattern event commits. Every event is counted.
  task automatic same_cycle(input logic generator, input logic generator_uncorrectable,
                            input logic [LANES-1:0] lanes,
                            input logic [LANES-1:0] lanes_uncorrectable);
    ecc_event_t                   kept;
    int                           corrected;
    int                           uncorrectable;
    int                           word;
    logic       [ APB_DATA_W-1:0] seen;
    logic       [ APB_DATA_W-1:0] log_before;
    logic       [ECC_COUNT_W-1:0] corrected_before;
    logic       [ECC_COUNT_W-1:0] uncorrectable_before;
    logic       [      IRQ_W-1:0] irq_expected;

    apb_write(ADDR_IRQ_STATUS, '1);
    apb_write(ADDR_ECC_LOG, 32'h8000_0000);
    apb_read(ADDR_ECC_LOG, log_before);
    apb_read(ecc_count_addr(CORRECTED), seen);
    corrected_before = seen[ECC_COUNT_W-1:0];
    apb_read(ecc_count_addr(UNCORRECTABLE), seen);
    uncorrectable_before = seen[ECC_COUNT_W-1:0];

    kept                 = '0;
    corrected            = 0;
    uncorrectable        = 0;
    word                 = $urandom_range(PAT_WORDS - 1);
    if (generator) begin
      mem_regs_ecc = generator_event(generator_uncorrectable);
      kept         = mem_regs_ecc;
      if (generator_uncorrectable) uncorrectable++;
      else corrected++;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (lanes[lane]) begin
        stop_ctrl_ecc[lane] = pattern_event(word, lane, lanes_uncorrectable[lane]);
        kept = stop_ctrl_ecc[lane];
        if (lanes_uncorrectable[lane]) uncorrectable++;
        else corrected++;
      end
    end
    events_pulse();
    repeat (3) @(negedge clk);

    apb_read(ADDR_ECC_LOG, seen);
    check_value("ECC_LOG after events in one cycle", seen, kept.valid ? log_word(kept
                ) : log_before);
    apb_read(ecc_count_addr(CORRECTED), seen);
    check_value("ECC_CORRECTED after events in one cycle", seen,
                APB_DATA_W'(corrected_before + ECC_COUNT_W'(corrected)));
    apb_read(ecc_count_addr(UNCORRECTABLE), seen);
    check_value("ECC_UNCORRECTABLE after events in one cycle", seen,
                APB_DATA_W'(uncorrectable_before + ECC_COUNT_W'(uncorrectable)));
    irq_expected                        = '0;
    irq_expected[IRQ_ECC_CORRECTED]     = corrected != 0;
    irq_expected[IRQ_ECC_UNCORRECTABLE] = uncorrectable != 0;
    apb_read(ADDR_IRQ_STATUS, seen);
    check_value("IRQ_STATUS after events in one cycle", seen, APB_DATA_W'(irq_expected));
  endtask

  // ---------------------------------------------------------------------------
  // Counter wrap and saturation
  // ---------------------------------------------------------------------------
  task automatic wrap_job_count(input int counter);
    logic [APB_DATA_W-1:0] seen;
    apb_write(job_count_addr(counter), '0);
    repeat (2) @(negedge clk);
    preload_job_count(counter);
    job_event_set(counter);
    events_pulse();
    repeat (2) @(negedge clk);
    apb_read(job_count_addr(counter), seen);
    check_value($sformatf("job counter %0d one below the wrap", counter), seen, '1);
    job_event_set(counter);
    events_pulse();
    repeat (2) @(negedge clk);
    apb_read(job_count_addr(counter), seen);
    check_value($sformatf("job counter %0d after the wrap", counter), seen, '0);
    job_event_set(counter);
    events_pulse();
    repeat (2) @(negedge clk);
    apb_read(job_count_addr(counter), seen);
    check_value($sformatf("job counter %0d one past the wrap", counter), seen, 32'd1);
    for (int other = 0; other < JOB_COUNTERS; other++) apb_check(job_count_addr(other));
  endtask

  // Five events in one cycle from three below full, then one more
  task automatic saturate_ecc_count(input int counter);
    logic [APB_DATA_W-1:0] seen;
    preload_ecc_count(counter);
    mem_regs_ecc = generator_event(counter == UNCORRECTABLE);
    for (int lane = 0; lane < LANES; lane++) begin
      stop_ctrl_ecc[lane] = pattern_event(0, lane, counter == UNCORRECTABLE);
    end
    events_pulse();
    repeat (2) @(negedge clk);
    apb_read(ecc_count_addr(counter), seen);
    check_value($sformatf("ECC counter %0d after five events", counter), seen, 32'h0000_FFFF);
    mem_regs_ecc = generator_event(counter == UNCORRECTABLE);
    events_pulse();
    repeat (2) @(negedge clk);
    apb_read(ecc_count_addr(counter), seen);
    check_value($sformatf("ECC counter %0d when full", counter), seen, 32'h0000_FFFF);
    apb_write(ecc_count_addr(counter), '0);
    apb_read(ecc_count_addr(counter), seen);
    check_value($sformatf("ECC counter %0d after a clear", counter), seen, '0);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  logic traffic_on;

  task automatic random_events();
    while (traffic_on) begin
      int word;
      word = $urandom_range(PAT_WORDS - 1);
      if ($urandom_range(99) < 10) mem_regs_ecc = generator_event($urandom_range(3) == 0);
      for (int lane = 0; lane < LANES; lane++) begin
        if ($urandom_range(99) < 6) begin
          stop_ctrl_ecc[lane] = pattern_event(word, lane, $urandom_range(3) == 0);
        end
      end
      for (int counter = 0; counter < JOB_COUNTERS; counter++) begin
        if ($urandom_range(99) < 10) job_event_set(counter);
      end
      seq_regs_abort_done = $urandom_range(99) < 3;
      events_pulse();
    end
  endtask

  function automatic logic [APB_ADDR_W-1:0] random_register();
    int choice;
    choice = $urandom_range(9);
    unique case (choice)
      0: return ADDR_ECC_LOG;
      1: return ADDR_IRQ_STATUS;
      2: return ADDR_IRQ_ENABLE;
      3: return ADDR_ID;
      4, 5: return ecc_count_addr(int'($urandom_range(1)));
      default: return job_count_addr($urandom_range(JOB_COUNTERS - 1));
    endcase
  endfunction

  task automatic random_access();
    logic [APB_ADDR_W-1:0] address;
    address = random_register() | APB_ADDR_W'($urandom_range(3));
    if ($urandom_range(1) == 1) begin
      apb_check(address);
    end else begin
      apb_access(1'b1, address, $urandom, APB_STRB_W'($urandom));
    end
    repeat ($urandom_range(3)) @(negedge clk);
  endtask

  task automatic random_traffic(input int cycles);
    longint stop_cycle;
    stop_cycle = cycle + longint'(cycles);
    traffic_on = 1'b1;
    fork
      random_events();
      begin
        while (cycle < stop_cycle) random_access();
        traffic_on = 1'b0;
      end
    join
  endtask

  task automatic check_all();
    apb_check(ADDR_ECC_LOG);
    apb_check(ADDR_IRQ_STATUS);
    apb_check(ADDR_IRQ_ENABLE);
    for (int counter = 0; counter < 2; counter++) apb_check(ecc_count_addr(counter));
    for (int counter = 0; counter < JOB_COUNTERS; counter++) apb_check(job_count_addr(counter));
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // rst_n rises on a falling edge with the setup phase of a read of ID, so
  // the first edge after reset samples it.
  task automatic reset_then_read(input int cycles, input logic under_traffic);
    logic [APB_DATA_W-1:0] seen;
    traffic_on = under_traffic;
    fork
      if (under_traffic) random_events();
      begin
        @(negedge clk);
        rst_n = 1'b0;
        repeat (cycles) @(negedge clk);
        rst_n = 1'b1;
        apb_read(ADDR_ID, seen);
        check_value("ID in the first cycle after reset", seen, ID_VALUE);
        apb_write(ADDR_IRQ_ENABLE, '1);
        traffic_on = 1'b0;
      end
    join
    check_all();
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;

    errors          = 0;
    races           = 0;
    reads_checked   = 0;
    reads_in_motion = 0;
    model_known     = 1'b0;
    traffic_on      = 1'b0;
    for (int target = 0; target < 4; target++) covered[target] = '0;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    events_idle();

    // First access after the first reset
    reset_then_read(4, 1'b0);

    // Clearing writes against events
    race_sweep(RACE_LOG, 0);
    for (int counter = 0; counter < 2; counter++) race_sweep(RACE_ECC_COUNT, counter);
    for (int counter = 0; counter < JOB_COUNTERS; counter++) race_sweep(RACE_JOB_COUNT, counter);
    for (int bit_index = 0; bit_index < IRQ_W; bit_index++) race_sweep(RACE_IRQ, bit_index);

    // Generator and pattern events in one cycle
    same_cycle(1'b1, 1'b0, 4'b0100, 4'b0100);
    same_cycle(1'b1, 1'b1, 4'b1011, 4'b0000);
    same_cycle(1'b1, 1'b0, 4'b1111, 4'b0000);
    same_cycle(1'b1, 1'b1, 4'b0000, 4'b0000);
    same_cycle(1'b0, 1'b0, 4'b0110, 4'b0010);
    same_cycle(1'b1, 1'b0, 4'b0001, 4'b0001);
    for (int trial = 0; trial < 40; trial++) begin
      same_cycle(1'($urandom_range(1)), 1'($urandom_range(1)), LANES'($urandom), LANES'($urandom));
    end

    // Wrap and saturation
    for (int counter = 0; counter < JOB_COUNTERS; counter++) wrap_job_count(counter);
    for (int counter = 0; counter < 2; counter++) saturate_ecc_count(counter);

    // Random traffic, then a reset in its midst
    random_traffic(RANDOM_CYCLES);
    check_all();
    reset_then_read(2, 1'b1);
    random_traffic(RANDOM_CYCLES / 10);
    check_all();

    for (int target = 0; target < 4; target++) begin
      race_e kind;
      kind = race_e'(target);
      for (int offset = OFFSET_NEEDED_MIN; offset <= OFFSET_NEEDED_MAX; offset++) begin
        if (!covered[target][offset-OFFSET_MIN]) begin
          report_error($sformatf("race %s never met a clear at offset %0d", kind.name(), offset));
        end
      end
    end

    repeat (4) @(negedge clk);
    $display("races %0d, reads checked %0d (%0d while the value moved), errors %0d", races,
             reads_checked, reads_in_motion, errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1);
    end
  end

endmodule
