// =============================================================================
// tb_comb_commands.svh : stim commands of the combining buffer testbench
// =============================================================================

// Included in the body of each combining buffer testbench that replays a case,
// after tb_comb_bench.svh, whose components and scoreboard it drives.

  // ---------------------------------------------------------------------------
  // Case commands
  // ---------------------------------------------------------------------------
  // The source's idle output follows its queue through a continuous assign,
  // which a change of the queue alone does not update, so the queue is read
  task automatic wait_taken();
    while (u_source.queue.size() != 0 || s_axis_tvalid) @(negedge clk);
  endtask

  // The first command after a reset starts at once
  task automatic queue_beats(input comb_beat_t beats[$]);
    if (!prompt) @(negedge clk);
    foreach (beats[b]) u_source.queue_beat(beats[b]);
    if (prompt) u_source.present_next();
    prompt = 0;
  endtask

  task automatic apb_command(input command_t command);
    logic [APB_DATA_W-1:0] read_data;
    logic                  error;
    if (!prompt) @(negedge clk);
    prompt = 0;
    u_apb.post(command.kind == CMD_WRITE, command.addr, command.data, command.strb);
    u_apb.collect(read_data, error);
    check_response(command, read_data, error);
  endtask

  function automatic void check_response(input command_t command,
                                         input logic [APB_DATA_W-1:0] read_data, input logic error);
    string where;
    where = command.line > 0 ? $sformatf("stim.txt line %0d", command.line) : "release sweep";
    where =
        $sformatf("%s: %s %03h", where, command.kind == CMD_WRITE ? "write" : "read", command.addr);
    if (error !== command.expect_error)
      fail($sformatf("%s gave PSLVERR %b, expected %b", where, error, command.expect_error));
    else if (command.kind == CMD_READ && command.expect_error && read_data !== '0)
      fail($sformatf("%s gave %08h with PSLVERR, expected zero", where, read_data));
    else if (command.kind == CMD_READ && !command.expect_error
           && (read_data & command.mask) !== (command.data & command.mask))
      fail($sformatf(
           "%s gave %08h, expected %08h under mask %08h",
           where,
           read_data,
           command.data,
           command.mask
           ));
  endfunction

  task automatic run_commands();
    command_t command;
    comb_beat_t beats[$];
    foreach (test_case.commands[i]) begin
      command = test_case.commands[i];

      // An XE starts once the beats ahead of it are queued, because its reset
      // point can come before they are all taken
      if (command.kind != CMD_FRAME && !test_case.at_edge(command)) wait_taken();
      case (command.kind)
        CMD_FRAME: begin
          test_case.run_beats(command, beats);
          queue_beats(beats);
        end
        CMD_WRITE, CMD_READ: apb_command(command);
        CMD_SYNC: wait_out();
        CMD_WAIT: repeat (command.count) @(negedge clk);
        CMD_FLIP: flip_bit(command);
        CMD_RESET: apply_reset(command);
        default: begin
          @(negedge clk);
          steady = command.data[0];
        end
      endcase
      if (command.kind != CMD_RESET) prompt = 0;
    end
  endtask
