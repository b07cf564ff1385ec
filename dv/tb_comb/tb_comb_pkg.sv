// =============================================================================
// tb_comb_pkg.sv : combining buffer testbench reader, tracker and scoreboard
// =============================================================================

package tb_comb_pkg;

  import hdo_pkg::*;
  import hdo_comb_pkg::*;
  import tb_top_pkg::*;

  // ---------------------------------------------------------------------------
  // Plusargs
  // ---------------------------------------------------------------------------
  // The command line comes first, then plusargs.txt. A measurement runs in a
  // T 1 window, which opens once m_axis_tready is held high and no accepted
  // beat is still on its way to m_axis, and closes with T 0 or a reset.
  //
  //   Name                 Default  Meaning
  //   +seed=N              1        Source, sink and release sweep streams
  //   +src_gap=P           0        Random input gaps, percent of cycles
  //   +sink_stall=P        0        Random m_axis_tready low, percent of cycles
  //   +watchdog=N          5000     Cycles without progress before a fail
  //   +drain=N             200      Cycles watched for extra beats at the end
  //   +max_latency=N       none     Acceptance to first presentation on m_axis
  //   +max_idle=N          none     Idle accepting cycles after a STORE or
  //                                 COMBINE packet of odd NB (none after even
  //                                 NB), with s_axis_tvalid held high, when the
  //                                 next packet's process differs from those
  //                                 of the four packets before it
  //   +max_same_process=N  none     Last beat of a packet, or its close, to
  //                                 the SOF of a COMBINE of its process taken
  //                                 back to back
  //   +release_sweep=M     0        Release sweep after the stim, 1 naming one
  //                                 process, 2 with ALL
  localparam int PlusargCount = 9;
  localparam string PlusargNames[PlusargCount] = '{
      "seed",
      "src_gap",
      "sink_stall",
      "watchdog",
      "drain",
      "max_latency",
      "max_idle",
      "max_same_process",
      "release_sweep"
  };

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] AddrStatus = 12'h004;
  localparam logic [APB_ADDR_W-1:0] AddrRelease = 12'h008;
  localparam logic [APB_ADDR_W-1:0] AddrEntry = 12'h080;
  localparam logic [APB_DATA_W-1:0] ReleaseAll = 32'h100;
  localparam logic [APB_DATA_W-1:0] StatusMask = 32'h0000_1f0f;

  // ---------------------------------------------------------------------------
  // Case contents
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [BEAT_W-1:0]       data;
    logic                    last;
    logic [COMB_TUSER_W-1:0] user;
  } comb_beat_t;

  // One line of expect.txt: an output beat, or the place of a reset
  typedef struct {
    int                line;
    bit                reset;
    logic [BEAT_W-1:0] data;
    logic              last;
    logic [DOWN_W-1:0] user;
  } comb_out_t;

  typedef enum logic [1:0] {
    FRAME_OK,
    FRAME_SHORT,
    FRAME_NO_LAST,
    FRAME_CUT
  } frame_error_e;

  // Entry of the packet's process at its admission
  typedef enum logic [1:0] {
    ENTRY_INVALID,
    ENTRY_SAME_NB,
    ENTRY_OTHER_NB
  } entry_state_e;

  // Acceptance of the beat or close that ends a packet to its commit
  localparam longint CommitDelay = 4;

  // Release meetings, one bit each
  localparam int MeetAdmit = 0;
  localparam int MeetCommit = 1;
  localparam int MeetTwo = 2;
  localparam int MeetOther = 3;
  localparam int Meetings = 4;

  // A packet from its SOF on s_axis to its commit, with -1 for a cycle not
  // yet seen
  typedef struct {
    comb_job_t    job;
    entry_state_e entry;
    comb_copy_e   copy;
    frame_error_e frame_error;
    bit           trailing;
    bit           released;
    longint       sof_taken;
    longint       admitted;
    longint       end_accepted;
    int           end_window;
    longint       committed;
  } tb_packet_t;

  // A beat taken on s_axis and not yet accepted
  typedef struct {
    comb_beat_t beat;
    longint     taken;
    int         packet;
    int         index;
    bit         ends;
  } tb_input_t;

  // An accepted beat on its way to m_axis
  typedef struct {
    longint accepted;
    longint presented;
    int     window;
    int     packet;
  } tb_flow_t;

  // Cover point events of one cycle
  typedef struct packed {
    logic                admit;
    comb_op_e            op;
    entry_state_e        entry;
    logic                nb_one;
    logic                nb_max;
    logic [2:0]          frame;
    logic [1:0]          parity;
    logic                phase_slip;
    logic                credits_out;
    logic [3:0]          shift_seen;
    logic [3:0]          shift_limit;
    logic [Meetings-1:0] meet;
  } tb_cover_t;

  // ---------------------------------------------------------------------------
  // Values
  // ---------------------------------------------------------------------------
  function automatic int lane_value(input logic [SOFT_W-1:0] bits);
    return int'(signed'(bits));
  endfunction

  // Output value y(c) of a lane
  function automatic logic [LANE_W-1:0] output_lane(input int c, input int shift);
    int magnitude;
    magnitude = ((c < 0 ? -c : c) + (shift == 0 ? 0 : 1 << (shift - 1))) >> shift;
    if (magnitude > Y_MAX) magnitude = Y_MAX;
    return LANE_W'(c < 0 ? -magnitude : magnitude) & LANE_W'(8'h3f);
  endfunction

  // The largest output magnitude that a SHIFT can give, from a sum at the clip
  function automatic int output_limit(input int shift);
    int magnitude;
    magnitude = (SUM_MAX + (shift == 0 ? 0 : 1 << (shift - 1))) >> shift;
    return magnitude > Y_MAX ? Y_MAX : magnitude;
  endfunction

  // Output beat of a STORE packet beat
  function automatic logic [BEAT_W-1:0] store_beat(input logic [BEAT_W-1:0] data, input int shift);
    logic [BEAT_W-1:0] beat;
    int                value;
    for (int lane = 0; lane < SYMS_PER_BEAT; lane++) begin
      value = lane_value(data[lane*LANE_W+:SOFT_W]);
      if (value < -Y_MAX) value = -Y_MAX;
      beat[lane*LANE_W+:LANE_W] = output_lane(value, shift);
    end
    return beat;
  endfunction

  function automatic string job_text(input comb_job_t job);
    return $sformatf("process %0d %s NB %0d SHIFT %0d", job.proc, job.op.name(),
                     int'(job.nb_m1) + 1, job.shift);
  endfunction

  // A command with every field cleared and all byte strobes set
  function automatic command_t comb_command(input command_e kind, input int line,
                                            input int unsigned first_beat);
    command_t command;
    command.kind         = kind;
    command.line         = line;
    command.addr         = '0;
    command.data         = '0;
    command.other        = '0;
    command.mask         = '0;
    command.strb         = '1;
    command.expect_error = 0;
    command.count        = 0;
    command.memory       = 0;
    command.word         = 0;
    command.bit_index    = 0;
    command.first_beat   = first_beat;
    command.delay        = 0;
    return command;
  endfunction

  function automatic logic [APB_DATA_W-1:0] entry_word(input comb_entry_t entry);
    if (!entry.valid) return '0;
    return {12'h0, entry.copies, 3'h0, entry.nb_m1, 7'h0, 1'b1};
  endfunction

  // A word that the traffic ahead of an XE line may write
  typedef struct {
    int unsigned       bank;
    int unsigned       word;
    logic [WORD_W-1:0] value;
  } tb_ram_write_t;

  // ---------------------------------------------------------------------------
  // Case reader
  // ---------------------------------------------------------------------------
  // Numbers are hexadecimal except the cycles of D and X, the bit of F, the
  // bank of F and M and the fields of XE. Consecutive B lines form one
  // CMD_FRAME command, T is CMD_SINK with the mode in data, D is CMD_WAIT, and
  // X and XE are CMD_RESET. The M lines ahead of an XE line are not commands
  // but belong to its reset point. The classes are named for their job rather
  // than for the file.
  /* verilator lint_off DECLFILENAME */

  // Reset a quarter cycle after edge offset from the admission of packet
  // (SOF beats counted from the last reset), with the writes listed ahead of it
  class tb_reset_point;
    // Set by the reader and read by the testbench, which the lint does not
    // follow into classes
    /* verilator lint_off UNUSEDSIGNAL */
    int unsigned   packet;
    int unsigned   offset;
    /* verilator lint_on UNUSEDSIGNAL */
    tb_ram_write_t writes [$];
  endclass

  class tb_comb_case extends tb_case;
    comb_beat_t    stream            [$];
    comb_out_t     outputs           [$];
    tb_reset_point reset_points[int];

    function new(input string path);
      super.new(path);
      option_names.delete();
      foreach (PlusargNames[i]) option_names.push_back(PlusargNames[i]);
    endfunction

    local function bit parse_decimal(input string text, input int unsigned limit,
                                     output int unsigned value);
      value = 0;
      if (text.len() == 0 || text.len() > 9) return 0;
      for (int i = 0; i < text.len(); i++) begin
        if (!(text[i] inside {["0" : "9"]})) return 0;
        value = value * 10 + int'(text[i]) - int'("0");
      end
      return value <= limit;
    endfunction

    function bit read_stim();
      int                   fd;
      int                   line;
      string                text;
      string                field     [$];
      string                keyword;
      logic          [63:0] value     [4];
      int unsigned          number;
      int unsigned          bit_index;
      int unsigned          packet;
      int unsigned          offset;
      bit                   good;
      command_t             command;
      comb_beat_t           beat;
      tb_ram_write_t        listed    [$];
      tb_reset_point        point;

      fd = open_file("stim.txt");
      if (fd == 0) return 0;
      line = 0;
      forever begin
        if (!next_line(fd, line, text, field)) break;
        keyword = field[0];
        good    = 1;
        command = comb_command(CMD_SYNC, line, stream.size());
        case (keyword)
          "B": begin
            good = field.size() == 4 && parse_fields(field, value) &&
                value[0] < (64'd1 << COMB_TUSER_W) && value[2] <= 1;
            beat.user = value[0][COMB_TUSER_W-1:0];
            beat.data = value[1];
            beat.last = value[2][0];
          end
          "D", "X": begin
            good = field.size() == 2 && parse_decimal(field[1], 1_000_000, number) &&
                (keyword == "D" || number >= 2);
            command.kind = keyword == "D" ? CMD_WAIT : CMD_RESET;
            command.count = number;
          end
          // Three cycles at least, so that the synchronized RAM reset has
          // stopped every write before the banks are compared
          "XE": begin
            good = field.size() == 4 && parse_decimal(field[1], 1_000_000, packet) &&
                parse_decimal(field[2], 1_000_000, offset) &&
                parse_decimal(field[3], 1_000_000, number) && number >= 3;
            command.kind = CMD_RESET;
            command.count = number;
          end
          "M": begin
            good = field.size() == 4 && parse_decimal(field[1], 1, number) &&
                parse_hex(field[2], value[0]) && value[0] < 64'(BANK_WORDS) &&
                parse_hex(field[3], value[1]) && value[1] < (64'd1 << WORD_W);
          end
          "W", "WE", "WS": begin
            good = field.size() == (keyword == "WS" ? 4 : 3) && parse_fields(field, value) &&
                value[0] < 64'h1000 && value[1] < 64'h1_0000_0000 && value[2] < 64'h10;
            command.kind = CMD_WRITE;
            command.expect_error = keyword == "WE";
            if (keyword == "WS") command.strb = value[2][APB_STRB_W-1:0];
          end
          "R", "RE": begin
            good = field.size() == (keyword == "R" ? 4 : 2) && parse_fields(field, value) &&
                value[0] < 64'h1000 && value[1] < 64'h1_0000_0000 && value[2] < 64'h1_0000_0000;
            command.kind = CMD_READ;
            command.expect_error = keyword == "RE";
            command.mask = value[2][APB_DATA_W-1:0];
          end
          "F": begin
            good = field.size() == 4 && parse_decimal(field[1], 1, number) &&
                parse_hex(field[2], value[0]) && value[0] < 64'(BANK_WORDS) &&
                parse_decimal(field[3], WORD_W - 1, bit_index);
            command.kind = CMD_FLIP;
            command.memory = number;
            command.word = 32'(value[0]);
            command.bit_index = bit_index;
          end
          "S":     good = field.size() == 1;
          "T": begin
            good         = field.size() == 2 && parse_decimal(field[1], 1, number);
            command.kind = CMD_SINK;
            command.data = number;
          end
          default: good = 0;
        endcase
        if (!good) begin
          void'(set_error("stim.txt", line, text));
          break;
        end

        // Writes listed for the next XE
        if (keyword == "M") begin
          listed.push_back('{bank: number, word: 32'(value[0]), value: value[1][WORD_W-1:0]});
          continue;
        end
        if (listed.size() != 0 && keyword != "XE") begin
          error = $sformatf("stim.txt line %0d: M lines must come right before their XE", line);
          break;
        end
        if (keyword == "XE") begin
          point        = new();
          point.packet = packet;
          point.offset = offset;
          point.writes = listed;
          listed.delete();
          reset_points[line] = point;
        end

        if (keyword inside {"W", "WE", "WS", "R", "RE"}) begin
          command.addr = value[0][APB_ADDR_W-1:0];
          if (keyword != "RE") command.data = value[1][APB_DATA_W-1:0];
        end

        // A beat joins the run of beats at the end of the list
        if (keyword == "B") begin
          if (commands.size() == 0 || commands[$].kind != CMD_FRAME)
            commands.push_back(comb_command(CMD_FRAME, line, stream.size()));
          commands[$].count++;
          stream.push_back(beat);
        end else begin
          commands.push_back(command);
        end
      end
      $fclose(fd);
      if (error == "" && listed.size() != 0) error = "stim.txt ends with M lines and no XE";
      return error == "";
    endfunction

    function bit at_edge(input command_t command);
      return command.kind == CMD_RESET && reset_points.exists(command.line);
    endfunction

    // The beats of a CMD_FRAME command
    function void run_beats(input command_t command, output comb_beat_t run[$]);
      comb_beat_t beat;
      int         first;
      first = int'(command.first_beat);
      run.delete();
      for (int b = first; b < first + int'(command.count); b++) begin
        beat = stream[b];
        run.push_back(beat);
      end
    endfunction

    function bit read_expect();
      int               fd;
      int               line;
      string            text;
      string            field       [$];
      logic      [63:0] value       [4];
      bit               good;
      comb_out_t        output_beat;

      fd = open_file("expect.txt");
      if (fd == 0) return 0;
      line = 0;
      forever begin
        if (!next_line(fd, line, text, field)) break;
        output_beat.line = line;
        output_beat.reset = field[0] == "X";
        good = parse_fields(field, value);
        if (output_beat.reset) good = field.size() == 1;
        else
          good &= field[0] == "O" && field.size() == 4 && value[0] < (64'd1 << DOWN_W) &&
              value[2] <= 1;
        if (!good) begin
          void'(set_error("expect.txt", line, text));
          break;
        end
        output_beat.user = value[0][DOWN_W-1:0];
        output_beat.data = value[1];
        output_beat.last = value[2][0];
        outputs.push_back(output_beat);
      end
      $fclose(fd);
      return error == "";
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  class tb_comb_scoreboard;
    comb_out_t   expected [$];
    int unsigned received;

    function new();
      received = 0;
    endfunction

    // Beats before the next reset mark, or before the end
    function int unsigned due();
      foreach (expected[i]) if (expected[i].reset) return i;
      return expected.size();
    endfunction

    // Empty on a match, else the reason
    function string check(input logic [BEAT_W-1:0] data, input logic last,
                          input logic [DOWN_W-1:0] user);
      comb_out_t want;
      string     lanes;
      int        index;
      index = int'(received);
      received++;
      if (expected.size() == 0 || expected[0].reset) begin
        $display("  beat %0d: not expected, tuser %06h tdata %016h tlast %b", index, user, data,
                 last);
        if (expected.size() == 0) return $sformatf("extra beat %0d", index);
        return $sformatf(
            "beat %0d before the reset of expect.txt line %0d", index, expected[0].line
        );
      end
      want = expected.pop_front();
      if (data === want.data && last === want.last && user === want.user) return "";

      lanes = "";
      for (int lane = 0; lane < SYMS_PER_BEAT; lane++) begin
        if (data[lane*LANE_W+:LANE_W] !== want.data[lane*LANE_W+:LANE_W])
          lanes = {lanes, $sformatf(" %0d", lane)};
      end
      $display("  beat %0d (expect.txt line %0d)", index, want.line);
      $display("    expected tuser %06h tdata %016h tlast %b", want.user, want.data, want.last);
      $display("    actual   tuser %06h tdata %016h tlast %b", user, data, last);
      if (lanes != "") return $sformatf("beat %0d differs in lanes%s", index, lanes);
      if (user !== want.user) return $sformatf("beat %0d differs in tuser", index);
      return $sformatf("beat %0d differs in tlast", index);
    endfunction

    // Drop the beats before the next reset mark and the mark; -1 without one
    function int drop_to_reset();
      int dropped;
      dropped = int'(due());
      if (dropped == expected.size()) return -1;
      repeat (dropped + 1) void'(expected.pop_front());
      return dropped;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
