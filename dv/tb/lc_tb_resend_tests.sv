// Top-level tests of data that the peer may send again after a home die reset

package lc_tb_resend_tests_pkg;
  import lc_pkg::*;
  import lc_tb_pkg::*;
  import lc_tb_tests_pkg::*;
  import lc_tb_port_tests_pkg::*;
  import lc_tb_coh_pkg::*;
  import lc_tb_coh_tests_pkg::*;
  import lc_tb_coh4_tests_pkg::*;

  // One slot per frame in each direction, so an acknowledgement takes the
  // longest to come back
  localparam int ResendDomain = 3;
  localparam longint OutageCycles = 1000;
  localparam longint WireTimeout = 8000;
  localparam longint ResendTimeout = 40000;
  // A slot's packets reach the receiver's consumer six cycles after its beat
  // 0 arrives, which is PhyDelay + 2 after its beat 4 left. We drop the link
  // a few cycles later. The acknowledgement can only leave in a later slot.
  localparam int ReceivedAfter = PhyDelay + 8;

  class lc_tb_resend_tests extends lc_tb_coh4_tests;
    longint drop_cycle;
    longint back_cycle;
    int resends_seen;

    function new(int test_seed);
      super.new(test_seed);
    endfunction

    function bit owns_resend(string test_name);
      return test_name inside {"coh_resend_wb_d0", "coh_resend_wb_d1", "coh_resend_dirty_answer",
                               "coh_resend_merged_wb"};
    endfunction

    // Wire log

    function int find_packet(int die, bit [4:0] opcode, longint from, int line = -1,
                             int tracker = -1);
      foreach (envs[0].wire_log[i]) begin
        lc_tb_wire_t w;
        w = envs[0].wire_log[i];
        if (w.cycle < from || w.dir != die || w.opcode != opcode) continue;
        if (int'(envs[0].model.cfg[die].slot_owner[w.slot]) != ResendDomain) continue;
        if (line >= 0 && w.line != 22'(line)) continue;
        if (tracker >= 0 && w.tracker != 7'(tracker)) continue;
        return i;
      end
      return -1;
    endfunction

    task wait_packet(int die, bit [4:0] opcode, longint from, string what, output lc_tb_wire_t w,
                     output bit found, input int line = -1, input int tracker = -1);
      longint deadline;
      int index;
      deadline = cycle_now + WireTimeout;
      index = find_packet(die, opcode, from, line, tracker);
      while (index < 0 && cycle_now < deadline) begin
        @(tick);
        index = find_packet(die, opcode, from, line, tracker);
      end
      found = index >= 0;
      if (found) w = envs[0].wire_log[index];
      else tb_error($sformatf("%s: no opcode %0d from die%0d in a slot of domain %0d within %0d cycles",
                              what, opcode, die, ResendDomain, WireTimeout));
    endtask

    // Done packets and responses carry up to two returned tracker numbers
    function bit returns_tracker(lc_tb_wire_t w, bit [6:0] tracker);
      if (!(w.opcode inside {OpCohDone, OpCohRsp, OpCohRspDat})) return 1'b0;
      return (w.body[67] && w.body[66:60] == tracker) || (w.body[59] && w.body[58:52] == tracker);
    endfunction

    // Cycle in which the peer received the return of its tracker number, or -1
    function longint tracker_returned(int home, bit [6:0] tracker, longint from);
      foreach (envs[0].wire_log[i])
        if (envs[0].wire_log[i].cycle >= from && envs[0].wire_log[i].dir == home &&
            returns_tracker(envs[0].wire_log[i], tracker))
          return envs[0].wire_log[i].cycle + PhyDelay;
      return -1;
    endfunction

    function string trial_name(bit reset);
      string name;
      if (reset) name = "home reset in the outage";
      else name = "link back";
      return name;
    endfunction

    // Outage

    task link_down();
      drop_cycle = cycle_now;
      envs[0].phy_up = 1'b0;
    endtask

    // The link stays down until OutageCycles after the drop. Memory of the
    // home must never hold `forbidden` in that time, because the line is closed.
    task hold_outage(lc_tb_coh_entry e, int forbidden, string what, output bit seen);
      seen = 1'b0;
      while (cycle_now < drop_cycle + OutageCycles) begin
        @(tick);
        if (forbidden > 0 && !seen &&
            coh_env(0).model.memory_line(e.home, e.line) == e.data_of(forbidden)) begin
          seen = 1'b1;
          tb_error($sformatf("%s: die%0d wrote v%0d of line %06h to memory in cycle %0d, %0d cycles into the outage, while the line was closed",
                             what, e.home, forbidden, e.line, cycle_now, cycle_now - drop_cycle));
        end
      end
    endtask

    // Memory of the home holds `version` within `timeout` cycles
    task wait_memory(lc_tb_coh_entry e, int version, longint timeout, string what);
      longint deadline;
      deadline = cycle_now + timeout;
      while (cycle_now < deadline && coh_env(0).model.memory_line(e.home, e.line) != e.data_of(version))
        @(tick);
      if (coh_env(0).model.memory_line(e.home, e.line) != e.data_of(version))
        tb_error($sformatf("%s: memory of die%0d does not hold v%0d of line %06h %0d cycles on", what,
                           e.home, version, e.line, timeout));
    endtask

    task link_back();
      back_cycle = cycle_now;
      envs[0].phy_up = 1'b1;
      wait_link_up(2'b01, "link back after the outage");
    endtask

    // The home resets while the link is down, and the link comes back during
    // its reset. The survivor's resends wait at the home until the enable.
    task reset_home_in_outage(int home, output longint released);
      envs[0].mem_range_check[home] = 1'b0;
      envs[0].rst_n[home] = 1'b0;
      envs[0].init_seen[home] = 1'b0;
      envs[0].phy_up = 1'b1;
      wait_cycles(40);
      envs[0].model.die_reset(home, cycle_now);
      envs[0].rst_n[home] = 1'b1;
      released = cycle_now;
      std_tables(2'b01, 2'(1 << home), 1'b0);
      coh_regions(2'b01, 2'(1 << home));
      home_enable(2'b01, 2'(1 << home));
      envs[0].mem_range_check[home] = 1'b1;
      wait_link_up(2'b01, "home die reset");
    endtask

    // Both dies read the line, each read must return `version`, and both give it up
    task expect_reads(lc_tb_coh_entry e, int version, string what);
      lc_tb_coh_step s;
      for (int k = 0; k < 2; k++) begin
        int die;
        die = k == 0 ? e.home : 1 - e.home;
        if (e.state[die] == LC_MESI_M) run_op(0, die, OpWriteBack, e, s);
        else if (e.state[die] != LC_MESI_I) run_op(0, die, OpEvict, e, s);
        run_op(0, die, OpReadShared, e, s);
        if (!s.done || s.resp != RespOkay || !s.has_data)
          tb_error($sformatf("%s: die%0d read-shared of line %06h answered %s data %0d", what, die,
                             e.line, resp_name(s.resp), s.has_data));
        else if (s.data != e.data_of(version))
          tb_error($sformatf("%s: die%0d read-shared of line %06h returned v%0d, expected v%0d", what,
                             die, e.line, e.version_of(s.data), version));
      end
      for (int die = 0; die < 2; die++)
        if (e.state[die] != LC_MESI_I) run_op(0, die, OpEvict, e, s);
      figures.push_back($sformatf("%s: line %06h read v%0d from both dies", what, e.line, version));
    endtask

    // The local cluster of the home stores a new version and writes the line back
    task store_and_write_back(lc_tb_coh_entry e, output int version);
      lc_tb_coh_step s;
      run_op(0, e.home, OpStore, e, s);
      version = e.latest;
      run_op(0, e.home, OpWriteBack, e, s);
    endtask

    // Write-back of the peer, link down before COH_DONE reaches it

    // The peer takes L unique, stores v1 and writes it back. The home writes
    // v1 and sends COH_DONE, and the link goes down while that packet is on
    // its way. A read-unique of the home's own cluster must then wait. With
    // `reset` the home resets in the outage and the peer sends the
    // write-back again, otherwise the link comes back and the read-unique
    // gets v1.
    task resend_wb_trial(int home, bit reset);
      lc_tb_coh_entry e;
      lc_tb_coh_step wb;
      lc_tb_coh_step rd;
      lc_tb_wire_t w;
      bit found;
      int peer;
      int v1;
      int v2;
      longint start;
      longint deadline;
      longint released;
      bit written;
      string what;
      peer = 1 - home;
      e = fresh(0, ResendDomain, home);
      what = $sformatf("home die%0d, %s", home, trial_name(reset));
      make_state(0, peer, e, LC_MESI_M);
      v1 = e.latest;

      envs[0].wire_log.delete();
      start = cycle_now;
      wb = issue(0, peer, OpWriteBack, e, cycle_now + 1);
      wait_packet(peer, OpWriteBackPacket, start, {what, ", write-back"}, w, found, e.line);
      if (!found) return;
      deadline = cycle_now + WireTimeout;
      while (cycle_now < deadline && tracker_returned(home, w.tracker, start) < 0) @(tick);
      if (tracker_returned(home, w.tracker, start) < 0) begin
        tb_error($sformatf("%s: die%0d never returned tracker %0d of the write-back of line %06h",
                           what, home, w.tracker, e.line));
        return;
      end
      link_down();
      if (tracker_returned(home, w.tracker, start) <= drop_cycle || wb.done) begin
        tb_error($sformatf("%s: COH_DONE reached die%0d before the link went down", what, peer));
        return;
      end
      if (coh_env(0).model.memory_line(home, e.line) != e.data_of(v1))
        tb_error($sformatf("%s: die%0d returned the write-back's tracker number before memory held v%0d",
                           what, home, v1));

      // The line stays closed while the link is down
      rd = issue(0, home, OpReadUnique, e, cycle_now + 1);
      hold_outage(e, 0, what, written);
      if (rd.done) begin
        tb_error($sformatf("%s: die%0d read-unique of line %06h granted %s in cycle %0d, %0d cycles into the outage, before die%0d had COH_DONE of its write-back",
                           what, home, e.line, state_name(rd.state), rd.done_cycle,
                           rd.done_cycle - drop_cycle, peer));
        if (rd.resp == RespOkay && rd.state inside {LC_MESI_E, LC_MESI_M}) begin
          store_and_write_back(e, v2);
          wait_cycles(400);
        end
      end else begin
        figures.push_back($sformatf("%s: read-unique of line %06h still waiting %0d cycles into the outage",
                                    what, e.line, OutageCycles));
      end

      if (!reset) begin
        link_back();
        wait_steps('{rd, wb}, {what, ", read-unique after the outage"});
        if (!rd.done || !wb.done) return;
        if (wb.done_cycle < back_cycle)
          tb_error($sformatf("%s: die%0d write-back completed in cycle %0d, during the outage", what,
                             peer, wb.done_cycle));
        if (rd.resp != RespOkay || !rd.has_data)
          tb_error($sformatf("%s: read-unique after the outage answered %s data %0d", what,
                             resp_name(rd.resp), rd.has_data));
        else if (rd.data != e.data_of(v1))
          tb_error($sformatf("%s: read-unique after the outage returned v%0d, expected v%0d", what,
                             e.version_of(rd.data), v1));
        figures.push_back($sformatf("%s: read-unique granted %s with v%0d %0d cycles after the link came back",
                                    what, state_name(rd.state), e.version_of(rd.data),
                                    rd.done_cycle - back_cycle));
        expect_reads(e, e.latest, what);
        coh_quiet(2'b01, what);
        return;
      end

      reset_home_in_outage(home, released);
      wait_steps('{wb}, {what, ", resent write-back"}, ResendTimeout);
      if (find_packet(peer, OpWriteBackPacket, released, e.line) < 0)
        tb_error($sformatf("%s: die%0d did not send its write-back of line %06h again in the new session",
                           what, peer, e.line));
      else resends_seen++;
      recover(0, home);
      expect_reads(e, v1, what);
      coh_quiet(2'b01, what);
    endtask

    task test_resend_wb(int home);
      coh_start(2'b01);
      envs[0].log_wire_all = 1'b1;
      resend_wb_trial(home, 1'b0);
      resend_wb_trial(home, 1'b1);
      need(resends_seen > 0, "write-back sent again after the home die reset");
      coh_figures(0);
    endtask

    // Confirmation of the dirty answer after the outage. The grant, the store
    // and the write-back all stay on die 0, so domain 3 has nothing else for
    // die 1 in this trial. The first new slot of the domain that die 0
    // builds after the take must then be a header slot holding one
    // ANSWER_TAKEN with tracker field zero, queued after 80 cycles without
    // a new slot, and the line opens only once that slot's acknowledgement
    // is back, at least two PHY delays after it left.
    function void check_answer_taken(lc_tb_coh_entry e, lc_tb_wire_t answer, string what);
      bit [3:0] sent[$];
      int first;
      int packets;
      lc_tb_wire_t w;
      longint write_aw;
      first = -1;
      foreach (envs[0].wire_log[i]) begin
        bit resent;
        w = envs[0].wire_log[i];
        if (w.dir != 0 || int'(envs[0].model.cfg[0].slot_owner[w.slot]) != ResendDomain) continue;
        if (w.opcode == OpAnswerTaken && (w.tracker != '0 || w.body != '0))
          tb_error($sformatf("%s: die0 sent ANSWER_TAKEN in cycle %0d with tracker field %0d and body %018h, both must be zero",
                             what, w.cycle, w.tracker, w.body));
        // A slot sent again after the outage repeats a sequence number of the trial
        resent = 1'b0;
        foreach (sent[k]) if (sent[k] == w.seq) resent = 1'b1;
        if (w.cycle <= answer.cycle) sent.push_back(w.seq);
        else if (first < 0 && !resent) first = i;
      end
      if (first < 0) begin
        tb_error($sformatf("%s: die0 built no new slot of domain %0d after the dirty answer of home transaction %0d",
                           what, ResendDomain, answer.tracker));
        return;
      end

      w = envs[0].wire_log[first];
      packets = 0;
      foreach (envs[0].wire_log[i])
        if (envs[0].wire_log[i].dir == 0 && envs[0].wire_log[i].cycle == w.cycle) packets++;
      if (w.opcode != OpAnswerTaken || packets != 1)
        tb_error($sformatf("%s: die0's first new slot of domain %0d after the dirty answer (cycle %0d) holds %0d packets led by opcode %0d, expected ANSWER_TAKEN alone",
                           what, ResendDomain, w.cycle, packets, w.opcode));

      // The last write of the line is the held write-back, once memory holds v2
      write_aw = -1;
      if (coh_env(0).model.memory_line(0, e.line) == e.data_of(e.latest))
        foreach (envs[0].mem_aw_log[i])
          if (envs[0].mem_aw_log[i].die == 0 &&
              envs[0].mem_aw_log[i].addr == coh_env(0).model.mem_addr(0, e.line) &&
              envs[0].mem_aw_log[i].cycle > drop_cycle)
            write_aw = envs[0].mem_aw_log[i].cycle;
      if (write_aw >= 0 && write_aw < w.cycle + 2 * PhyDelay)
        tb_error($sformatf("%s: die0 wrote line %06h to memory in cycle %0d, before the acknowledgement of its ANSWER_TAKEN slot (cycle %0d) could return",
                           what, e.line, write_aw, w.cycle));
      figures.push_back($sformatf("%s: dirty answer of home transaction %0d confirmed by ANSWER_TAKEN in cycle %0d, %0d cycles after the link came back, line written in cycle %0d",
                                  what, answer.tracker, w.cycle, w.cycle - back_cycle, write_aw));
    endfunction

    // Dirty snoop answer, link down before its acknowledgement reaches the peer

    // The peer holds L in M with v1. The home's read-unique snoops it, the
    // dirty answer reaches the home, and the link goes down before the home's
    // acknowledgement of the answer's slot can reach the peer. The
    // read-unique is granted M with v1 during the outage, the home's cluster
    // stores v2 and writes L back, and that write-back must wait. With
    // `reset` the home then resets, losing v2, and the peer sends v1 as an
    // orphaned write-back, otherwise the link comes back and v2 is written.
    task resend_answer_trial(bit reset);
      lc_tb_coh_entry e;
      lc_tb_coh_step rd;
      lc_tb_wire_t answer;
      bit found;
      int v1;
      int v2;
      longint start;
      longint released;
      bit written;
      string what;
      e = fresh(0, ResendDomain, 0);
      what = $sformatf("dirty answer, %s", trial_name(reset));
      make_state(0, 1, e, LC_MESI_M);
      v1 = e.latest;

      envs[0].wire_log.delete();
      start = cycle_now;
      rd = issue(0, 0, OpReadUnique, e, cycle_now + 1);
      wait_packet(1, OpSnpRspDat, start, {what, ", snoop answer"}, answer, found);
      if (!found) return;
      wait_until(answer.cycle + ReceivedAfter);
      link_down();

      // The response is not delayed, so the grant comes during the outage
      wait_steps('{rd}, {what, ", read-unique during the outage"}, OutageCycles);
      if (!rd.done) return;
      expect_grant(rd, RespOkay, LC_MESI_M, 1, {what, ", read-unique of a dirty peer line"});
      store_and_write_back(e, v2);
      hold_outage(e, v2, what, written);
      if (!written)
        figures.push_back($sformatf("%s: granted M with v%0d %0d cycles into the outage, v%0d not written while the link was down",
                                    what, v1, rd.done_cycle - drop_cycle, v2));

      if (!reset) begin
        link_back();
        wait_memory(e, v2, WireTimeout, {what, ", held write-back after the outage"});
        check_answer_taken(e, answer, what);
        expect_reads(e, v2, what);
        coh_quiet(2'b01, what);
        return;
      end

      reset_home_in_outage(0, released);
      wait_memory(e, v1, ResendTimeout, {what, ", orphaned write-back"});
      if (find_packet(1, OpOrphanWb, released, e.line) < 0)
        tb_error($sformatf("%s: die1 sent no orphaned write-back of line %06h in the new session", what,
                           e.line));
      else resends_seen++;
      recover(0, 0);
      // v2 was lost with die 0, and the orphaned write-back is written over memory
      expect_reads(e, v1, what);
      coh_quiet(2'b01, what);
    endtask

    task test_resend_dirty_answer();
      coh_start(2'b01);
      envs[0].log_wire_all = 1'b1;
      envs[0].log_mem_aw = 1'b1;
      resend_answer_trial(1'b0);
      resend_answer_trial(1'b1);
      need(resends_seen > 0, "dirty answer sent again as an orphaned write-back after the home die reset");
      coh_figures(0);
    endtask

    // Snoop miss that takes the peer's held write-back

    // The peer holds L in M with v1. The home's read-unique snoops it, and
    // the peer writes L back as soon as the snoop is on the wire, so the
    // snoop misses and the home passes the write-back's data to its cluster.
    // The link goes down once the miss has reached the home, before the
    // return of the write-back's tracker number can reach the peer. The
    // home's cluster stores v2 and writes L back at once, and that write-back
    // must wait behind the peer's. With `reset` the home resets and the peer
    // sends v1 again, otherwise the link comes back and v2 is written.
    task resend_merged_trial(bit reset);
      lc_tb_coh_entry e;
      lc_tb_coh_step rd;
      lc_tb_coh_step wb;
      lc_tb_wire_t snoop;
      lc_tb_wire_t packet;
      lc_tb_wire_t miss;
      bit found;
      int v1;
      int v2;
      longint start;
      longint released;
      longint returned;
      bit written;
      string what;
      e = fresh(0, ResendDomain, 0);
      what = $sformatf("merged write-back, %s", trial_name(reset));
      make_state(0, 1, e, LC_MESI_M);
      v1 = e.latest;

      envs[0].wire_log.delete();
      start = cycle_now;
      rd = issue(0, 0, OpReadUnique, e, cycle_now + 1);
      wait_packet(0, OpSnpInv, start, {what, ", snoop"}, snoop, found, e.line);
      if (!found) return;
      wb = issue(0, 1, OpWriteBack, e, cycle_now + 1);
      wait_packet(1, OpWriteBackPacket, start, {what, ", write-back"}, packet, found, e.line);
      if (!found) return;
      wait_packet(1, OpSnpRsp, start, {what, ", snoop miss"}, miss, found, -1, snoop.tracker);
      if (!found) return;
      wait_until(miss.cycle + ReceivedAfter);
      link_down();
      returned = tracker_returned(0, packet.tracker, start);
      if (returned >= 0 && returned <= drop_cycle) begin
        tb_error($sformatf("%s: the return of the write-back's tracker number reached die1 in cycle %0d, before the link went down",
                           what, returned));
        return;
      end

      wait_steps('{rd}, {what, ", read-unique during the outage"}, OutageCycles);
      if (!rd.done) return;
      if (rd.resp != RespOkay || !rd.has_data)
        tb_error($sformatf("%s: read-unique that took the peer's write-back answered %s data %0d", what,
                           resp_name(rd.resp), rd.has_data));
      if (e.snoops[1] == 0 || e.snoop_cycle[1] < wb.present_cycle)
        tb_error($sformatf("%s: the snoop of line %06h did not meet the peer's write-back", what, e.line));
      store_and_write_back(e, v2);
      hold_outage(e, v2, what, written);
      if (!written)
        figures.push_back($sformatf("%s: granted %s with v%0d %0d cycles into the outage, v%0d not written while the link was down",
                                    what, state_name(rd.state), v1, rd.done_cycle - drop_cycle, v2));

      if (!reset) begin
        link_back();
        wait_steps('{wb}, {what, ", peer write-back after the outage"});
        wait_memory(e, v2, WireTimeout, {what, ", held write-back after the outage"});
        expect_reads(e, v2, what);
        coh_quiet(2'b01, what);
        return;
      end

      reset_home_in_outage(0, released);
      wait_steps('{wb}, {what, ", resent write-back"}, ResendTimeout);
      if (find_packet(1, OpWriteBackPacket, released, e.line) < 0)
        tb_error($sformatf("%s: die1 did not send its write-back of line %06h again in the new session",
                           what, e.line));
      else resends_seen++;
      recover(0, 0);
      expect_reads(e, v1, what);
      coh_quiet(2'b01, what);
    endtask

    task test_resend_merged_wb();
      coh_start(2'b01);
      envs[0].log_wire_all = 1'b1;
      resend_merged_trial(1'b0);
      resend_merged_trial(1'b1);
      need(resends_seen > 0, "merged write-back sent again after the home die reset");
      need(coh_env(0).model.snoop_on_busy[OpWriteBack] >= 2, "home snoop on a line with the peer's write-back outstanding");
      coh_figures(0);
    endtask

    task run_resend(string test_name);
      case (test_name)
        "coh_resend_wb_d0": test_resend_wb(0);
        "coh_resend_wb_d1": test_resend_wb(1);
        "coh_resend_dirty_answer": test_resend_dirty_answer();
        "coh_resend_merged_wb": test_resend_merged_wb();
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
    endtask
  endclass

endpackage
