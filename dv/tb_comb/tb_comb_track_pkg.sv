// =============================================================================
// tb_comb_track_pkg.sv : combining buffer packet tracker and entry table
// =============================================================================

package tb_comb_track_pkg;

  import hdo_comb_pkg::*;
  import tb_comb_pkg::*;

  // The class is named for its job rather than for the file
  /* verilator lint_off DECLFILENAME */

  // Follows every packet from the input stream, the acceptance probe, the
  // commit probe and the RELEASE accesses, and keeps the entry table that the
  // value and release rules give from those cycles.
  class tb_comb_tracker;
    tb_packet_t  packets     [         $];
    tb_input_t   waiting     [         $];
    int          flight      [         $];
    comb_entry_t entries     [COMB_PROCS];
    bit          frame_open;
    int          open_packet;
    int          frame_beat;
    int          last_commit;

    function new();
      clear();
    endfunction

    function void clear();
      packets.delete();
      waiting.delete();
      flight.delete();
      foreach (entries[p]) entries[p] = '0;
      frame_open  = 0;
      open_packet = -1;
      frame_beat  = 0;
      last_commit = -1;
    endfunction

    function int valid_count();
      int count;
      count = 0;
      foreach (entries[p]) count += int'(entries[p].valid);
      return count;
    endfunction

    local function void end_packet(input int id, input frame_error_e frame_error);
      packets[id].frame_error = frame_error;
      open_packet             = -1;
    endfunction

    // A beat taken on s_axis, in input order. Gives the frame errors that
    // this beat decides, one bit each for FRAME_SHORT to FRAME_CUT.
    function logic [2:0] take(input comb_beat_t beat, input longint cycle);
      tb_input_t        entry;
      tb_packet_t       packet;
      int               nb;
      logic       [2:0] decided;

      decided = '0;
      entry   = '{beat: beat, taken: cycle, packet: -1, index: 0, ends: 0};

      if (beat.user[0]) begin
        if (open_packet >= 0) begin
          end_packet(open_packet, FRAME_CUT);
          decided[FRAME_CUT-1] = 1'b1;
        end
        packet.job          = comb_job_t'(beat.user[COMB_TUSER_W-1:DOWN_W]);
        packet.entry        = ENTRY_INVALID;
        packet.copy         = COPY_NONE;
        packet.frame_error  = FRAME_OK;
        packet.trailing     = 0;
        packet.released     = 0;
        packet.sof_taken    = cycle;
        packet.admitted     = -1;
        packet.end_accepted = -1;
        packet.end_window   = -1;
        packet.committed    = -1;
        packets.push_back(packet);
        open_packet = packets.size() - 1;
        frame_open  = 1;
        frame_beat  = 0;
      end else if (frame_open) begin
        frame_beat++;
        if (open_packet < 0) packets[$].trailing = 1;
      end

      if (open_packet >= 0) begin
        entry.packet = open_packet;
        entry.index  = frame_beat;
        nb           = int'(packets[open_packet].job.nb_m1) + 1;
        if (frame_beat == nb - 1 || beat.last) begin
          entry.ends = 1;
          if (frame_beat < nb - 1) begin
            end_packet(open_packet, FRAME_SHORT);
            decided[FRAME_SHORT-1] = 1'b1;
          end else if (!beat.last) begin
            end_packet(open_packet, FRAME_NO_LAST);
            decided[FRAME_NO_LAST-1] = 1'b1;
          end else begin
            end_packet(open_packet, FRAME_OK);
          end
        end
      end
      if (beat.last) frame_open = 0;
      waiting.push_back(entry);
      return decided;
    endfunction

    // Acceptance of a beat token; empty when it matches the input stream
    function string accept(input bit first, input longint cycle, input int window,
                           output tb_input_t entry);
      int id;
      if (waiting.size() == 0) return "a beat token was accepted that s_axis did not carry";
      entry = waiting.pop_front();
      if (first !== entry.beat.user[0])
        return $sformatf("token first flag %b on a beat with SOF %b", first, entry.beat.user[0]);
      id = entry.packet;
      if (id < 0) return "";

      // Admission, the interlock and the entry decision
      if (entry.index == 0) begin
        if (packets[id].job.op inside {OP_COMBINE, OP_FINAL} && busy(packets[id].job.proc))
          return {
            "SOF admitted with a packet of its process in flight: ", job_text(packets[id].job)
          };
        packets[id].admitted = cycle;
        packets[id].entry = !entries[packets[id].job.proc].valid ? ENTRY_INVALID
                          : entries[packets[id].job.proc].nb_m1 == packets[id].job.nb_m1
                          ? ENTRY_SAME_NB : ENTRY_OTHER_NB;
        packets[id].copy = COPY_NONE;
        if (packets[id].job.op inside {OP_COMBINE, OP_FINAL})
          packets[id].copy = packets[id].entry == ENTRY_INVALID ? COPY_MISSING
                           : packets[id].entry == ENTRY_OTHER_NB ? COPY_MISMATCH : COPY_USED;
        flight.push_back(id);
      end
      if (entry.ends) begin
        packets[id].end_accepted = cycle;
        packets[id].end_window   = window;
      end
      return "";
    endfunction

    // Acceptance of the close of a packet cut by the SOF in the input register,
    // which must come in the first cycle that the SOF is there
    function string close(input longint cycle, input int window);
      int id;
      id = waiting.size() == 0 || waiting[0].index != 0 ? -1 : waiting[0].packet - 1;
      if (id < 0 || packets[id].frame_error != FRAME_CUT || packets[id].end_accepted >= 0)
        return "a close token was accepted with no packet cut by the SOF in the input register";
      if (cycle != waiting[0].taken + 1)
        return $sformatf(
            "close of packet %0d accepted %0d cycles after its SOF was taken, expected 1",
            id,
            cycle - waiting[0].taken
        );
      packets[id].end_accepted = cycle;
      packets[id].end_window   = window;
      return "";
    endfunction

    // Commit of the oldest packet in flight, and the entry it leaves
    function string commit(input comb_job_t job, input longint cycle);
      tb_packet_t  packet;
      comb_entry_t entry;
      string       seen;
      int          id;
      if (flight.size() == 0) return "a packet committed with none in flight";
      id     = flight.pop_front();
      packet = packets[id];
      seen   = job_text(job);
      if (job.proc != packet.job.proc || job.op != packet.job.op || job.nb_m1 != packet.job.nb_m1)
        return {"commit of ", seen, $sformatf(" where packet %0d is the oldest in flight", id)};
      if (packet.end_accepted < 0)
        return $sformatf("packet %0d committed before its end was accepted", id);
      if (cycle != packet.end_accepted + CommitDelay)
        return $sformatf(
            "packet %0d committed %0d cycles after its end was accepted, expected %0d",
            id,
            cycle - packet.end_accepted,
            CommitDelay
        );
      packets[id].committed = cycle;
      last_commit           = id;

      // Entry left by the commit
      entry                 = entries[packet.job.proc];
      if (packet.released || packet.job.op == OP_FINAL
          || packet.job.op != OP_PASS && packet.frame_error != FRAME_OK) begin
        entry = '0;
      end else if (packet.job.op != OP_PASS) begin
        entry.copies = packet.copy != COPY_USED ? COPIES_W'(1)
                     : entry.copies == COPIES_W'(COMB_COPIES_MAX) ? entry.copies
                     : entry.copies + COPIES_W'(1);
        entry.valid = 1'b1;
        entry.nb_m1 = packet.job.nb_m1;
      end
      entries[packet.job.proc] = entry;
      return "";
    endfunction

    // RELEASE access, taken after the admissions and commits of its cycle.
    // Gives the meetings seen.
    function logic [Meetings-1:0] release_access(input bit all, input logic [PROC_W-1:0] proc,
                                                 input longint cycle);
      logic [Meetings-1:0] meet;
      int                  youngest;
      int                  count;
      meet = '0;
      for (int p = 0; p < COMB_PROCS; p++) begin
        if (!all && p != int'(proc)) continue;
        youngest = -1;
        count    = 0;
        foreach (flight[i]) begin
          if (int'(packets[flight[i]].job.proc) == p) begin
            youngest = flight[i];
            count++;
          end
        end
        if (youngest < 0) entries[p] = '0;
        else packets[youngest].released = 1;
        if (count >= 2) meet[MeetTwo] = 1'b1;
        if (youngest >= 0 && packets[youngest].admitted == cycle) meet[MeetAdmit] = 1'b1;
        if (last_commit >= 0 && packets[last_commit].committed == cycle
            && int'(packets[last_commit].job.proc) == p)
          meet[MeetCommit] = 1'b1;
      end
      if (!all && last_commit >= 0 && packets[last_commit].committed == cycle
          && packets[last_commit].job.proc != proc)
        meet[MeetOther] = 1'b1;
      return meet;
    endfunction

    local function bit busy(input logic [PROC_W-1:0] proc);
      foreach (flight[i]) if (packets[flight[i]].job.proc == proc) return 1;
      return 0;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
