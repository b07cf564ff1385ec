// =============================================================================
// tb_grand_pkg.sv : ORBGRAND testbench case reader and scoreboard
// =============================================================================

package tb_grand_pkg;

  import hdo_pkg::*;
  import hdo_grand_pkg::*;
  import tb_top_pkg::*;

  // ---------------------------------------------------------------------------
  // Case contents
  // ---------------------------------------------------------------------------
  localparam int FieldsMax = 8;

  typedef struct {
    logic [BEAT_W-1:0]        data;
    logic                     last;
    logic [GRAND_TUSER_W-1:0] user;
  } grand_beat_t;

  typedef struct {
    int                line;
    int unsigned       beats;
    bit                may_abort;
    int unsigned       heads;
    logic [BEAT_W-1:0] words[GRAND_RESULT_BEATS];
  } grand_result_t;

  typedef logic [GRAND_RESULT_BEATS-1:0][BEAT_W-1:0] result_words_t;

  // One line of a case file, split into fields
  typedef struct {
    int    line;
    string text;
    int    count;
    string field[FieldsMax];
  } case_line_t;

  // ---------------------------------------------------------------------------
  // Status word
  // ---------------------------------------------------------------------------
  function automatic string outcome_text(input grand_outcome_e outcome);
    case (outcome)
      GRAND_DECODED:   return "decoded";
      GRAND_ABANDONED: return "abandoned";
      GRAND_SATURATED: return "saturated";
      default:         return "error";
    endcase
  endfunction

  // The status word with every named field cleared
  function automatic logic [BEAT_W-1:0] reserved_bits(input grand_status_t status);
    grand_status_t fields;
    fields           = status;
    fields.tag       = '0;
    fields.slot      = '0;
    fields.outcome   = GRAND_DECODED;
    fields.cause     = CAUSE_NONE;
    fields.abandoned = '0;
    fields.lw        = '0;
    fields.hw        = '0;
    fields.sat_count = '0;
    return BEAT_W'(fields);
  endfunction

  function automatic string status_text(input logic [BEAT_W-1:0] word);
    grand_status_t              status;
    string                      outcome;
    logic          [BEAT_W-1:0] reserved;
    status   = grand_status_t'(word);
    outcome  = outcome_text(status.outcome);
    reserved = reserved_bits(status);
    return $sformatf(
        {
          "tag=%02h slot=%0d outcome=%s cause=%s abandoned=%0d",
          " lw=%0d hw=%0d saturated=%0d reserved=%0h"
        },
        status.tag,
        status.slot,
        outcome,
        status.cause.name(),
        status.abandoned,
        status.lw,
        status.hw,
        status.sat_count,
        reserved
    );
  endfunction

  function automatic string status_fields_differ(input logic [BEAT_W-1:0] expected,
                                                 input logic [BEAT_W-1:0] actual);
    grand_status_t want;
    grand_status_t got;
    string         names;
    want  = grand_status_t'(expected);
    got   = grand_status_t'(actual);
    names = "";
    if (want.tag !== got.tag) names = {names, " tag"};
    if (want.slot !== got.slot) names = {names, " slot"};
    if (want.outcome !== got.outcome) names = {names, " outcome"};
    if (want.cause !== got.cause) names = {names, " cause"};
    if (want.abandoned !== got.abandoned) names = {names, " abandoned"};
    if (want.lw !== got.lw) names = {names, " lw"};
    if (want.hw !== got.hw) names = {names, " hw"};
    if (want.sat_count !== got.sat_count) names = {names, " saturated"};
    if (reserved_bits(want) !== reserved_bits(got)) names = {names, " reserved"};
    return names;
  endfunction

  // Status alone, as an abort leaves it
  function automatic logic [BEAT_W-1:0] aborted_status(input logic [BEAT_W-1:0] expected);
    grand_status_t status;
    status             = grand_status_t'(expected);
    status.outcome     = GRAND_ERROR;
    status.cause       = CAUSE_ABORTED;
    status.abandoned   = '0;
    status.lw          = '0;
    status.hw          = '0;
    status.sat_count   = '0;
    status.reserved_63 = '0;
    status.reserved_31 = '0;
    status.reserved_23 = '0;
    status.reserved_15 = '0;
    return BEAT_W'(status);
  endfunction

  // Codeword positions where two beats differ, at most eight listed
  function automatic string position_list(input int unsigned beat, input logic [BEAT_W-1:0] bits);
    string text;
    int    listed;
    text   = "";
    listed = 0;
    for (int i = 0; i < BEAT_W; i++) begin
      if (bits[i] !== 1'b0) begin
        if (listed == 8) return {text, " ..."};
        text = {text, $sformatf(" %0d", 64 * (int'(beat) - 1) + i)};
        listed++;
      end
    end
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // Case reader
  // ---------------------------------------------------------------------------
  // The classes live with the package they belong to.
  /* verilator lint_off DECLFILENAME */
  class tb_grand_case;
    // Read by the testbench only, which the lint does not follow into classes
    /* verilator lint_off UNUSEDSIGNAL */
    string name;
    /* verilator lint_on UNUSEDSIGNAL */
    string folder;
    string options[$];
    command_t commands[$];
    grand_beat_t beats[$];
    grand_result_t results[$];
    string error;

    // Names that plusargs.txt may set, those of the ORBGRAND cases unless a
    // derived reader adds its own
    protected
    string
    option_names[$] = '{
        "seed",
        "src_gap",
        "sink_stall",
        "watchdog",
        "drain",
        "max_latency_base",
        "max_interval"
    };

    function new(input string path);
      int cut;
      folder = path;
      cut    = 0;
      for (int i = 0; i < folder.len(); i++)
        if (folder[i] == "/" && i + 1 < folder.len()) cut = i + 1;
      name = folder.substr(cut, folder.len() - 1);
      if (name.len() > 1 && name[name.len()-1] == "/") name = name.substr(0, name.len() - 2);
      error = "";
    endfunction

    protected function void note(input string file, input case_line_t entry, input string why);
      if (error == "")
        error = $sformatf("%s line %0d: %s in '%s'", file, entry.line, why, entry.text);
    endfunction

    // Content lines of one file, comments and blank lines dropped
    protected function bit load(input string file, input bit optional,
                                output case_line_t entries[$]);
      int         fd;
      int         hash;
      string      raw;
      case_line_t entry;
      entries.delete();
      fd = $fopen({folder, "/", file}, "r");
      if (fd == 0) begin
        if (!optional && error == "") error = {"cannot open ", folder, "/", file};
        return optional;
      end
      entry.line = 0;
      forever begin
        raw = "";
        if ($fgets(raw, fd) == 0) break;
        entry.line++;
        hash = raw.len();
        for (int i = 0; i < raw.len(); i++) begin
          if (raw[i] == "#") begin
            hash = i;
            break;
          end
        end
        entry.text = trim(hash == 0 ? "" : raw.substr(0, hash - 1));
        foreach (entry.field[i]) entry.field[i] = "";
        entry.count = $sscanf(
            entry.text,
            "%s %s %s %s %s %s %s %s",
            entry.field[0],
            entry.field[1],
            entry.field[2],
            entry.field[3],
            entry.field[4],
            entry.field[5],
            entry.field[6],
            entry.field[7]
        );
        // The $sscanf of some simulators returns -1 for a line with fewer
        // fields than the format, so the fields are counted here
        entry.count = field_count(entry.text);
        if (entry.count == 0) continue;
        entries.push_back(entry);
      end
      $fclose(fd);
      return 1;
    endfunction

    local function string trim(input string text);
      int first;
      int last;
      first = 0;
      last  = text.len() - 1;
      while (first <= last && text[first] inside {" ", "\t", "\n", 8'h0d}) first++;
      while (last >= first && text[last] inside {" ", "\t", "\n", 8'h0d}) last--;
      return first > last ? "" : text.substr(first, last);
    endfunction

    local function int field_count(input string text);
      int count;
      bit inside_field;
      inside_field = 0;
      count        = 0;
      for (int i = 0; i < text.len(); i++) begin
        if (text[i] inside {" ", "\t", "\n", 8'h0d}) inside_field = 0;
        else if (!inside_field) begin
          inside_field = 1;
          count++;
        end
      end
      return count;
    endfunction

    // Hexadecimal field below the given limit (0 for the full 64 bits)
    local function bit hex(input string text, input longint unsigned limit,
                           output longint unsigned value);
      longint unsigned digit;
      value = 0;
      if (text.len() == 0 || text.len() > 16) return 0;
      for (int i = 0; i < text.len(); i++) begin
        digit = 64'(text[i]);
        if (digit inside {["0" : "9"]}) digit -= 64'("0");
        else if (digit inside {["a" : "f"]}) digit -= 64'("a") - 10;
        else if (digit inside {["A" : "F"]}) digit -= 64'("A") - 10;
        else return 0;
        value = value << 4 | digit;
      end
      return limit == 0 || value < limit;
    endfunction

    // Fields 1 to count-1 of a line against their limits
    protected function bit numbers(input case_line_t entry, input longint unsigned limit[$],
                                   output longint unsigned value[FieldsMax]);
      foreach (value[i]) value[i] = 0;
      if (entry.count != limit.size() + 1) return 0;
      foreach (limit[i]) if (!hex(entry.field[i+1], limit[i], value[i])) return 0;
      return 1;
    endfunction

    function bit read_stim();
      case_line_t      entries [        $];
      case_line_t      entry;
      command_t        command;
      grand_beat_t     beat;
      longint unsigned value   [FieldsMax];
      longint unsigned limit   [        $];
      int unsigned     pending;
      string           keyword;

      if (!load("stim.txt", 0, entries)) return 0;
      pending = 0;
      foreach (entries[e]) begin
        entry   = entries[e];
        keyword = entry.field[0];

        // Beats of the frame being read
        if (pending != 0) begin
          limit = {0, 2, 64'd1 << GRAND_TUSER_W};
          if (keyword != "B" || !numbers(entry, limit, value)) begin
            note("stim.txt", entry, "expected a beat");
            break;
          end
          beat.data = value[0];
          beat.last = value[1][0];
          beat.user = value[2][GRAND_TUSER_W-1:0];
          beats.push_back(beat);
          pending--;
          continue;
        end

        command.kind         = CMD_SYNC;
        command.line         = entry.line;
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
        command.first_beat   = beats.size();
        command.delay        = 0;

        // Limits of the fields after the keyword
        case (keyword)
          "W", "WE":     limit = {64'h1000, 64'h1_0000_0000};
          "WS":          limit = {64'h1000, 64'h1_0000_0000, 64'h10};
          "R":           limit = {64'h1000, 64'h1_0000_0000, 64'h1_0000_0000};
          "R2":          limit = {64'h1000, 64'h1_0000_0000, 64'h1_0000_0000, 64'h1_0000_0000};
          "RE":          limit = {64'h1000};
          "F":           limit = {64'h1_0000};
          "S", "Q":      limit = {};
          "C":           limit = {64'h1_0000_0000};
          "RST", "RSTA": limit = {64'h1_0000};
          "RSTW":        limit = {64'h100, 64'h1_0000};
          "IRQ":         limit = {2};
          "PROT":        limit = {8};
          "SINK":        limit = {2, 64'h1_0000};
          "FLIP":        limit = {64'(COL_ROWS), 64'(COL_ROW_W)};
          "ADM":         limit = {64'h100, 64'h1_0000};
          "AB2":         limit = {64'h100, 64'h100};
          "STEP", "END": limit = {};
          default: begin
            note("stim.txt", entry, "unknown command");
            break;
          end
        endcase
        // SINK 1 has no count, and SINK 0 takes one
        if (keyword == "SINK" && entry.count == 2) void'(limit.pop_back());
        if (keyword == "SINK" && entry.count == 3) limit[0] = 1;
        if (!numbers(entry, limit, value)) begin
          note("stim.txt", entry, "wrong field count or value");
          break;
        end

        command.addr  = value[0][APB_ADDR_W-1:0];
        command.data  = value[1][APB_DATA_W-1:0];
        command.count = 32'(value[0]);
        case (keyword)
          "W", "WE", "WS": begin
            command.kind         = CMD_WRITE;
            command.expect_error = keyword == "WE";
            if (keyword == "WS") command.strb = value[2][APB_STRB_W-1:0];
          end
          "R": begin
            command.kind = CMD_READ;
            command.mask = value[2][APB_DATA_W-1:0];
          end
          "R2": begin
            command.kind  = CMD_READ_EITHER;
            command.other = value[2][APB_DATA_W-1:0];
            command.mask  = value[3][APB_DATA_W-1:0];
          end
          "RE": begin
            command.kind         = CMD_READ;
            command.data         = '0;
            command.expect_error = 1;
          end
          "F": begin
            command.kind = CMD_FRAME;
            pending      = command.count;
          end
          "S":    command.kind = CMD_SYNC;
          "Q":    command.kind = CMD_SENT;
          "C":    command.kind = CMD_WAIT;
          "RST":  command.kind = CMD_RESET;
          "RSTA": command.kind = CMD_RESET_ACCESS;
          "RSTW": begin
            command.kind  = CMD_RESET_WRITE;
            command.delay = 32'(value[0]);
            command.count = 32'(value[1]);
          end
          "IRQ": begin
            command.kind = CMD_IRQ;
            command.data = value[0][APB_DATA_W-1:0];
          end
          "PROT": begin
            command.kind = CMD_PROT;
            command.data = value[0][APB_DATA_W-1:0];
          end
          "SINK": begin
            command.kind  = CMD_SINK;
            command.data  = value[0][APB_DATA_W-1:0];
            command.count = 32'(value[1]);
          end
          "ADM": begin
            command.kind  = CMD_ADMIT;
            command.delay = 32'(value[1]);
          end
          "AB2": begin
            command.kind  = CMD_ABORT_PAIR;
            command.delay = 32'(value[0]);
            command.count = 32'(value[1]);
          end
          "STEP": command.kind = CMD_STEP;
          "END":  command.kind = CMD_SWEEP_END;
          default: begin
            command.kind      = CMD_FLIP;
            command.word      = 32'(value[0]);
            command.bit_index = 32'(value[1]);
          end
        endcase
        if (command.kind inside {CMD_FRAME, CMD_RESET, CMD_RESET_ACCESS, CMD_RESET_WRITE,
                                 CMD_ADMIT, CMD_ABORT_PAIR} && command.count == 0) begin
          note("stim.txt", entry, "zero count");
          break;
        end
        if (command.kind == CMD_ABORT_PAIR && (command.delay < 2 || command.count > command.delay))
        begin
          note("stim.txt", entry, "abort spacing below 2 or below the first beat's delay");
          break;
        end
        commands.push_back(command);
      end
      if (error == "" && pending != 0)
        error = $sformatf("stim.txt ends %0d beats short of its last frame", pending);
      foreach (commands[i]) begin
        if (error == "" && commands[i].kind == CMD_RESET_ACCESS && !frame_and_access(i))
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

    // RSTA is followed by one frame and one access, in either order
    function bit frame_and_access(input int index);
      int frames;
      int accesses;
      if (index + 2 >= commands.size()) return 0;
      frames   = 0;
      accesses = 0;
      for (int i = index + 1; i <= index + 2; i++) begin
        frames += int'(commands[i].kind == CMD_FRAME);
        accesses += int'(commands[i].kind inside {CMD_WRITE, CMD_READ});
      end
      return frames == 1 && accesses == 1;
    endfunction

    // R<k> or R<k>A, then H and k beats
    function bit read_expect();
      case_line_t      entries    [        $];
      grand_result_t   result;
      longint unsigned value      [FieldsMax];
      longint unsigned limit      [        $];
      string           keyword;
      int              beat_count;

      if (!load("expect.txt", 0, entries)) return 0;
      foreach (entries[e]) begin
        keyword    = entries[e].field[0];
        beat_count = 0;
        if (keyword.len() inside {2, 3} && keyword[0] == "R" && keyword[1] inside {["1" : "5"]}
            && (keyword.len() == 2 || keyword[2] == "A"))
          beat_count = int'(keyword[1]) - int'("0");
        limit.delete();
        for (int i = 0; i <= beat_count; i++) limit.push_back(0);
        if (beat_count == 0 || !numbers(entries[e], limit, value)) begin
          note("expect.txt", entries[e], "expected R1 to R5 with H and its beats");
          break;
        end
        result.line      = entries[e].line;
        result.beats     = beat_count;
        result.may_abort = keyword.len() == 3;
        result.heads     = value[0] > 64'hffff_ffff ? '1 : 32'(value[0]);
        foreach (result.words[i]) result.words[i] = i < beat_count ? value[i+1] : '0;
        results.push_back(result);
      end
      return error == "";
    endfunction

    // plusargs.txt is optional, and a misspelt name must not pass as a check
    function bit read_plusargs();
      case_line_t entries[$];
      string option;
      string option_name;
      int equals;
      bit found;

      if (!load("plusargs.txt", 1, entries)) return 0;
      foreach (entries[e]) begin
        if (entries[e].count > FieldsMax) begin
          note("plusargs.txt", entries[e], "too many options on one line");
          return 0;
        end
        for (int f = 0; f < entries[e].count; f++) begin
          option = entries[e].field[f];
          equals = -1;
          for (int i = option.len() - 1; i >= 0; i--) if (option[i] == "=") equals = i;
          found = 0;
          if (option.len() > 1 && option[0] == "+" && equals > 1) begin
            option_name = option.substr(1, equals - 1);
            foreach (option_names[k]) found |= option_name == option_names[k];
          end
          if (!found) begin
            note("plusargs.txt", entries[e], {"unknown option '", option, "'"});
            return 0;
          end
          options.push_back(option.substr(1, option.len() - 1));
        end
      end
      return 1;
    endfunction

    // Command line first, then plusargs.txt
    function bit get_number(input string key, inout int unsigned value);
      int unsigned number;
      string       text;
      bit          good;
      if ($value$plusargs({key, "=%d"}, number)) begin
        value = number;
        return 1;
      end
      foreach (options[i]) begin
        if (options[i].len() <= key.len() || options[i].substr(0, key.len()) != {key, "="})
          continue;
        text = options[i].substr(key.len() + 1, options[i].len() - 1);
        good = text.len() inside {[1 : 9]};
        for (int c = 0; c < text.len(); c++) good &= text[c] inside {["0" : "9"]};
        if (!good) begin
          if (error == "") error = {"plusargs.txt: bad value in '+", options[i], "'"};
          return 0;
        end
        value = text.atoi();
        return 1;
      end
      return 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  class tb_grand_scoreboard;
    grand_result_t expected [$];
    int unsigned   received;
    int unsigned   aborted;

    function new();
      received = 0;
      aborted  = 0;
    endfunction

    function void show(input int index, input grand_result_t want, input int unsigned beats,
                       input bit last, input result_words_t words);
      logic  [BEAT_W-1:0] difference;
      string              mark;
      $display("  result %0d (expect.txt line %0d): expected %0d beats, got %0d%s", index,
               want.line, want.beats, beats, last ? "" : " without TLAST");
      for (int i = 0; i < GRAND_RESULT_BEATS; i++) begin
        if (i >= int'(want.beats) && i >= int'(beats)) break;
        mark = "";
        if (i < int'(want.beats) && i < int'(beats)) begin
          difference = want.words[i] ^ words[i];
          if (difference !== '0)
            mark = i == 0 ? "  differs" : {"  differs at positions", position_list(i, difference)};
        end
        $display("    beat %0d expected %16s got %16s%s", i, i < int'(want.beats) ? $sformatf
                 ("%016h", want.words[i]) : "none", i < int'(beats) ? $sformatf("%016h", words[i])
                 : "none", mark);
      end
      if (want.may_abort) $display("    or aborted %016h", aborted_status(want.words[0]));
      $display("    expected %s", status_text(want.words[0]));
      $display("    got      %s", status_text(words[0]));
    endfunction

    // Empty on a match, else the reason
    function string check(input int unsigned beats, input bit last, input result_words_t words);
      grand_result_t want;
      int            index;
      string         fields;
      bit            same;

      index = int'(received);
      received++;
      if (index >= expected.size()) begin
        $display("  result %0d: not expected, %0d beats, status %s", index, beats, status_text(
                 words[0]));
        return $sformatf("extra result %0d", index);
      end
      want = expected[index];

      same = beats == want.beats && last;
      for (int i = 0; i < int'(want.beats) && same; i++) same = words[i] === want.words[i];
      if (same) return "";
      if (want.may_abort && beats == 1 && last && words[0] === aborted_status(want.words[0])) begin
        aborted++;
        return "";
      end

      show(index, want, beats, last, words);
      if (beats != want.beats || !last)
        return $sformatf(
            "result %0d has %0d beats%s, expected %0d",
            index,
            beats,
            last ? "" : " without TLAST",
            want.beats
        );
      fields = status_fields_differ(want.words[0], words[0]);
      if (fields != "") return $sformatf("result %0d status differs in%s", index, fields);
      return $sformatf("result %0d codeword differs", index);
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
