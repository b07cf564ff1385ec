// =============================================================================
// tb_comb_ctrl.sv : self-checking testbench of the combining buffer control
// =============================================================================

module tb_comb_ctrl;
  import hdo_pkg::*;
  import hdo_comb_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and limits
  // ---------------------------------------------------------------------------
  localparam int COUNTERS = 7;
  localparam int RANDOM_CYCLES = 30_000;
  localparam int DRAIN_PERIOD = 2_500;
  localparam int DRAIN_WAIT_MAX = 200;
  localparam int LATENCY_MAX = 8;
  localparam int ERROR_PRINT_MAX = 20;
  localparam longint WATCHDOG_CYCLES = 400_000;

  // Register map
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_RELEASE = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_QTHRESH0 = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_QTHRESH1 = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_QLEVEL0 = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_QLEVEL1 = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARITY_LOG = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_PACKETS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_ENTRY0 = 12'h080;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4844_4310;
  localparam logic [APB_DATA_W-1:0] LOG_CLEAR = 32'h8000_0000;
  localparam logic [APB_DATA_W-1:0] RELEASE_ALL = 32'h0000_0100;

  // Table reset values as the registers show them
  localparam logic [APB_DATA_W-1:0] QTHRESH0_RESET = 32'h0F0B_0704;
  localparam logic [APB_DATA_W-1:0] QTHRESH1_RESET = 32'h002B_1D15;
  localparam logic [APB_DATA_W-1:0] QLEVEL0_RESET = 32'h0C08_0501;
  localparam logic [APB_DATA_W-1:0] QLEVEL1_RESET = 32'h3221_1911;

  // Events, in the address order of their counters
  typedef enum int {
    EV_PACKET   = 0,
    EV_COMBINED = 1,
    EV_PARITY   = 2,
    EV_FRAME    = 3,
    EV_MISMATCH = 4,
    EV_NO_COPY  = 5,
    EV_PASSED   = 6
  } event_e;

  // What a clearing write meets
  typedef enum logic [1:0] {
    RACE_LOG,
    RACE_COUNT,
    RACE_IRQ
  } race_e;

  // How a release meets the packets of its process
  localparam int MEET_IDLE = 0;
  localparam int MEET_PUSH = 1;
  localparam int MEET_COMMIT = 2;
  localparam int MEET_TWO = 3;
  localparam int MEETINGS = 4;

  // Counter values preloaded just below saturation
  localparam logic [31:0] COUNT_NEAR_FULL = 32'hFFFF_FFFE;

  // A packet as the testbench tracks it
  typedef struct packed {
    comb_job_t  job;
    comb_copy_e copy;
    logic       mark;
  } packet_t;

  typedef struct packed {
    logic              valid;
    logic              half;
    logic [NB_W-1:0]   index;
    logic [PROC_W-1:0] proc;
  } log_t;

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
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic         [APB_ADDR_W-1:0] paddr;
  logic         [APB_DATA_W-1:0] pwdata;
  logic         [APB_STRB_W-1:0] pstrb;
  logic         [           2:0] pprot;
  logic         [APB_DATA_W-1:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;
  logic                          token_valid;
  comb_token_t                   token;
  comb_entry_t  [COMB_PROCS-1:0] ctrl_ingest_entry;
  logic         [COMB_PROCS-1:0] ctrl_ingest_busy;
  comb_table_t                   ctrl_merge_table;
  logic         [    HALVES-1:0] parity_fail;
  comb_parity_t                  parity;
  logic                          passed;
  logic                          commit_valid;
  comb_commit_t                  commit;

  hdo_comb_ctrl dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .rst_n_ram                 (rst_n),
      .psel                      (psel),
      .penable                   (penable),
      .pwrite                    (pwrite),
      .paddr                     (paddr),
      .pwdata                    (pwdata),
      .pstrb                     (pstrb),
      .pprot                     (pprot),
      .prdata                    (prdata),
      .pready                    (pready),
      .pslverr                   (pslverr),
      .irq                       (irq),
      .ingest_all_token_valid_s0 (token_valid),
      .ingest_all_token_s0       (token),
      .ctrl_ingest_entry         (ctrl_ingest_entry),
      .ctrl_ingest_busy          (ctrl_ingest_busy),
      .ctrl_merge_table          (ctrl_merge_table),
      .merge_ctrl_parity_fail_s2 (parity_fail),
      .merge_ctrl_parity_s2      (parity),
      .merge_ctrl_passed_s3      (passed),
      .merge_ctrl_commit_valid_s4(commit_valid),
      .merge_ctrl_commit_s4      (commit)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // The model holds what the registers show in the current cycle and steps at
  // every rising edge. A clearing write acts on what the register shows, an
  // event of the edge is applied after it, and a counter adds the events of
  // the previous edge.
  comb_entry_t                   model_entry       [COMB_PROCS];
  packet_t                       model_queue       [         $];
  longint                        model_ready       [         $];
  logic        [    LEVEL_W-1:0] model_table_field [        16];
  logic        [COMB_EVENTS-1:0] model_irq_status;
  logic        [COMB_EVENTS-1:0] model_irq_enable;
  log_t                          model_log;
  logic        [           31:0] model_count       [  COUNTERS];
  int                            model_seen        [  COUNTERS];
  logic                          model_known;
  longint                        token_ready_cycle;
  int                            meetings          [  MEETINGS];

  function automatic void model_reset();
    for (int proc = 0; proc < COMB_PROCS; proc++) model_entry[proc] = '0;
    model_queue.delete();
    model_ready.delete();
    for (int field = 0; field < 4; field++) begin
      model_table_field[field]    = LEVEL_W'(QTHRESH0_RESET >> (8 * field));
      model_table_field[4+field]  = LEVEL_W'(QTHRESH1_RESET >> (8 * field));
      model_table_field[8+field]  = LEVEL_W'(QLEVEL0_RESET >> (8 * field));
      model_table_field[12+field] = LEVEL_W'(QLEVEL1_RESET >> (8 * field));
    end
    model_irq_status = '0;
    model_irq_enable = '0;
    model_log        = '0;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      model_count[counter] = '0;
      model_seen[counter]  = 0;
    end
  endfunction

  function automatic logic model_idle();
    logic idle;
    idle = model_queue.size() == 0;
    for (int proc = 0; proc < COMB_PROCS; proc++) idle = idle && !model_entry[proc].valid;
    return idle;
  endfunction

  function automatic logic model_busy(input int proc);
    foreach (model_queue[index]) begin
      if (int'(model_queue[index].job.proc) == proc) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int model_valid_count();
    int total;
    total = 0;
    for (int proc = 0; proc < COMB_PROCS; proc++) total += int'(model_entry[proc].valid);
    return total;
  endfunction

  // Table bytes: T1 to T7 in bytes 0 to 6, R0 to R7 in bytes 8 to 15
  function automatic comb_table_t model_table();
    comb_table_t value;
    for (int field = 0; field < THRESHOLDS; field++) begin
      value.threshold[field] = model_table_field[field];
    end
    for (int field = 0; field < LEVELS; field++) begin
      value.level[field] = model_table_field[8+field];
    end
    return value;
  endfunction

  function automatic logic [APB_DATA_W-1:0] table_word(input int register);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (4 * register + byte_index != 7) begin
        word[8*byte_index+:LEVEL_W] = model_table_field[4*register+byte_index];
      end
    end
    return word;
  endfunction

  function automatic logic [APB_DATA_W-1:0] entry_word(input comb_entry_t entry);
    return {12'd0, entry.copies, 3'd0, entry.nb_m1, 7'd0, entry.valid};
  endfunction

  function automatic logic [APB_DATA_W-1:0] log_word(input log_t entry);
    return {entry.valid, 14'd0, entry.half, 3'd0, entry.index, 4'd0, entry.proc};
  endfunction

  function automatic logic [APB_ADDR_W-1:0] count_addr(input int counter);
    return ADDR_PACKETS + APB_ADDR_W'(4 * counter);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] entry_addr(input int proc);
    return ADDR_ENTRY0 + APB_ADDR_W'(4 * proc);
  endfunction

  function automatic logic mapped(input logic [APB_ADDR_W-1:0] address);
    logic [APB_ADDR_W-1:0] word_address;
    word_address = address & ~APB_ADDR_W'(3);
    if (word_address == ADDR_ID || word_address == ADDR_STATUS || word_address == ADDR_RELEASE) begin
      return 1'b1;
    end
    if (word_address >= ADDR_QTHRESH0 && word_address <= ADDR_IRQ_ENABLE) return 1'b1;
    if (word_address == ADDR_PARITY_LOG) return 1'b1;
    if (word_address >= count_addr(0) && word_address <= count_addr(COUNTERS - 1)) return 1'b1;
    return word_address >= entry_addr(0) && word_address <= entry_addr(COMB_PROCS - 1);
  endfunction

  function automatic logic table_register(input logic [APB_ADDR_W-1:0] address);
    logic [APB_ADDR_W-1:0] word_address;
    word_address = address & ~APB_ADDR_W'(3);
    return word_address >= ADDR_QTHRESH0 && word_address <= ADDR_QLEVEL1;
  endfunction

  function automatic logic [APB_DATA_W-1:0] model_read(input logic [APB_ADDR_W-1:0] address);
    logic [APB_ADDR_W-1:0] word_address;
    word_address = address & ~APB_ADDR_W'(3);
    if (word_address == ADDR_ID) return ID_VALUE;
    if (word_address == ADDR_STATUS) begin
      return {19'd0, 5'(model_valid_count()), 4'd0, 4'(model_queue.size())};
    end
    if (table_register(word_address))
      return table_word((int'(word_address) - int'(ADDR_QTHRESH0)) / 4);
    if (word_address == ADDR_IRQ_STATUS) return APB_DATA_W'(model_irq_status);
    if (word_address == ADDR_IRQ_ENABLE) return APB_DATA_W'(model_irq_enable);
    if (word_address == ADDR_PARITY_LOG) return log_word(model_log);
    for (int counter = 0; counter < COUNTERS; counter++) begin
      if (word_address == count_addr(counter)) return model_count[counter];
    end
    for (int proc = 0; proc < COMB_PROCS; proc++) begin
      if (word_address == entry_addr(proc)) return entry_word(model_entry[proc]);
    end
    return '0;
  endfunction

  // Entry decision of a COMBINE or FINAL at admission
  function automatic comb_copy_e decide(input comb_op_e op, input logic [PROC_W-1:0] proc,
                                        input logic [NB_W-1:0] nb_m1);
    if (op == OP_PASS || op == OP_STORE) return COPY_NONE;
    if (!model_entry[proc].valid) return COPY_MISSING;
    if (model_entry[proc].nb_m1 != nb_m1) return COPY_MISMATCH;
    return COPY_USED;
  endfunction

  // Entry after the commit of a packet
  function automatic comb_entry_t committed(input comb_op_e op, input logic [NB_W-1:0] nb_m1,
                                            input comb_copy_e copy, input logic mark,
                                            input logic frame_error, input comb_entry_t entry);
    comb_entry_t result;
    result = entry;
    if (mark) return '0;
    unique case (op)
      OP_PASS:  result = entry;
      OP_STORE: result = '{valid: 1'b1, nb_m1: nb_m1, copies: 4'd1};
      OP_COMBINE: begin
        result.valid = 1'b1;
        result.nb_m1 = nb_m1;
        if (copy != COPY_USED) result.copies = 4'd1;
        else if (entry.copies < 4'(COMB_COPIES_MAX)) result.copies = entry.copies + 4'd1;
        else result.copies = entry.copies;
      end
      default:  result = '0;
    endcase
    if (frame_error && op != OP_PASS) result = '0;
    return result;
  endfunction

  function automatic void model_edge();
    logic                   write_done;
    logic [ APB_ADDR_W-1:0] address;
    logic                   idle_before;
    logic [ COMB_PROCS-1:0] released;
    logic                   push;
    int                     seen_now       [  COUNTERS];
    int                     queued_before  [COMB_PROCS];
    logic [COMB_EVENTS-1:0] irq_set;
    logic [ COMB_PROCS-1:0] committed_proc;

    write_done  = psel && penable && pready && pwrite;
    address     = {paddr[APB_ADDR_W-1:2], 2'b00};
    idle_before = model_idle();
    released    = '0;
    for (int proc = 0; proc < COMB_PROCS; proc++) begin
      queued_before[proc] = 0;
      foreach (model_queue[index]) begin
        if (int'(model_queue[index].job.proc) == proc) queued_before[proc]++;
      end
    end

    // Writes
    if (write_done) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (address == count_addr(counter) && pstrb != '0) model_count[counter] = '0;
      end
      if (address == ADDR_PARITY_LOG && pstrb[3] && pwdata[31]) model_log.valid = 1'b0;
      if (address == ADDR_IRQ_STATUS && pstrb[0]) begin
        model_irq_status = model_irq_status & ~pwdata[COMB_EVENTS-1:0];
      end
      if (address == ADDR_IRQ_ENABLE && pstrb[0]) model_irq_enable = pwdata[COMB_EVENTS-1:0];
      if (table_register(address) && idle_before) begin
        for (int byte_index = 0; byte_index < 4; byte_index++) begin
          if (pstrb[byte_index]) begin
            model_table_field[int'(address) - int'(ADDR_QTHRESH0) + byte_index] =
                pwdata[8*byte_index+:LEVEL_W];
          end
        end
        model_table_field[7] = '0;
      end
      if (address == ADDR_RELEASE && pstrb[0]) begin
        if (pstrb[1] && pwdata[8]) released = '1;
        else released[pwdata[PROC_W-1:0]] = 1'b1;
      end
    end

    // Counters show the events of the previous edge
    for (int counter = 0; counter < COUNTERS; counter++) begin
      longint sum;
      sum = longint'(model_count[counter]) + longint'(model_seen[counter]);
      model_count[counter] = (sum > 64'hFFFF_FFFF) ? '1 : 32'(sum);
      seen_now[counter] = 0;
    end
    irq_set = '0;

    // Commit, which counts as earlier than a release of the same edge
    committed_proc = '0;
    if (commit_valid) begin
      packet_t head;
      if (model_queue.size() == 0) begin
        report_error("commit with no packet in flight");
      end else begin
        head = model_queue.pop_front();
        void'(model_ready.pop_front());
        if (head.job != commit.job || head.copy != commit.copy) begin
          report_error("testbench commit differs from the oldest packet");
        end
        committed_proc[head.job.proc] = 1'b1;
        model_entry[head.job.proc] = committed(
            head.job.op,
            head.job.nb_m1,
            head.copy,
            head.mark,
            commit.frame_error,
            model_entry[head.job.proc]
        );
        seen_now[EV_PACKET] = 1;
        seen_now[EV_COMBINED] = int'(head.copy == COPY_USED);
        seen_now[EV_FRAME] = int'(commit.frame_error);
        seen_now[EV_MISMATCH] = int'(head.copy == COPY_MISMATCH);
        seen_now[EV_NO_COPY] = int'(head.copy == COPY_MISSING);
      end
    end

    // Admission
    push = token_valid && token.first;
    if (push) begin
      packet_t packet;
      if (model_queue.size() >= COMB_QUEUE_DEPTH) report_error("testbench pushed a full queue");
      packet.job  = token.job;
      packet.copy = token.copy;
      packet.mark = released[token.job.proc];
      model_queue.push_back(packet);
      model_ready.push_back(token_ready_cycle);
    end

    // Release of the youngest packet of each process named, or of the entry
    for (int proc = 0; proc < COMB_PROCS; proc++) begin
      if (released[proc]) begin
        int   youngest;
        logic pushed;
        pushed   = push && int'(token.job.proc) == proc;
        youngest = -1;
        foreach (model_queue[index]) begin
          if (int'(model_queue[index].job.proc) == proc) youngest = index;
        end
        if (pushed) meetings[MEET_PUSH]++;
        if (committed_proc[proc]) meetings[MEET_COMMIT]++;
        if (queued_before[proc] >= 2) meetings[MEET_TWO]++;
        if (youngest < 0) begin
          model_entry[proc] = '0;
          if (!committed_proc[proc]) meetings[MEET_IDLE]++;
        end else if (!pushed) begin
          model_queue[youngest].mark = 1'b1;
        end
      end
    end

    // Events
    seen_now[EV_PARITY] = int'(parity_fail[0]) + int'(parity_fail[1]);
    seen_now[EV_PASSED] = int'(passed);
    if (parity_fail != '0 && !model_log.valid) begin
      model_log = '{valid: 1'b1, half: !parity_fail[0], index: parity.index, proc: parity.proc};
    end
    irq_set[EVENT_PARITY]   = parity_fail != '0;
    irq_set[EVENT_FRAME]    = seen_now[EV_FRAME] != 0;
    irq_set[EVENT_MISMATCH] = seen_now[EV_MISMATCH] != 0;
    irq_set[EVENT_NO_COPY]  = seen_now[EV_NO_COPY] != 0;
    model_irq_status        = model_irq_status | irq_set;
    model_seen              = seen_now;
  endfunction

  // Outputs are compared at every edge, before the model steps, because both
  // still hold the values of the cycle that ends
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      model_known = 1'b1;
    end else if (model_known) begin
      for (int proc = 0; proc < COMB_PROCS; proc++) begin
        if (ctrl_ingest_entry[proc] !== model_entry[proc]) begin
          report_error(
              $sformatf(
              "entry %0d is %h, expected %h", proc, ctrl_ingest_entry[proc], model_entry[proc]));
        end
        if (ctrl_ingest_busy[proc] !== model_busy(proc)) begin
          report_error($sformatf(
                       "busy %0d is %b, expected %b", proc, ctrl_ingest_busy[proc], model_busy(proc)
                       ));
        end
      end
      if (ctrl_merge_table !== model_table()) begin
        report_error($sformatf("table is %h, expected %h", ctrl_merge_table, model_table()));
      end
      if (irq !== |(model_irq_status & model_irq_enable)) begin
        report_error($sformatf("irq %b, expected %b", irq, |(model_irq_status & model_irq_enable)));
      end
      model_edge();
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int reads_checked;
  int reads_in_motion;
  int table_refused;
  int table_accepted;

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
  // Tasks start and end on a falling edge. Every transfer must complete in its
  // first access cycle. A read may return what the register shows in either
  // cycle of its transfer.
  logic [APB_DATA_W-1:0] read_data;
  logic                  read_error;

  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] address,
                            input logic [APB_DATA_W-1:0] data, input logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] shown          [2];
    logic                  error_expected;
    psel     = 1'b1;
    penable  = 1'b0;
    pwrite   = write;
    paddr    = address;
    pwdata   = data;
    pstrb    = write ? strobe : '0;
    shown[0] = model_read(address);
    @(negedge clk);
    penable  = 1'b1;
    shown[1] = model_read(address);
    if (pready !== 1'b1) begin
      $display("ERROR cycle %0d: no PREADY in the access cycle of %h", cycle, address);
      $display("FAIL");
      $fatal(1);
    end
    error_expected = !mapped(address) || (write && table_register(address) && !model_idle());
    read_data      = prdata;
    read_error     = pslverr;
    if (pslverr !== error_expected) begin
      report_error($sformatf(
                   "PSLVERR %b on %s of %h, expected %b",
                   pslverr,
                   write ? "write" : "read",
                   address,
                   error_expected
                   ));
    end
    if (write && table_register(address) && mapped(address)) begin
      if (error_expected) table_refused++;
      else table_accepted++;
    end
    if (!write) begin
      reads_checked++;
      if (shown[0] != shown[1]) reads_in_motion++;
      if (read_data !== shown[0] && read_data !== shown[1]) begin
        report_error($sformatf("read of %h gave %h, expected %h", address, read_data, shown[1]));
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

  task automatic apb_check(input logic [APB_ADDR_W-1:0] address);
    apb_access(1'b0, address, '0, '0);
  endtask

  // Start a write now and give the edge that ends its access cycle
  task automatic apb_write_timed(input logic [APB_ADDR_W-1:0] address,
                                 input logic [APB_DATA_W-1:0] data, output longint done_edge);
    done_edge = cycle + 2;
    apb_write(address, data);
  endtask

  // ---------------------------------------------------------------------------
  // Ingest and merge side
  // ---------------------------------------------------------------------------
  function automatic void events_idle();
    token_valid       = 1'b0;
    token             = comb_token_t'({$urandom, $urandom, $urandom, $urandom});
    token.first       = 1'b0;
    commit_valid      = 1'b0;
    commit            = comb_commit_t'($urandom);
    parity_fail       = '0;
    parity            = comb_parity_t'($urandom);
    passed            = 1'b0;
    token_ready_cycle = 0;
  endfunction

  // Present the events set up by the caller for one cycle
  task automatic events_pulse();
    @(negedge clk);
    events_idle();
  endtask

  // Admission of the first token of a packet, with the entry decision that
  // ingest takes from the entry shown in the cycle
  function automatic void push_set(input comb_job_t job, input int latency);
    token_valid       = 1'b1;
    token.beat        = 1'b1;
    token.first       = 1'b1;
    token.job         = job;
    token.copy        = decide(job.op, job.proc, job.nb_m1);
    token_ready_cycle = cycle + longint'(latency);
  endfunction

  function automatic void commit_set(input logic frame_error);
    commit_valid       = 1'b1;
    commit.job         = model_queue[0].job;
    commit.copy        = model_queue[0].copy;
    commit.frame_error = frame_error;
  endfunction

  function automatic comb_job_t job_of(input logic [PROC_W-1:0] proc, input comb_op_e op,
                                       input logic [NB_W-1:0] nb_m1);
    comb_job_t job;
    job.proc  = proc;
    job.op    = op;
    job.nb_m1 = nb_m1;
    job.shift = SHIFT_W'($urandom);
    return job;
  endfunction

  task automatic push_packet(input int proc, input comb_op_e op, input int nb_m1);
    if ((op == OP_COMBINE || op == OP_FINAL) && model_busy(proc)) begin
      report_error("testbench broke the interlock");
    end
    if (nb_m1 >= COMB_BEATS_MAX) report_error("testbench packet longer than an entry");
    push_set(job_of(PROC_W'(proc), op, NB_W'(nb_m1)), 1);
    events_pulse();
  endtask

  task automatic commit_packet(input logic frame_error);
    commit_set(frame_error);
    events_pulse();
  endtask

  // A packet from admission to commit
  task automatic run_packet(input int proc, input comb_op_e op, input int nb_m1,
                            input logic frame_error);
    push_packet(proc, op, nb_m1);
    commit_packet(frame_error);
  endtask

  // Writes whose access cycle meets a commit of the oldest packet, or the
  // admission of a packet
  task automatic write_with_commit(input logic [APB_ADDR_W-1:0] address,
                                   input logic [APB_DATA_W-1:0] data);
    fork
      apb_write(address, data);
      begin
        @(negedge clk);
        commit_set(1'b0);
        events_pulse();
      end
    join
  endtask

  task automatic write_with_push(input logic [APB_ADDR_W-1:0] address,
                                 input logic [APB_DATA_W-1:0] data, input comb_job_t job);
    fork
      apb_write(address, data);
      begin
        @(negedge clk);
        push_set(job, 1);
        events_pulse();
      end
    join
  endtask

  task automatic settle();
    repeat (3) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Events for the counters, the log and the interrupt
  // ---------------------------------------------------------------------------
  localparam int EVENT_PROC = 5;
  localparam int EVENT_NB_M1 = 2;

  // Bring the entry and queue to a state in which the next commit raises the
  // event, then leave the packet queued
  task automatic event_prepare(input event_e kind);
    unique case (kind)
      EV_PACKET, EV_FRAME: push_packet(EVENT_PROC, OP_PASS, EVENT_NB_M1);
      EV_COMBINED, EV_MISMATCH: begin
        run_packet(EVENT_PROC, OP_STORE, EVENT_NB_M1, 1'b0);
        push_packet(EVENT_PROC, OP_COMBINE, (kind == EV_COMBINED) ? EVENT_NB_M1 : EVENT_NB_M1 + 1);
      end
      EV_NO_COPY: begin
        run_packet(EVENT_PROC, OP_FINAL, EVENT_NB_M1, 1'b0);
        push_packet(EVENT_PROC, OP_FINAL, EVENT_NB_M1);
      end
      default: ;
    endcase
  endtask

  function automatic void event_set(input event_e kind);
    unique case (kind)
      EV_PARITY: begin
        parity_fail = 2'b01;
        parity      = comb_parity_t'($urandom);
      end
      EV_PASSED: passed = 1'b1;
      default:   commit_set(kind == EV_FRAME);
    endcase
  endfunction

  task automatic event_once(input event_e kind);
    event_prepare(kind);
    event_set(kind);
    events_pulse();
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
  localparam int WRITE_DELAY = 4;

  logic [OFFSETS-1:0] covered[3];
  int                 races;

  // The log and an IRQ_STATUS bit keep an event from offset 0, a counter from
  // offset -1, because it shows the event a cycle later
  function automatic logic survives(input race_e target, input int offset);
    return (target == RACE_COUNT) ? offset >= -1 : offset >= 0;
  endfunction

  task automatic race(input race_e target, input event_e kind, input int event_delay);
    logic   [APB_ADDR_W-1:0] address;
    logic   [APB_DATA_W-1:0] clear_data;
    logic   [APB_DATA_W-1:0] mask;
    logic   [APB_DATA_W-1:0] seen;
    longint                  event_edge;
    longint                  write_edge;
    int                      bit_index;
    int                      offset;

    bit_index = (kind == EV_PARITY) ? EVENT_PARITY : (kind == EV_FRAME) ? EVENT_FRAME :
                (kind == EV_MISMATCH) ? EVENT_MISMATCH : EVENT_NO_COPY;
    unique case (target)
      RACE_LOG: begin
        address    = ADDR_PARITY_LOG;
        clear_data = LOG_CLEAR;
        mask       = LOG_CLEAR;
      end
      RACE_COUNT: begin
        address    = count_addr(int'(kind));
        clear_data = '0;
        mask       = '1;
      end
      default: begin
        address    = ADDR_IRQ_STATUS;
        clear_data = APB_DATA_W'(1) << bit_index;
        mask       = clear_data;
      end
    endcase

    // Earlier events to clear, then the packet whose commit meets the write
    for (int count = 0; count < 3; count++) event_once(kind);
    event_prepare(kind);
    settle();

    fork
      begin
        repeat (WRITE_DELAY) @(negedge clk);
        apb_write_timed(address, clear_data, write_edge);
      end
      begin
        repeat (event_delay) @(negedge clk);
        event_set(kind);
        event_edge = cycle + 1;
        events_pulse();
      end
    join
    settle();

    offset = int'(event_edge - write_edge);
    if (offset >= OFFSET_MIN && offset <= OFFSET_MAX) begin
      covered[int'(target)][offset-OFFSET_MIN] = 1'b1;
    end
    races++;

    apb_read(address, seen);
    check_value($sformatf("race %s %s at offset %0d", target.name(), kind.name(), offset),
                seen & mask, survives(target, offset) ? (target == RACE_COUNT ? 32'd1 : mask) : '0);
  endtask

  task automatic race_sweep(input race_e target, input event_e kind);
    for (int event_delay = 0; event_delay <= 2 * WRITE_DELAY; event_delay++) begin
      race(target, kind, event_delay);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Releases
  // ---------------------------------------------------------------------------
  // Each case checks the entry by hand as well as against the model.
  localparam int RELEASE_PROC = 9;

  task automatic release_write(input int proc);
    apb_write(ADDR_RELEASE, APB_DATA_W'(proc));
  endtask

  task automatic expect_entry(input string what, input int proc,
                              input logic [APB_DATA_W-1:0] expected);
    logic [APB_DATA_W-1:0] seen;
    apb_read(entry_addr(proc), seen);
    check_value($sformatf("ENTRY%0d %s", proc, what), seen, expected);
  endtask

  task automatic release_cases();
    localparam logic [APB_DATA_W-1:0] STORED_3 = 32'h0001_0301;
    localparam logic [APB_DATA_W-1:0] STORED_4 = 32'h0001_0401;

    // Nothing in flight: the entry is invalid after the access cycle
    run_packet(RELEASE_PROC, OP_STORE, 3, 1'b0);
    settle();
    expect_entry("stored", RELEASE_PROC, STORED_3);
    release_write(RELEASE_PROC);
    expect_entry("released while idle", RELEASE_PROC, '0);

    // Admission of a packet of the process in the access cycle: its commit
    // leaves the entry invalid
    run_packet(RELEASE_PROC, OP_STORE, 3, 1'b0);
    write_with_push(ADDR_RELEASE, APB_DATA_W'(RELEASE_PROC), job_of(
                    PROC_W'(RELEASE_PROC), OP_STORE, NB_W'(4)));
    expect_entry("before the released commit", RELEASE_PROC, STORED_3);
    commit_packet(1'b0);
    settle();
    expect_entry("after the released commit", RELEASE_PROC, '0);

    // Commit of the only packet of the process in the access cycle: the
    // commit counts as earlier, so the entry ends invalid
    push_packet(RELEASE_PROC, OP_STORE, 4);
    write_with_commit(ADDR_RELEASE, APB_DATA_W'(RELEASE_PROC));
    settle();
    expect_entry("after a commit in the access cycle", RELEASE_PROC, '0);

    // Commit of the older of two packets in the access cycle: the younger
    // takes the release
    push_packet(RELEASE_PROC, OP_STORE, 3);
    push_packet(RELEASE_PROC, OP_STORE, 4);
    write_with_commit(ADDR_RELEASE, APB_DATA_W'(RELEASE_PROC));
    settle();
    expect_entry("after the older commit", RELEASE_PROC, STORED_3);
    commit_packet(1'b0);
    settle();
    expect_entry("after the younger commit", RELEASE_PROC, '0);

    // Two packets queued: the older commits normally, the younger is released
    push_packet(RELEASE_PROC, OP_STORE, 3);
    push_packet(RELEASE_PROC, OP_STORE, 4);
    release_write(RELEASE_PROC);
    commit_packet(1'b0);
    settle();
    expect_entry("older of two after a release", RELEASE_PROC, STORED_3);
    commit_packet(1'b0);
    settle();
    expect_entry("younger of two after a release", RELEASE_PROC, '0);

    // A packet admitted after the access cycle commits normally
    release_write(RELEASE_PROC);
    run_packet(RELEASE_PROC, OP_STORE, 4, 1'b0);
    settle();
    expect_entry("stored after a release", RELEASE_PROC, STORED_4);

    // A write with PSTRB[0] clear does nothing, and ALL needs PSTRB[1]
    apb_access(1'b1, ADDR_RELEASE, APB_DATA_W'(RELEASE_PROC), 4'b1110);
    expect_entry("after a release without PSTRB[0]", RELEASE_PROC, STORED_4);
    run_packet(RELEASE_PROC + 1, OP_STORE, 4, 1'b0);
    apb_access(1'b1, ADDR_RELEASE, RELEASE_ALL | APB_DATA_W'(RELEASE_PROC), 4'b0001);
    expect_entry("named by a release without PSTRB[1]", RELEASE_PROC, '0);
    expect_entry("not named by a release without PSTRB[1]", RELEASE_PROC + 1, STORED_4);

    // ALL with a packet in flight for one process and an entry for another
    run_packet(RELEASE_PROC, OP_STORE, 3, 1'b0);
    push_packet(RELEASE_PROC, OP_COMBINE, 3);
    apb_write(ADDR_RELEASE, RELEASE_ALL);
    expect_entry("in flight at a release of all", RELEASE_PROC, STORED_3);
    expect_entry("idle at a release of all", RELEASE_PROC + 1, '0);
    commit_packet(1'b0);
    settle();
    expect_entry("committed after a release of all", RELEASE_PROC, '0);
  endtask

  // ---------------------------------------------------------------------------
  // Quantizer table
  // ---------------------------------------------------------------------------
  task automatic table_cases();
    logic [APB_DATA_W-1:0] seen;

    // Reset values, then byte writes while idle
    apb_write(ADDR_RELEASE, RELEASE_ALL);
    apb_read(ADDR_QTHRESH0, seen);
    check_value("QTHRESH0 at reset", seen, QTHRESH0_RESET);
    apb_read(ADDR_QTHRESH1, seen);
    check_value("QTHRESH1 at reset", seen, QTHRESH1_RESET);
    apb_read(ADDR_QLEVEL0, seen);
    check_value("QLEVEL0 at reset", seen, QLEVEL0_RESET);
    apb_read(ADDR_QLEVEL1, seen);
    check_value("QLEVEL1 at reset", seen, QLEVEL1_RESET);
    apb_access(1'b1, ADDR_QTHRESH1, 32'hFFFF_FFFF, 4'b1010);
    apb_read(ADDR_QTHRESH1, seen);
    check_value("QTHRESH1 after a byte write", seen,
                (QTHRESH1_RESET & 32'h00FF_00FF) | 32'h0000_7F00);
    apb_access(1'b1, ADDR_QLEVEL0, 32'h8584_8382, 4'b1111);
    apb_read(ADDR_QLEVEL0, seen);
    check_value("QLEVEL0 after a write", seen, 32'h0504_0302);

    // Refused while an entry is valid
    run_packet(3, OP_STORE, 1, 1'b0);
    settle();
    apb_write(ADDR_QLEVEL0, 32'h1111_1111);
    check_value("PSLVERR of a table write with an entry valid", 32'(read_error), 32'd1);
    apb_read(ADDR_QLEVEL0, seen);
    check_value("QLEVEL0 after a refused write", seen, 32'h0504_0302);

    // Refused while a packet waits for its next beat, and when its commit
    // falls in the access cycle
    apb_write(ADDR_RELEASE, RELEASE_ALL);
    push_packet(4, OP_PASS, 7);
    repeat (5) @(negedge clk);
    apb_write(ADDR_QLEVEL0, 32'h2222_2222);
    check_value("PSLVERR of a table write with a packet in flight", 32'(read_error), 32'd1);
    write_with_commit(ADDR_QLEVEL0, 32'h3333_3333);
    check_value("PSLVERR of a table write meeting a commit", 32'(read_error), 32'd1);
    apb_read(ADDR_QLEVEL0, seen);
    check_value("QLEVEL0 after refused writes", seen, 32'h0504_0302);

    // Accepted with an admission in the access cycle
    write_with_push(ADDR_QLEVEL0, 32'h4444_4444, job_of(4'd4, OP_STORE, 5'd0));
    check_value("PSLVERR of a table write meeting an admission", 32'(read_error), 32'd0);
    apb_read(ADDR_QLEVEL0, seen);
    check_value("QLEVEL0 after a write meeting an admission", seen, 32'h4444_4444);
    commit_packet(1'b0);
    apb_write(ADDR_RELEASE, 32'd4);

    // Back to the reset values
    apb_write(ADDR_QTHRESH0, QTHRESH0_RESET);
    apb_write(ADDR_QTHRESH1, QTHRESH1_RESET);
    apb_write(ADDR_QLEVEL0, QLEVEL0_RESET);
    apb_write(ADDR_QLEVEL1, QLEVEL1_RESET);
  endtask

  // ---------------------------------------------------------------------------
  // Register access rules
  // ---------------------------------------------------------------------------
  task automatic access_cases();
    logic [APB_DATA_W-1:0] seen;
    logic [APB_ADDR_W-1:0] unmapped[6];
    unmapped = '{12'h00C, 12'h028, 12'h034, 12'h05C, 12'h07C, 12'h0C0};

    foreach (unmapped[index]) begin
      apb_read(unmapped[index], seen);
      check_value($sformatf("unmapped read of %h", unmapped[index]), seen, '0);
      apb_write(unmapped[index], '1);
    end

    // Read-only registers ignore writes, byte offsets are ignored
    apb_write(ADDR_ID, '0);
    apb_read(ADDR_ID | 12'h003, seen);
    check_value("ID after a write", seen, ID_VALUE);
    run_packet(2, OP_STORE, 5, 1'b0);
    apb_write(ADDR_STATUS, '1);
    apb_write(entry_addr(2), '0);
    expect_entry("after a write to it", 2, 32'h0001_0501);
    apb_read(ADDR_RELEASE, seen);
    check_value("RELEASE read", seen, '0);

    // Interrupt enable by byte
    apb_access(1'b1, ADDR_IRQ_ENABLE, 32'hFFFF_FFFF, 4'b1110);
    apb_read(ADDR_IRQ_ENABLE, seen);
    check_value("IRQ_ENABLE without PSTRB[0]", seen, '0);
    apb_write(ADDR_IRQ_ENABLE, 32'hFFFF_FFFF);
    apb_read(ADDR_IRQ_ENABLE, seen);
    check_value("IRQ_ENABLE", seen, 32'h0000_000F);
    apb_write(ADDR_IRQ_ENABLE, '0);
    apb_write(ADDR_RELEASE, 32'd2);
  endtask

  // ---------------------------------------------------------------------------
  // Parity log and copies
  // ---------------------------------------------------------------------------
  // A parity event, then the log as read back
  task automatic parity_then_log(input string what, input logic [HALVES-1:0] halves,
                                 input comb_parity_t failed, input logic [APB_DATA_W-1:0] expected);
    logic [APB_DATA_W-1:0] seen;
    parity_fail = halves;
    parity      = failed;
    events_pulse();
    settle();
    apb_read(ADDR_PARITY_LOG, seen);
    check_value($sformatf("PARITY_LOG %s", what), seen, expected);
  endtask

  task automatic log_cases();
    logic [APB_DATA_W-1:0] seen;

    apb_write(ADDR_PARITY_LOG, LOG_CLEAR);
    parity_then_log("after both halves fail", 2'b11, '{proc: 4'd3, index: 5'd9}, 32'h8000_0903);
    parity_then_log("held over a second event", 2'b10, '{proc: 4'd12, index: 5'd31},
                    32'h8000_0903);

    apb_write(ADDR_PARITY_LOG, 32'h7FFF_FFFF);
    apb_read(ADDR_PARITY_LOG, seen);
    check_value("PARITY_LOG after a write without bit 31", seen, 32'h8000_0903);

    apb_write(ADDR_PARITY_LOG, LOG_CLEAR);
    apb_read(ADDR_PARITY_LOG, seen);
    check_value("PARITY_LOG after a clear", seen, 32'h0000_0903);
    parity_then_log("after a half 1 event", 2'b10, '{proc: 4'd12, index: 5'd31}, 32'h8001_1F0C);
  endtask

  task automatic copies_case();
    run_packet(7, OP_STORE, 4, 1'b0);
    for (int copy = 2; copy <= COMB_COPIES_MAX + 2; copy++) begin
      run_packet(7, OP_COMBINE, 4, 1'b0);
    end
    expect_entry("after repeated COMBINE", 7, 32'h000F_0401);
    run_packet(7, OP_COMBINE, 5, 1'b0);
    expect_entry("after a COMBINE with another NB", 7, 32'h0001_0501);
    run_packet(7, OP_COMBINE, 5, 1'b1);
    expect_entry("after a COMBINE with a frame error", 7, '0);
    run_packet(7, OP_COMBINE, 5, 1'b0);
    expect_entry("after a COMBINE without a copy", 7, 32'h0001_0501);
    run_packet(7, OP_PASS, 9, 1'b1);
    expect_entry("after a PASS with a frame error", 7, 32'h0001_0501);
    run_packet(7, OP_FINAL, 5, 1'b0);
    expect_entry("after a FINAL", 7, '0);
  endtask

  // ---------------------------------------------------------------------------
  // Counter saturation
  // ---------------------------------------------------------------------------
  // A force released in the same time step leaves the value in the flop until
  // the next clock edge. The checker's counter step assertion would see the
  // jump, so assertions are off from a cycle before the deposit to a cycle
  // after it.
  logic [COUNTERS-1:0] preload_request;

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_preload
    always @(posedge preload_request[counter]) begin
      force dut.u_regs.g_count[counter].count = COUNT_NEAR_FULL;
      release dut.u_regs.g_count[counter].count;
    end
  end

  task automatic preload_count(input logic [$clog2(COUNTERS)-1:0] counter);
    $assertoff;
    @(negedge clk);
    preload_request[counter] = 1'b1;
    model_count[counter]     = COUNT_NEAR_FULL;
    #0 preload_request = '0;
    @(negedge clk);
    $asserton;
  endtask

  task automatic saturate_count(input event_e kind);
    logic [APB_DATA_W-1:0] seen;
    event_prepare(kind);
    settle();
    preload_count($clog2(COUNTERS)'(kind));
    event_set(kind);
    if (kind == EV_PARITY) parity_fail = 2'b11;
    events_pulse();
    settle();
    apb_read(count_addr(int'(kind)), seen);
    check_value($sformatf("counter %s from below full", kind.name()), seen, 32'hFFFF_FFFF);
    event_once(kind);
    settle();
    apb_read(count_addr(int'(kind)), seen);
    check_value($sformatf("counter %s when full", kind.name()), seen, 32'hFFFF_FFFF);
    apb_access(1'b1, count_addr(int'(kind)), '0, 4'b0100);
    apb_read(count_addr(int'(kind)), seen);
    check_value($sformatf("counter %s after a clear", kind.name()), seen, '0);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  logic traffic_on;
  logic push_on;

  function automatic comb_job_t random_job();
    comb_job_t              job;
    logic      [PROC_W-1:0] proc;
    proc = ($urandom_range(99) < 70) ? PROC_W'($urandom_range(3)) : PROC_W'($urandom);
    job  = job_of(proc, comb_op_e'($urandom_range(3)), '0);
    if (model_entry[proc].valid && $urandom_range(99) < 70) job.nb_m1 = model_entry[proc].nb_m1;
    else job.nb_m1 = ($urandom_range(1) == 1) ? NB_W'($urandom_range(3)) : NB_W'($urandom);
    return job;
  endfunction

  task automatic random_events();
    while (traffic_on) begin
      if (rst_n) begin
        if (model_queue.size() != 0 && cycle >= model_ready[0] && $urandom_range(99) < 60) begin
          commit_set($urandom_range(99) < 10);
        end
        if (push_on && model_queue.size() < COMB_QUEUE_DEPTH && $urandom_range(99) < 35) begin
          comb_job_t job;
          job = random_job();
          if ((job.op == OP_COMBINE || job.op == OP_FINAL) && model_busy(int'(job.proc))) begin
            job.op = OP_STORE;
          end
          push_set(job, $urandom_range(1, LATENCY_MAX));
        end else if ($urandom_range(99) < 30) begin
          token_valid = 1'b1;
        end
        parity_fail = {$urandom_range(99) < 3, $urandom_range(99) < 3};
        passed      = $urandom_range(99) < 20;
      end
      events_pulse();
    end
  endtask

  function automatic logic [APB_ADDR_W-1:0] random_register();
    int choice;
    choice = $urandom_range(19);
    unique case (choice)
      0, 1: return ADDR_STATUS;
      2: return ADDR_ID;
      3, 4: return ADDR_QTHRESH0 + APB_ADDR_W'(4 * $urandom_range(3));
      5: return ADDR_IRQ_STATUS;
      6: return ADDR_IRQ_ENABLE;
      7: return ADDR_PARITY_LOG;
      8, 9, 10: return count_addr($urandom_range(COUNTERS - 1));
      11, 12: return entry_addr($urandom_range(COMB_PROCS - 1));
      13: return APB_ADDR_W'($urandom_range(12'h0FF));
      default: return ADDR_RELEASE;
    endcase
  endfunction

  task automatic random_access();
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] data;
    address = random_register() | APB_ADDR_W'($urandom_range(3));
    data    = $urandom;
    // Releases mostly name the busy processes
    if ({address[APB_ADDR_W-1:2], 2'b00} == ADDR_RELEASE) begin
      data = {23'd0, $urandom_range(99) < 10, 4'd0, 4'($urandom_range(3))};
    end
    if ($urandom_range(1) == 1) apb_check(address);
    else apb_access(1'b1, address, data, APB_STRB_W'($urandom));
    repeat ($urandom_range(3)) @(negedge clk);
  endtask

  // Stop admissions until nothing is in flight, release every entry and
  // write the table while the block is idle
  task automatic drain_and_write_table();
    int waited;
    push_on = 1'b0;
    waited  = 0;
    while (model_queue.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_WAIT_MAX) begin
        report_error("packets still in flight after the drain");
        break;
      end
    end
    apb_write(ADDR_RELEASE, RELEASE_ALL);
    for (int register = 0; register < 4; register++) begin
      apb_access(1'b1, ADDR_QTHRESH0 + APB_ADDR_W'(4 * register), $urandom, APB_STRB_W'($urandom));
      apb_check(ADDR_QTHRESH0 + APB_ADDR_W'(4 * register));
    end
    push_on = 1'b1;
  endtask

  task automatic random_traffic(input int cycles);
    longint stop_cycle;
    longint drain_cycle;
    stop_cycle  = cycle + longint'(cycles);
    drain_cycle = cycle + longint'(DRAIN_PERIOD);
    traffic_on  = 1'b1;
    push_on     = 1'b1;
    fork
      random_events();
      begin
        while (cycle < stop_cycle) begin
          random_access();
          if (cycle >= drain_cycle) begin
            drain_and_write_table();
            drain_cycle = cycle + longint'(DRAIN_PERIOD);
          end
        end
        push_on = 1'b0;
        while (model_queue.size() != 0) @(negedge clk);
        traffic_on = 1'b0;
      end
    join
  endtask

  task automatic check_all();
    apb_check(ADDR_ID);
    apb_check(ADDR_STATUS);
    apb_check(ADDR_IRQ_STATUS);
    apb_check(ADDR_IRQ_ENABLE);
    apb_check(ADDR_PARITY_LOG);
    for (int register = 0; register < 4; register++) begin
      apb_check(ADDR_QTHRESH0 + APB_ADDR_W'(4 * register));
    end
    for (int counter = 0; counter < COUNTERS; counter++) apb_check(count_addr(counter));
    for (int proc = 0; proc < COMB_PROCS; proc++) apb_check(entry_addr(proc));
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // rst_n rises on a falling edge with the setup phase of a read of ID, so
  // the first edge after reset samples it
  task automatic reset_then_read(input int cycles, input logic under_traffic);
    logic [APB_DATA_W-1:0] seen;
    traffic_on = under_traffic;
    push_on    = under_traffic;
    fork
      if (under_traffic) random_events();
      begin
        @(negedge clk);
        rst_n = 1'b0;
        repeat (cycles) @(negedge clk);
        rst_n = 1'b1;
        apb_read(ADDR_ID, seen);
        check_value("ID in the first cycle after reset", seen, ID_VALUE);
        push_on = 1'b0;
        while (model_queue.size() != 0) @(negedge clk);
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
    table_refused   = 0;
    table_accepted  = 0;
    model_known     = 1'b0;
    traffic_on      = 1'b0;
    push_on         = 1'b0;
    preload_request = '0;
    for (int meeting = 0; meeting < MEETINGS; meeting++) meetings[meeting] = 0;
    for (int target = 0; target < 3; target++) covered[target] = '0;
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
    pprot   = '0;
    events_idle();

    // First access after the first reset, and every register at reset
    reset_then_read(4, 1'b0);

    access_cases();
    table_cases();
    release_cases();
    log_cases();
    copies_case();

    // Clearing writes against events
    race_sweep(RACE_LOG, EV_PARITY);
    for (int kind = 0; kind < COUNTERS; kind++) race_sweep(RACE_COUNT, event_e'(kind));
    race_sweep(RACE_IRQ, EV_PARITY);
    race_sweep(RACE_IRQ, EV_FRAME);
    race_sweep(RACE_IRQ, EV_MISMATCH);
    race_sweep(RACE_IRQ, EV_NO_COPY);

    // Saturation
    for (int kind = 0; kind < COUNTERS; kind++) saturate_count(event_e'(kind));

    // Random traffic, then a reset in its midst
    random_traffic(RANDOM_CYCLES);
    check_all();
    reset_then_read(2, 1'b1);
    random_traffic(RANDOM_CYCLES / 10);
    check_all();

    for (int target = 0; target < 3; target++) begin
      race_e kind;
      kind = race_e'(target);
      for (int offset = OFFSET_NEEDED_MIN; offset <= OFFSET_NEEDED_MAX; offset++) begin
        if (!covered[target][offset-OFFSET_MIN]) begin
          report_error($sformatf("race %s never met a clear at offset %0d", kind.name(), offset));
        end
      end
    end
    for (int meeting = 0; meeting < MEETINGS; meeting++) begin
      if (meetings[meeting] == 0)
        report_error($sformatf("release meeting %0d never seen", meeting));
    end
    if (table_refused == 0 || table_accepted == 0) begin
      report_error("a table write was never refused or never accepted");
    end

    repeat (4) @(negedge clk);
    $display("races %0d, reads checked %0d (%0d while the value moved), table writes %0d refused",
             races, reads_checked, reads_in_motion, table_refused);
    $display("table writes %0d accepted, releases idle %0d, push %0d, commit %0d, two queued %0d",
             table_accepted, meetings[MEET_IDLE], meetings[MEET_PUSH], meetings[MEET_COMMIT],
             meetings[MEET_TWO]);
    $display("errors %0d", errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1);
    end
  end

endmodule
