// =============================================================================
// tb_top_pkg.sv : top-level testbench types, case reader, scoreboard
// =============================================================================

package tb_top_pkg;

  import hdo_pkg::*;

  // ---------------------------------------------------------------------------
  // Failure record
  // ---------------------------------------------------------------------------
  string first_failure = "";
  int unsigned failure_count = 0;

  function automatic void fail(input string reason);
    $display("ERROR: %s", reason);
    if (failure_count == 0) first_failure = reason;
    failure_count++;
  endfunction

  // ---------------------------------------------------------------------------
  // Random stream
  // ---------------------------------------------------------------------------
  // Every component keeps its own xorshift state, so the stall and gap
  // patterns depend only on the seed and are the same in every simulator.
  function automatic longint unsigned random_seed(input int unsigned seed,
                                                  input int unsigned stream);
    longint unsigned state;
    state = {32'h9e3779b9 ^ stream, seed} + 64'h632b_e59b_d9b4_e019;
    state = (state ^ (state >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    state = (state ^ (state >> 27)) * 64'h94d0_49bb_1331_11eb;
    state = state ^ (state >> 31);
    if (state == 0) state = 64'h1;
    return state;
  endfunction

  function automatic longint unsigned random_next(input longint unsigned state);
    longint unsigned next;
    next = state ^ (state << 13);
    next = next ^ (next >> 7);
    next = next ^ (next << 17);
    return next;
  endfunction

  function automatic bit random_chance(input longint unsigned state, input int unsigned percent);
    return 32'(state >> 32) % 100 < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Case contents
  // ---------------------------------------------------------------------------
  typedef enum {
    CMD_WRITE,
    CMD_READ,
    CMD_FRAME,
    CMD_SYNC,
    CMD_WAIT,
    CMD_FLIP,
    CMD_RESET,
    CMD_RESET_ACCESS,
    CMD_RESET_WRITE,
    CMD_READ_EITHER,
    CMD_IRQ,
    CMD_SINK,
    CMD_SENT,
    CMD_PROT,
    CMD_ADMIT,
    CMD_ABORT_PAIR,
    CMD_STEP,
    CMD_SWEEP_END
  } command_e;

  typedef struct {
    logic [BEAT_W-1:0]  data;
    logic               last;
    logic [TUSER_W-1:0] user;
  } beat_t;

  typedef struct {
    command_e              kind;
    int                    line;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] other;
    logic [APB_DATA_W-1:0] mask;
    logic [APB_STRB_W-1:0] strb;
    bit                    expect_error;
    int unsigned           count;
    int unsigned           memory;
    int unsigned           word;
    int unsigned           bit_index;
    int unsigned           first_beat;
    int unsigned           delay;
  } command_t;

  typedef struct {
    int                line;
    int unsigned       beats;
    bit                may_abort;
    logic [BEAT_W-1:0] words[4];
  } result_t;

  localparam int MaxResultBeats = 4;

  // Each sweep is one or more STEP blocks closed by END
  function automatic string sweep_error(input command_t commands[$]);
    bit open;
    open = 0;
    foreach (commands[i]) begin
      if (commands[i].kind == CMD_STEP) open = 1;
      if (commands[i].kind == CMD_SWEEP_END) begin
        if (!open) return $sformatf("stim.txt line %0d: END without STEP", commands[i].line);
        open = 0;
      end
    end
    if (open) return "stim.txt ends inside a sweep, with no END";
    return "";
  endfunction

  // ---------------------------------------------------------------------------
  // Status word
  // ---------------------------------------------------------------------------
  function automatic string status_text(input logic [BEAT_W-1:0] word);
    status_t status;
    status = status_t'(word);
    return $sformatf(
        {
          "tag=%02h slot=%0d outcome=%s cause=%s stop_fired=%0d no_runner=%0d",
          " patterns=%0d metric=%0d margin=%0d saturated=%0d zero=%0h"
        },
        status.tag,
        status.slot,
        status.outcome.name(),
        status.cause.name(),
        status.stop_fired,
        status.no_runner,
        status.patterns,
        status.metric,
        status.margin,
        status.sat_count,
        status.zero
    );
  endfunction

  function automatic string status_diff(input logic [BEAT_W-1:0] expected,
                                        input logic [BEAT_W-1:0] actual);
    status_t want;
    status_t got;
    string   text;
    want = status_t'(expected);
    got  = status_t'(actual);
    text = "";
    if (want.tag != got.tag) text = {text, " tag"};
    if (want.slot != got.slot) text = {text, " slot"};
    if (want.outcome != got.outcome) text = {text, " outcome"};
    if (want.cause != got.cause) text = {text, " cause"};
    if (want.stop_fired != got.stop_fired) text = {text, " stop_fired"};
    if (want.no_runner != got.no_runner) text = {text, " no_runner"};
    if (want.patterns != got.patterns) text = {text, " patterns"};
    if (want.zero != got.zero) text = {text, " zero"};
    if (want.metric != got.metric) text = {text, " metric"};
    if (want.margin != got.margin) text = {text, " margin"};
    if (want.sat_count != got.sat_count) text = {text, " saturated"};
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // Case reader
  // ---------------------------------------------------------------------------
  // The classes live with the package they belong to.
  /* verilator lint_off DECLFILENAME */
  class tb_case;
    // Read by the testbench only, which the lint does not follow into classes
    /* verilator lint_off UNUSEDSIGNAL */
    string    name;
    /* verilator lint_on UNUSEDSIGNAL */
    string    folder;
    string    plusargs[$];
    command_t commands[$];
    beat_t    beats[$];
    result_t  results[$];
    string    error;

    // Names that plusargs.txt may set, those of the decoder's cases unless a
    // derived reader sets its own
    protected string option_names[$] = '{
        "seed",
        "src_gap",
        "sink_stall",
        "watchdog",
        "drain",
        "max_latency",
        "max_interval"
    };

    function new(input string path);
      int slash;
      folder = path;
      while (folder.len() > 1 && folder[folder.len()-1] == "/")
        folder = folder.substr(0, folder.len() - 2);
      slash = -1;
      for (int i = 0; i < folder.len(); i++) if (folder[i] == "/") slash = i;
      name  = folder.substr(slash + 1, folder.len() - 1);
      error = "";
    endfunction

    // Drop the comment and surrounding white space
    protected function string clean(input string text);
      int first;
      int last;
      for (int i = 0; i < text.len(); i++) begin
        if (text[i] == "#") begin
          text = text.substr(0, i - 1);
          break;
        end
      end
      first = 0;
      last  = text.len() - 1;
      while (first <= last && text[first] inside {" ", "\t", "\n", 8'h0d}) first++;
      while (last >= first && text[last] inside {" ", "\t", "\n", 8'h0d}) last--;
      if (first > last) return "";
      return text.substr(first, last);
    endfunction

    protected function void split(input string text, output string fields[$]);
      int first;
      fields.delete();
      first = -1;
      for (int i = 0; i <= text.len(); i++) begin
        if (i == text.len() || text[i] inside {" ", "\t"}) begin
          if (first >= 0) fields.push_back(text.substr(first, i - 1));
          first = -1;
        end else if (first < 0) begin
          first = i;
        end
      end
    endfunction

    // Hexadecimal of at most 64 bits, digits only
    protected function bit parse_hex(input string text, output logic [63:0] value);
      value = '0;
      if (text.len() == 0 || text.len() > 16) return 0;
      for (int i = 0; i < text.len(); i++) begin
        if (!(text[i] inside {["0" : "9"], ["a" : "f"], ["A" : "F"]})) return 0;
      end
      return $sscanf(text, "%h", value) == 1;
    endfunction

    protected function bit parse_fields(input string fields[$], output logic [63:0] value[4]);
      for (int i = 0; i < 4; i++) value[i] = '0;
      for (int i = 1; i < fields.size(); i++) begin
        if (i > 4) return 0;
        if (!parse_hex(fields[i], value[i-1])) return 0;
      end
      return 1;
    endfunction

    // Open a case file, or record why it cannot be opened
    protected function int open_file(input string file);
      int fd;
      fd = $fopen({folder, "/", file}, "r");
      if (fd == 0) error = {"cannot open ", folder, "/", file};
      return fd;
    endfunction

    // Next line with content, cleaned and split; 0 at the end of the file
    protected function bit next_line(input int fd, inout int line, output string text,
                                     output string field[$]);
      forever begin
        text = "";
        if ($fgets(text, fd) == 0) return 0;
        line++;
        text = clean(text);
        if (text == "") continue;
        split(text, field);
        return 1;
      end
    endfunction

    protected function bit set_error(input string file, input int line, input string text);
      if (error == "") error = $sformatf("%s line %0d: cannot parse '%s'", file, line, text);
      return 0;
    endfunction

    function bit read_stim();
      int              fd;
      int              line;
      int              pending;
      string           text;
      string           keyword;
      command_t        command;
      beat_t           beat;
      logic     [63:0] value   [4];
      string           field   [$];
      int              fields;
      bit              got;

      fd = open_file("stim.txt");
      if (fd == 0) return 0;
      line    = 0;
      pending = 0;
      forever begin
        if (!next_line(fd, line, text, field)) break;
        fields  = field.size();
        keyword = field[0];
        got     = parse_fields(field, value);

        // Beats of the frame being read
        if (pending > 0) begin
          if (keyword != "B" || fields != 4 || !got || value[1] > 1
              || value[2] >= (64'd1 << TUSER_W)) begin
            void'(set_error("stim.txt", line, text));
            break;
          end
          beat.data = value[0];
          beat.last = value[1][0];
          beat.user = value[2][TUSER_W-1:0];
          beats.push_back(beat);
          pending--;
          continue;
        end

        command.kind         = CMD_SYNC;
        command.line         = line;
        command.addr         = '0;
        command.data         = '0;
        command.other        = '0;
        command.mask         = '0;
        command.strb         = '0;
        command.expect_error = 0;
        command.count        = 0;
        command.memory       = 0;
        command.word         = 0;
        command.bit_index    = 0;
        command.first_beat   = beats.size();
        command.delay        = 0;
        case (keyword)
          "W", "WE", "WS": begin
            if (fields != (keyword == "WS" ? 4 : 3) || !got
                || value[0] >= (64'd1 << APB_ADDR_W) || value[1] >= (64'd1 << APB_DATA_W)
                || (keyword == "WS" && value[2] > 64'hf)) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind         = CMD_WRITE;
            command.addr         = value[0][APB_ADDR_W-1:0];
            command.data         = value[1][APB_DATA_W-1:0];
            command.strb         = keyword == "WS" ? value[2][APB_STRB_W-1:0] : 4'hf;
            command.expect_error = keyword == "WE";
          end
          "R": begin
            if (fields != 4 || !got || value[0] >= (64'd1 << APB_ADDR_W)
                || value[1] >= (64'd1 << APB_DATA_W) || value[2] >= (64'd1 << APB_DATA_W)) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind = CMD_READ;
            command.addr = value[0][APB_ADDR_W-1:0];
            command.data = value[1][APB_DATA_W-1:0];
            command.mask = value[2][APB_DATA_W-1:0];
          end
          "R2": begin
            if (fields != 5 || !got || value[0] >= (64'd1 << APB_ADDR_W)
                || value[1] >= (64'd1 << APB_DATA_W) || value[2] >= (64'd1 << APB_DATA_W)
                || value[3] >= (64'd1 << APB_DATA_W)) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind  = CMD_READ_EITHER;
            command.addr  = value[0][APB_ADDR_W-1:0];
            command.data  = value[1][APB_DATA_W-1:0];
            command.other = value[2][APB_DATA_W-1:0];
            command.mask  = value[3][APB_DATA_W-1:0];
          end
          "RE": begin
            if (fields != 2 || !got || value[0] >= (64'd1 << APB_ADDR_W)) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind         = CMD_READ;
            command.addr         = value[0][APB_ADDR_W-1:0];
            command.expect_error = 1;
          end
          "F": begin
            if (fields != 2 || !got || value[0] == 0 || value[0] > 64'hffff) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind  = CMD_FRAME;
            command.count = 32'(value[0]);
            pending       = int'(value[0]);
          end
          "S": begin
            if (fields != 1) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind = CMD_SYNC;
          end
          "C": begin
            if (fields != 2 || !got || value[0] > 64'hffff_ffff) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind  = CMD_WAIT;
            command.count = 32'(value[0]);
          end
          "RST", "RSTA": begin
            if (fields != 2 || !got || value[0] == 0 || value[0] > 64'hffff) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind  = keyword == "RSTA" ? CMD_RESET_ACCESS : CMD_RESET;
            command.count = 32'(value[0]);
          end
          "RSTW": begin
            if (fields != 3 || !got || value[0] > 64'hff || value[1] == 0
                || value[1] > 64'hffff) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind  = CMD_RESET_WRITE;
            command.delay = 32'(value[0]);
            command.count = 32'(value[1]);
          end
          "IRQ": begin
            if (fields != 2 || !got || value[0] > 1) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind = CMD_IRQ;
            command.data = value[0][APB_DATA_W-1:0];
          end
          "SINK": begin
            if (fields < 2 || fields > 3 || !got || value[0] > 1 || value[1] > 64'hffff
                || (value[0] == 1 && fields != 2)) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind  = CMD_SINK;
            command.data  = value[0][APB_DATA_W-1:0];
            command.count = 32'(value[1]);
          end
          "Q": begin
            if (fields != 1) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind = CMD_SENT;
          end
          "ADM": begin
            if (fields != 3 || !got || value[0] == 0 || value[0] > 64'hff
                || value[1] > 64'hffff) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind  = CMD_ADMIT;
            command.count = 32'(value[0]);
            command.delay = 32'(value[1]);
          end
          "AB2": begin
            if (fields != 3 || !got || value[0] < 2 || value[0] > 64'hff || value[1] == 0
                || value[1] > value[0]) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind  = CMD_ABORT_PAIR;
            command.delay = 32'(value[0]);
            command.count = 32'(value[1]);
          end
          "STEP", "END": begin
            if (fields != 1) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind = keyword == "STEP" ? CMD_STEP : CMD_SWEEP_END;
          end
          "FLIP": begin
            if (fields != 4 || !got || value[0] > 2
                || value[1] >= 64'(value[0] == 2 ? PAT_WORDS : GEN_ROWS)
                || value[2] >= 64'(value[0] == 2 ? PAT_RAM_W : GEN_CODE_W)) begin
              void'(set_error("stim.txt", line, text));
              break;
            end
            command.kind      = CMD_FLIP;
            command.memory    = 32'(value[0]);
            command.word      = 32'(value[1]);
            command.bit_index = 32'(value[2]);
          end
          default: begin
            void'(set_error("stim.txt", line, text));
            break;
          end
        endcase
        commands.push_back(command);
      end
      $fclose(fd);
      if (error == "" && pending > 0)
        error = $sformatf("stim.txt ends %0d beats short of its last frame", pending);
      foreach (commands[i]) begin
        if (error == "" && commands[i].kind == CMD_RESET_ACCESS && !first_access_pair(i))
          error = $sformatf(
              "stim.txt line %0d: RSTA must be followed by one F and one APB command",
              commands[i].line
          );
        if (error == "" && commands[i].kind == CMD_ABORT_PAIR
            && (i + 1 >= commands.size() || commands[i+1].kind != CMD_FRAME))
          error = $sformatf("stim.txt line %0d: AB2 must be followed by one F", commands[i].line);
      end
      if (error == "") error = sweep_error(commands);
      return error == "";
    endfunction

    // The two commands after RSTA: one frame and one APB access, either order
    function bit first_access_pair(input int index);
      bit frame;
      bit access;
      if (index + 2 >= commands.size()) return 0;
      frame  = 0;
      access = 0;
      for (int i = index + 1; i <= index + 2; i++) begin
        if (commands[i].kind == CMD_FRAME) frame = 1;
        if (commands[i].kind inside {CMD_WRITE, CMD_READ}) access = 1;
      end
      return frame && access;
    endfunction

    function bit read_expect();
      int             fd;
      int             line;
      string          text;
      string          keyword;
      result_t        result;
      logic    [63:0] value   [4];
      string          field   [$];
      int             fields;
      bit             got;

      fd = open_file("expect.txt");
      if (fd == 0) return 0;
      line = 0;
      forever begin
        if (!next_line(fd, line, text, field)) break;
        fields           = field.size();
        keyword          = field[0];
        got              = parse_fields(field, value);
        result.line      = line;
        result.may_abort = keyword inside {"R4A", "R1A"};
        if (keyword inside {"R4", "R4A"} && fields == 5 && got) begin
          result.beats = 4;
          for (int i = 0; i < 4; i++) result.words[i] = value[i];
        end else if (keyword inside {"R1", "R1A"} && fields == 2 && got) begin
          result.beats = 1;
          result.words[0] = value[0];
          for (int i = 1; i < 4; i++) result.words[i] = '0;
        end else begin
          void'(set_error("expect.txt", line, text));
          break;
        end
        results.push_back(result);
      end
      $fclose(fd);
      return error == "";
    endfunction

    // A misspelt limit must not pass as a check that was run
    local function bit known_option(input string option);
      string prefix;
      foreach (option_names[i]) begin
        prefix = {"+", option_names[i], "="};
        if (option.len() > prefix.len() && option.substr(0, prefix.len() - 1) == prefix) return 1;
      end
      return 0;
    endfunction

    // plusargs.txt is optional
    function bit read_plusargs();
      int    fd;
      int    line;
      string text;
      string field[$];
      fd = $fopen({folder, "/plusargs.txt"}, "r");
      if (fd == 0) return 1;
      line = 0;
      forever begin
        if (!next_line(fd, line, text, field)) break;
        foreach (field[i]) begin
          if (field[i].len() < 2 || field[i][0] != "+") begin
            void'(set_error("plusargs.txt", line, text));
            break;
          end
          if (!known_option(field[i])) begin
            error = {"plusargs.txt: unknown option '", field[i], "'"};
            break;
          end
          plusargs.push_back(field[i].substr(1, field[i].len() - 1));
        end
      end
      $fclose(fd);
      return error == "";
    endfunction

    // Command line first, then plusargs.txt
    function bit get_number(input string key, inout int unsigned value);
      string prefix;
      string text;
      int    parsed;
      int unsigned number;
      if ($value$plusargs({key, "=%d"}, number)) begin
        value = number;
        return 1;
      end
      prefix = {key, "="};
      foreach (plusargs[i]) begin
        if (plusargs[i].len() > prefix.len() && plusargs[i].substr(
                0, prefix.len() - 1
            ) == prefix) begin
          text   = plusargs[i].substr(prefix.len(), plusargs[i].len() - 1);
          parsed = 1;
          for (int c = 0; c < text.len(); c++) if (!(text[c] inside {["0" : "9"]})) parsed = 0;
          if (parsed == 0 || text.len() == 0 || text.len() > 9 || $sscanf(
                  text, "%d", number
              ) != 1) begin
            if (error == "") error = {"plusargs.txt: bad value in '+", plusargs[i], "'"};
            return 0;
          end
          value = number;
          return 1;
        end
      end
      return 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  // The aborted result that may stand in for an expected one
  function automatic logic [BEAT_W-1:0] aborted_status(input logic [BEAT_W-1:0] expected);
    status_t status;
    status            = status_t'(expected);
    status.outcome    = OUTCOME_ERROR;
    status.cause      = CAUSE_ABORTED;
    status.stop_fired = 1'b0;
    status.no_runner  = 1'b0;
    status.patterns   = '0;
    status.zero       = '0;
    status.metric     = '0;
    status.margin     = '0;
    status.sat_count  = '0;
    return status;
  endfunction

  class tb_scoreboard;
    result_t     expected [$];
    int unsigned received;
    int unsigned aborted;

    function new();
      received = 0;
      aborted  = 0;
    endfunction

    // Returns an empty string on a match, else the reason
    function string check(input int unsigned beats, input bit last,
                          input logic [MaxResultBeats-1:0][BEAT_W-1:0] words);
      result_t want;
      string   report;
      string   ending;
      string   want_text;
      string   got_text;
      int      index;
      bit      bad;

      index = int'(received);
      received++;
      if (index >= expected.size()) begin
        $display("  result %0d: not expected, %0d beats, beat 0 %016h", index, beats, words[0]);
        $display("    status %s", status_text(words[0]));
        return $sformatf("extra result %0d", index);
      end
      want = expected[index];

      bad  = beats != want.beats || !last;
      for (int i = 0; i < int'(beats) && i < int'(want.beats); i++) begin
        if (words[i] !== want.words[i]) bad = 1;
      end
      if (!bad) return "";
      ending = "";
      if (!last) ending = " without TLAST";
      if (want.may_abort && beats == 1 && last && words[0] === aborted_status(want.words[0])) begin
        aborted++;
        return "";
      end

      $display("  result %0d (expect.txt line %0d): expected %0d beats, got %0d%s", index,
               want.line, want.beats, beats, ending);
      for (int i = 0; i < MaxResultBeats; i++) begin
        if (i >= int'(want.beats) && i >= int'(beats)) break;
        want_text = "none";
        got_text  = "none";
        if (i < int'(want.beats)) want_text = $sformatf("%016h", want.words[i]);
        if (i < int'(beats)) got_text = $sformatf("%016h", words[i]);
        if (want_text == got_text)
          $display("    beat %0d expected %16s actual %16s", i, want_text, got_text);
        else $display("    beat %0d expected %16s actual %16s  differs", i, want_text, got_text);
      end
      if (want.may_abort) $display("    or aborted %016h", aborted_status(want.words[0]));
      $display("    expected status %s", status_text(want.words[0]));
      $display("    actual   status %s", status_text(words[0]));
      report = status_diff(want.words[0], words[0]);
      if (report != "") $display("    status fields differ:%s", report);

      if (beats != want.beats || !last)
        return $sformatf(
            "result %0d has %0d beats%s, expected %0d", index, beats, ending, want.beats
        );
      if (words[0] !== want.words[0])
        return $sformatf("result %0d status differs in%s", index, report);
      return $sformatf("result %0d data differs", index);
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
