// =============================================================================
// tb_comb_chain_pkg.sv : chain testbench case reader
// =============================================================================

package tb_comb_chain_pkg;

  import hdo_pkg::*;
  import hdo_comb_pkg::COMB_TUSER_W;
  import tb_top_pkg::*;
  import tb_grand_pkg::*;

  // ---------------------------------------------------------------------------
  // Case contents
  // ---------------------------------------------------------------------------
  // stim.txt of a chain case, one command a line:
  //   B <tuser:9 hex> <tdata:16 hex> <tlast:0|1>   beat into the buffer
  //   W <addr> <data>, WE <addr> <data>              decoder write, PSLVERR low or high
  //   R <addr> <data> <mask>, RE <addr>              decoder read
  //   CW <addr> <data>, CR <addr> <data> <mask>      buffer write and read
  //   S                                              every result of the beats so far
  // Consecutive B lines form one run of beats. An APB command starts once
  // every earlier beat has been taken by the buffer.
  //
  // plusargs.txt names the decoder (+decoder=hdo_top or +decoder=hdo_grand_top)
  // and may set +seed, +src_gap, +sink_stall, +watchdog and +drain. expect.txt
  // holds the decoder's results in the format of its own testbench.
  typedef struct {
    logic [BEAT_W-1:0]       data;
    logic                    last;
    logic [COMB_TUSER_W-1:0] user;
  } chain_beat_t;

  typedef enum {
    DECODER_NONE,
    DECODER_OSD,
    DECODER_GRAND
  } decoder_e;

  typedef struct {
    command_t command;
    bit       buffer;
  } chain_command_t;

  // ---------------------------------------------------------------------------
  // Case reader
  // ---------------------------------------------------------------------------
  /* verilator lint_off DECLFILENAME */
  class tb_chain_case extends tb_grand_case;
    chain_command_t steps   [$];
    chain_beat_t    stream  [$];
    // Read by the testbench only, which the lint does not follow into classes
    /* verilator lint_off UNUSEDSIGNAL */
    decoder_e       decoder;
    /* verilator lint_on UNUSEDSIGNAL */

    function new(input string path);
      super.new(path);
      decoder      = DECODER_NONE;
      option_names = '{"seed", "src_gap", "sink_stall", "watchdog", "drain", "decoder"};
    endfunction

    function bit read_stim();
      case_line_t      entries [        $];
      case_line_t      entry;
      chain_command_t  step;
      chain_beat_t     beat;
      longint unsigned value   [FieldsMax];
      longint unsigned limit   [        $];
      string           keyword;

      if (!load("stim.txt", 0, entries)) return 0;
      foreach (entries[e]) begin
        entry   = entries[e];
        keyword = entry.field[0];
        case (keyword)
          "B":       limit = {64'd1 << COMB_TUSER_W, 0, 2};
          "W", "WE": limit = {64'h1000, 64'h1_0000_0000};
          "CW":      limit = {64'h1000, 64'h1_0000_0000};
          "R", "CR": limit = {64'h1000, 64'h1_0000_0000, 64'h1_0000_0000};
          "RE":      limit = {64'h1000};
          "S":       limit = {};
          default: begin
            note("stim.txt", entry, "unknown command");
            break;
          end
        endcase
        if (!numbers(entry, limit, value)) begin
          note("stim.txt", entry, "wrong field count or value");
          break;
        end

        // A beat joins the run of beats that ends the list
        if (keyword == "B") begin
          beat.user = value[0][COMB_TUSER_W-1:0];
          beat.data = value[1];
          beat.last = value[2][0];
          stream.push_back(beat);
          if (steps.size() != 0 && steps[$].command.kind == CMD_FRAME) begin
            steps[$].command.count++;
          end else begin
            step                    = new_step(entry.line, CMD_FRAME, 0);
            step.command.first_beat = stream.size() - 1;
            step.command.count      = 1;
            steps.push_back(step);
          end
          continue;
        end

        case (keyword)
          "W", "WE", "CW": step = new_step(entry.line, CMD_WRITE, keyword == "CW");
          "R", "CR":       step = new_step(entry.line, CMD_READ, keyword == "CR");
          "RE":            step = new_step(entry.line, CMD_READ, 0);
          default:         step = new_step(entry.line, CMD_SYNC, 0);
        endcase
        step.command.addr         = value[0][APB_ADDR_W-1:0];
        step.command.data         = keyword == "RE" ? '0 : value[1][APB_DATA_W-1:0];
        step.command.mask         = value[2][APB_DATA_W-1:0];
        step.command.expect_error = keyword inside {"WE", "RE"};
        steps.push_back(step);
      end
      return error == "";
    endfunction

    local function chain_command_t new_step(input int line, input command_e kind, input bit buffer);
      chain_command_t step;
      step.buffer               = buffer;
      step.command.kind         = kind;
      step.command.line         = line;
      step.command.addr         = '0;
      step.command.data         = '0;
      step.command.other        = '0;
      step.command.mask         = '0;
      step.command.strb         = '1;
      step.command.expect_error = 0;
      step.command.count        = 0;
      step.command.memory       = 0;
      step.command.word         = 0;
      step.command.bit_index    = 0;
      step.command.first_beat   = 0;
      step.command.delay        = 0;
      return step;
    endfunction

    // The command line names the decoder in place of plusargs.txt
    function bit read_plusargs();
      string decoder_name;
      if (!super.read_plusargs()) return 0;
      decoder_name = "";
      foreach (options[i]) begin
        if (options[i].len() > 8 && options[i].substr(0, 7) == "decoder=")
          decoder_name = options[i].substr(8, options[i].len() - 1);
      end
      void'($value$plusargs("decoder=%s", decoder_name));
      if (decoder_name != "" && !set_decoder(decoder_name)) begin
        error = {"unknown decoder '", decoder_name, "'"};
        return 0;
      end
      return 1;
    endfunction

    local function bit set_decoder(input string decoder_name);
      if (decoder_name == "hdo_top") decoder = DECODER_OSD;
      else if (decoder_name == "hdo_grand_top") decoder = DECODER_GRAND;
      else return 0;
      return 1;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
