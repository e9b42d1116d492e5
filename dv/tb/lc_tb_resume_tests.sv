// Top-level tests of link outages past the timeout, and of revoking table switches

package lc_tb_resume_tests_pkg;
  import lc_pkg::*;
  import lc_tb_pkg::*;
  import lc_tb_sem_pkg::*;
  import lc_tb_tests_pkg::*;
  import lc_tb_port_tests_pkg::*;
  import lc_tb_coh_pkg::*;
  import lc_tb_coh_tests_pkg::*;
  import lc_tb_sem_tests_pkg::*;
  import lc_tb_reconf_tests_pkg::*;
  import lc_tb_reconf2_tests_pkg::*;

  localparam int OutageTimeout = 3000;
  localparam int LongOutage = 4500;
  localparam int ShortOutage = 1200;
  // A die sees a loss of the peer's PHY only after 16 failed slots, and the
  // answers at the timeout then leave one per response turn of the domain
  localparam int TimeoutSlack = 400;
  localparam bit [15:0] TimeoutPage = 16'h7000;
  localparam int TimedWrites = 8;
  localparam int TimedReads = 16;
  localparam bit [31:0] IrqSessionTimeout = 32'h20;

  function automatic string side_name(int side);
    return side < 0 ? "both PHYs" : $sformatf("the PHY of die %0d", side);
  endfunction

  class lc_tb_resume_tests extends lc_tb_reconf2_tests;
    bit [31:0] status_before[2][2];
    longint down_cycle;
    longint up_cycle;
    lc_tb_coh_step all_steps[$];
    int all_dies[$];

    function new(int test_seed);
      super.new(test_seed);
    endfunction

    function bit owns_resume(string test_name);
      return test_name inside {"resume_coh_outage_d0", "resume_coh_outage_d1", "resume_short_outage",
                               "resume_noncoh_timeout", "resume_recall_wb", "resume_peer_reset_inflight",
                               "switch_revoke_refused", "switch_grant_only"};
    endfunction

    // Outages
    task link_drop(int side);
      down_cycle = cycle_now + 1;
      if (side < 0) envs[0].phy_up = 1'b0;
      else envs[0].phy_side_down[side] = 1'b1;
    endtask

    task link_restore(int side);
      if (side < 0) envs[0].phy_up = 1'b1;
      else envs[0].phy_side_down[side] = 1'b0;
      up_cycle = cycle_now;
      wait_link_up(2'b01, $sformatf("outage of %s", side_name(side)));
    endtask

    task outage_setup();
      cfg_write(2'b01, 2'b11, RegLinkdownTimeout, 32'(OutageTimeout));
      cfg_write(2'b01, 2'b11, RegIrqStatus, 32'hFF);
      read_regs(2'b01, 2'b11, RegStatus, status_before);
    endtask

    // Both dies out of UP while the PHY is down
    task expect_link_down(string what);
      bit [2:0] state[2];
      link_state(0, state);
      for (int die = 0; die < 2; die++)
        if (state[die] == 3'(LinkUp)) tb_error($sformatf("%s: die%0d still UP during the outage", what, die));
    endtask

    // The session resumes: same session number, and the timeout interrupt
    // only after an outage past LINKDOWN_TIMEOUT
    task expect_resumed(bit timed_out, string what);
      bit [31:0] status[2][2];
      bit [31:0] irq[2][2];
      read_regs(2'b01, 2'b11, RegStatus, status);
      read_regs(2'b01, 2'b11, RegIrqStatus, irq);
      for (int die = 0; die < 2; die++) begin
        if (status[0][die][15:8] != status_before[0][die][15:8])
          tb_error($sformatf("%s: die%0d session %0d after the outage, %0d before, expected the session to resume",
                             what, die, status[0][die][15:8], status_before[0][die][15:8]));
        if ((irq[0][die][5] != timed_out))
          tb_error($sformatf("%s: die%0d IRQ_STATUS %08h, session timeout bit expected %0d", what, die,
                             irq[0][die], timed_out));
      end
      cfg_write(2'b01, 2'b11, RegIrqStatus, 32'hFF);
    endtask

    // Every answered coherent step of both dies, with its die
    function void collect_steps();
      all_steps.delete();
      all_dies.delete();
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++) begin
          lc_tb_coh_agent agent;
          agent = coh_env(0).agents[die][d];
          foreach (agent.log[i]) begin
            all_steps.push_back(agent.log[i]);
            all_dies.push_back(die);
          end
        end
    endfunction

    // Every coherent request answered OKAY: nothing here is denied, and
    // an outage never ends a coherent request
    function int coh_errors(string what);
      int bad;
      bad = 0;
      collect_steps();
      foreach (all_steps[i]) begin
        lc_tb_coh_step s;
        int die;
        s = all_steps[i];
        die = all_dies[i];
        if (!s.done || s.skipped || s.resp == RespOkay) continue;
        bad++;
        if (bad <= 3)
          tb_error($sformatf("%s: die%0d %s answered %s in cycle %0d (link down in cycle %0d)", what,
                             die, s.describe(), resp_name(s.resp), s.done_cycle, down_cycle));
      end
      return bad;
    endfunction

    // Coherent requests outstanding now, those to the peer alone if asked
    function int coh_in_flight(bit remote_only);
      int count;
      count = 0;
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++) begin
          lc_tb_coh_agent agent;
          agent = coh_env(0).agents[die][d];
          foreach (agent.outstanding[t])
            if (!remote_only || agent.outstanding[t].entry.home != die) count++;
        end
      return count;
    endfunction

    // Test: random coherent traffic on both dies, one PHY down past the timeout
    task test_coh_outage(int side);
      int in_flight;
      int answered_late;
      coh_start(2'b01);
      outage_setup();
      envs[0].mem_jitter = 1'b1;
      random_traffic(0, 400, 24, 30);
      wait_cycles(3000);

      link_drop(side);
      in_flight = coh_in_flight(1);
      wait_cycles(400);
      expect_link_down("coherent outage");
      wait_cycles(LongOutage - 400);
      link_restore(side);
      expect_resumed(1'b1, "coherent outage");

      coh_quiet(2'b01, "random coherent traffic across the outage", 400000);
      void'(coh_errors("coherent outage"));
      answered_late = 0;
      collect_steps();
      foreach (all_steps[i]) begin
        lc_tb_coh_step s;
        int die;
        s = all_steps[i];
        die = all_dies[i];
        if (s.op != OpStore && s.accept_cycle >= 0 && s.accept_cycle < down_cycle &&
            s.done_cycle > up_cycle && s.entry.home != die)
          answered_late++;
      end
      need(in_flight > 0, $sformatf("coherent requests to the peer in flight as %s fell (%0d)", side_name(side),
                                    in_flight));
      need(answered_late > 0, $sformatf("coherent requests to the peer answered after the link returned (%0d)",
                                        answered_late));
      need_traffic(0, 1000);
      coh_figures(0);
    endtask

    // Test: an outage shorter than the timeout, coherent and non-coherent
    // traffic together, loses nothing and raises no timeout
    task test_short_outage();
      lc_tb_gen g;
      int in_flight;
      coh_start(2'b01);
      outage_setup();
      random_traffic(0, 250, 24, 30);
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++) begin
          g = make_gen(0, die, d, stream_seed(die, d, 31));
          g.count = 40;
          g.single_line = 1'b1;
          g.remote_percent = 70;
          g.gap_min = 10;
          g.gap_max = 60;
          g.start = cycle_now;
          g.run();
        end
      wait_cycles(2500);
      for (int round = 0; round < 2; round++) begin
        link_drop(round);
        if (round == 0) in_flight = coh_in_flight(1);
        wait_cycles(ShortOutage);
        expect_link_down("short outage");
        link_restore(round);
        expect_resumed(1'b0, $sformatf("short outage of %s", side_name(round)));
        wait_cycles(1500);
      end
      wait_idle(2'b01, 100000, "non-coherent traffic across short outages");
      coh_quiet(2'b01, "coherent traffic across short outages", 400000);
      void'(coh_errors("short outage"));
      need(in_flight > 0, $sformatf("coherent requests to the peer in flight at the outage (%0d)", in_flight));
      need_traffic(0, 500);
      coh_figures(0);
    endtask

    function bit [15:0] page_of(int die, bit [47:0] addr);
      bit [47:0] offset;
      offset = addr - envs[0].model.cfg[die].window_base;
      return offset[27:12];
    endfunction

    // Line offset of a window address, as request packets carry it
    function bit [21:0] line_offset(int die, bit [47:0] addr);
      bit [47:0] offset;
      offset = addr - envs[0].model.cfg[die].window_base;
      return offset[27:6];
    endfunction

    // Die 0's tracker numbers on the wire: a request opens its tracker and
    // the peer's response closes it. A request of another line on a tracker
    // still open is a reuse before the late response arrived. Replayed slots
    // log the same packet twice, which counts once. The monitor logs a slot
    // as it is sent, so slots sent during the outage, which never arrive,
    // are left out.
    function int check_tracker_reuse(output int late_closed);
      bit [21:0] open_line[bit [6:0]];
      longint open_cycle[bit [6:0]];
      int reused;
      reused = 0;
      late_closed = 0;
      foreach (envs[0].wire_log[i]) begin
        lc_tb_wire_t w;
        w = envs[0].wire_log[i];
        if (w.cycle >= down_cycle && w.cycle < up_cycle) continue;
        if (w.dir == 0 && w.opcode inside {OpRd, OpWr, OpWmask}) begin
          if (open_line.exists(w.tracker) && open_line[w.tracker] != w.line) begin
            reused++;
            if (reused <= 3)
              tb_error($sformatf("tracker %0d sent for line %06h in cycle %0d while its request for line %06h had no response",
                                 w.tracker, w.line, w.cycle, open_line[w.tracker]));
          end
          if (!open_line.exists(w.tracker) || open_line[w.tracker] != w.line) open_cycle[w.tracker] = w.cycle;
          open_line[w.tracker] = w.line;
        end else if (w.dir == 1 && w.opcode inside {OpRdRsp, OpWrRsp} && open_line.exists(w.tracker)) begin
          if (w.cycle > up_cycle && open_cycle[w.tracker] < down_cycle) late_closed++;
          open_line.delete(w.tracker);
        end
      end
      return reused;
    endfunction

    // Test: non-coherent requests of domain 1 outstanding at a link-down timeout
    task test_noncoh_timeout();
      lc_tb_txn first[$];
      lc_tb_txn old[$];
      lc_tb_txn late[$];
      lc_tb_txn again[$];
      lc_tb_txn checks[$];
      int timed_out;
      int waited;
      int late_closed;
      longint start;
      bring_up(2'b01);
      std_tables(2'b01);
      outage_setup();
      envs[0].log_wire_all = 1'b1;

      // Known contents in every line first
      for (int k = 0; k < TimedWrites + TimedReads; k++) begin
        lc_tb_txn t;
        t = make_txn(0, 1, 1'b1, window_addr(0, 1, TimeoutPage + 16'(k)), 4, 3'd4, BurstIncr, 4'd1);
        envs[0].push(t);
        first.push_back(t);
      end
      wait_txns(first, 20000, "first writes");

      // Writes and reads to the peer, the link falling while they are on their way
      start = cycle_now + 4;
      for (int k = 0; k < TimedWrites + TimedReads; k++) begin
        lc_tb_txn t;
        t = make_txn(0, 0, k < TimedWrites, window_addr(0, 0, TimeoutPage + 16'(k)), 4, 3'd4, BurstIncr,
                     4'd1);
        t.not_before = start + 6 * k;
        t.session_risk = 1'b1;
        envs[0].push(t);
        old.push_back(t);
      end
      wait_until(start + 150);
      link_drop(1);
      wait_cycles(OutageTimeout + TimeoutSlack + 100);
      expect_link_down("non-coherent timeout");

      // Requests handed to the link complete with SLVERR at the timeout,
      // and the rest wait in their trackers
      timed_out = 0;
      waited = 0;
      foreach (old[i]) begin
        if (old[i].done_cycle < 0) begin
          waited++;
          continue;
        end
        if (old[i].done_cycle < down_cycle) continue;
        if (old[i].resp != RespSlverr)
          tb_error($sformatf("%s answered %s in cycle %0d with the link down since cycle %0d", old[i].describe(),
                             resp_name(old[i].resp), old[i].done_cycle, down_cycle));
        else if (old[i].done_cycle < down_cycle + OutageTimeout - 16 ||
                 old[i].done_cycle > down_cycle + OutageTimeout + TimeoutSlack)
          tb_error($sformatf("%s answered SLVERR %0d cycles after the link fell, timeout %0d", old[i].describe(),
                             old[i].done_cycle - down_cycle, OutageTimeout));
        else begin
          timed_out++;
          late.push_back(old[i]);
        end
      end
      expect_field(0, 0, RegIrqStatus, IrqSessionTimeout, IrqSessionTimeout, "IRQ_STATUS.session_timeout on die0");

      // The peer changes the lines of the timed-out reads in its own memory meanwhile
      foreach (late[i]) begin
        lc_tb_txn t;
        if (late[i].write) continue;
        t = make_txn(0, 1, 1'b1, window_addr(0, 1, page_of(0, late[i].addr)), 4, 3'd4, BurstIncr, 4'd1);
        envs[0].push(t);
        checks.push_back(t);
      end
      wait_txns(checks, 5000, "peer's local writes during the outage");

      // Same AXI IDs and lines again from the cycle the link returns, so
      // they queue right behind the replayed requests whose answers were lost
      envs[0].phy_side_down[1] = 1'b0;
      up_cycle = cycle_now;
      while (!(envs[0].tx_up[0] && envs[0].tx_up[1]) && cycle_now < up_cycle + LinkUpTimeout) @(tick);
      up_cycle = cycle_now;
      foreach (late[i]) begin
        lc_tb_txn t;
        t = make_txn(0, 0, late[i].write, late[i].addr, 4, 3'd4, BurstIncr, 4'd1);
        t.id = late[i].id;
        envs[0].push(t);
        again.push_back(t);
      end
      wait_link_up(2'b01, "non-coherent timeout");
      expect_resumed(1'b1, "non-coherent timeout");

      // A write answered by the late B of its predecessor would not be in
      // memory yet when the peer reads the line right after that B
      checks.delete();
      begin
        bit handled[$];
        int pending;
        longint deadline;
        foreach (again[i]) handled.push_back(1'b0);
        deadline = cycle_now + 20000;
        do begin
          @(tick);
          pending = 0;
          foreach (again[i]) begin
            if (again[i].done_cycle < 0) pending++;
            else if (!handled[i]) begin
              handled[i] = 1'b1;
              if (again[i].write) begin
                lc_tb_txn t;
                t = make_txn(0, 1, 1'b0, window_addr(0, 1, page_of(0, again[i].addr)), 4, 3'd4, BurstIncr,
                             4'd1);
                envs[0].push(t);
                checks.push_back(t);
              end
            end
          end
        end while (pending > 0 && cycle_now < deadline);
      end
      wait_txns(again, 1000, "requests reusing the AXI IDs of timed-out ones");
      foreach (again[i])
        if (again[i].resp != RespOkay)
          tb_error($sformatf("%s with the link up answered %s", again[i].describe(), resp_name(again[i].resp)));
      wait_idle(2'b01, 40000, "reads after the writes");
      foreach (old[i])
        if (old[i].done_cycle > down_cycle + OutageTimeout + TimeoutSlack && old[i].resp != RespOkay)
          tb_error($sformatf("%s, waiting in its tracker at the timeout, answered %s after the link returned",
                             old[i].describe(), resp_name(old[i].resp)));

      // Every line read back from both dies
      checks.delete();
      for (int k = 0; k < TimedWrites + TimedReads; k++)
        for (int die = 0; die < 2; die++) begin
          lc_tb_txn t;
          t = make_txn(0, die, 1'b0, window_addr(0, die, TimeoutPage + 16'(k)), 4, 3'd4, BurstIncr, 4'd1);
          envs[0].push(t);
          checks.push_back(t);
        end
      wait_txns(checks, 40000, "read-back");

      need(check_tracker_reuse(late_closed) == 0, "no tracker reused before its late response");
      need(timed_out > 0, $sformatf("requests answered SLVERR at the timeout (%0d of %0d)", timed_out, old.size()));
      need(late_closed > 0, $sformatf("late responses of timed-out trackers after the link returned (%0d)",
                                      late_closed));
      figures.push_back($sformatf("%0d requests answered SLVERR at the timeout, %0d waited for the link, %0d reused AXI IDs",
                                  timed_out, waited, again.size()));
    endtask

    // Test: die 1 writes back a dirty line homed on die 0 as the link falls
    // past the timeout, and die 0 changes the line's page tag during the outage
    task test_recall_wb();
      lc_tb_coh_step s;
      coh_start(2'b01);
      read_only_label(2'b01);
      outage_setup();
      for (int trial = 0; trial < 4; trial++) begin
        lc_tb_coh_entry e;
        lc_tb_coh_step wb;
        bit [31:0] status;
        e = line_of(0, 2, 0, 5000 + 64 * trial);
        make_state(0, 1, e, LC_MESI_M);
        wb = issue(0, 1, OpWriteBack, e, cycle_now + 1);
        wait_cycles(2 + 5 * trial);
        link_drop(trial % 2);
        wait_cycles(200);
        set_page_tag(0, 0, e.line[21:6], 8'd200);
        wait_cycles(LongOutage - 200);
        read_reg(0, 0, RegRecallStatus, status);
        figures.push_back($sformatf("trial %0d: write-back %s at the end of the outage, RECALL_STATUS.tag %0d",
                                    trial, wb.done ? "answered" : "open", status[0]));
        link_restore(trial % 2);
        expect_resumed(1'b1, $sformatf("trial %0d", trial));
        wait_steps('{wb}, "write-back across the outage", 40000);
        wait_recall_idle(0, 0);
        if (wb.done && wb.done_cycle < down_cycle)
          tb_error($sformatf("trial %0d: write-back answered in cycle %0d, before the link fell", trial,
                             wb.done_cycle));
        read_back(0, e);
        set_page_tag(0, 0, e.line[21:6], 8'd0);
        read_back(0, e);
      end
      coh_quiet(2'b01, "recall across an outage");
      void'(coh_errors("recall across an outage"));
      need(recalls_started > 0, $sformatf("tag recalls started during the outage (%0d)", recalls_started));
      coh_figures(0);
    endtask

    // Test: die 1 resets with die 0's read-unique of a die 1 line delivered to
    // it and die 0's home waiting for its snoop answer on a die 0 line
    task test_peer_reset_inflight();
      int delivered;
      int snooped;
      coh_start(2'b01);
      envs[0].log_wire_all = 1'b1;
      delivered = 0;
      snooped = 0;
      for (int trial = 0; trial < 8; trial++) begin
        lc_tb_coh_step remote;
        lc_tb_coh_step local_read;
        lc_tb_coh_entry x;
        lc_tb_coh_entry y;
        longint issued;
        bit seen;
        x = fresh(0, 1, 1);
        y = fresh(0, 1, 0);
        make_state(0, 1, y, LC_MESI_M);
        envs[0].wire_log.delete();
        issued = cycle_now;
        remote = issue(0, 0, OpReadUnique, x, cycle_now + 1);
        local_read = issue(0, 0, OpReadUnique, y, cycle_now + 1 + trial % 4);
        wait_cycles(40 + 6 * trial);

        // Both are on their way: the read-unique at the peer, the snoop sent
        seen = 1'b0;
        foreach (envs[0].wire_log[i])
          if (envs[0].wire_log[i].dir == 0 && envs[0].wire_log[i].opcode == OpRdUnique &&
              envs[0].wire_log[i].line == x.line && envs[0].wire_log[i].cycle + PhyDelay < cycle_now)
            seen = 1'b1;
        if (seen && !remote.done) delivered++;
        if (y.snoop_cycle[1] > issued && !local_read.done) snooped++;
        reset_die(0, 1);
        wait_steps('{remote, local_read}, $sformatf("trial %0d: requests across the peer reset", trial), 40000);
        if (remote.done && !remote.skipped && remote.resp != RespOkay &&
            (remote.state != LC_MESI_I || remote.has_data))
          tb_error($sformatf("trial %0d: %s ended by the reset answered %s %s data %0d, expected I without data",
                             trial, remote.describe(), resp_name(remote.resp), state_name(remote.state),
                             remote.has_data));
        if (local_read.done && !local_read.skipped && local_read.resp != RespOkay)
          tb_error($sformatf("trial %0d: %s answered %s, expected OKAY with the reset peer taken as invalid", trial,
                             local_read.describe(), resp_name(local_read.resp)));
        recover(0, 1);
        coh_quiet(2'b01, $sformatf("trial %0d after the peer reset", trial));
        read_back(0, x);
        read_back(0, y);
      end
      coh_quiet(2'b01, "peer resets with requests in flight");
      need(delivered > 0, $sformatf("peer reset with a read-unique delivered to it and unanswered (%0d of 8)",
                                    delivered));
      need(snooped > 0, $sformatf("peer reset with the home's snoop of it unanswered (%0d of 8)", snooped));
      coh_figures(0);
    endtask

    // Dirty lines of domain 1's regions on both dies, for both homes
    task dirty_lines(int base);
      revoke_lines.delete();
      for (int home = 0; home < 2; home++)
        for (int k = 0; k < 4; k++) begin
          lc_tb_coh_entry e;
          e = line_of(0, Loser, home, base + 8 * home + k);
          make_state(0, k % 2, e, LC_MESI_M);
          revoke_lines.push_back(e);
        end
    endtask

    // An arm on both dies, each answered PSLVERR or not as expected
    task arm_expect(bit refused, int count, string what);
      bit [31:0] now;
      bit [31:0] epoch;
      longint seen;
      longint boundary;
      sw.epoch_now(now);
      epoch = now + 22;
      if (!refused) begin
        for (int die = 0; die < 2; die++) sw.arm(2'b01, die, epoch);
        sw.settle_switch(2'b01, epoch, seen, boundary);
        sw.wait_epoch(epoch + 1, seen);
        wait_cycles(PhyDelay + 24);
        for (int die = 0; die < 2; die++) sw.expect_status(0, die, -1, count, what);
        return;
      end
      for (int die = 0; die < 2; die++) begin
        sw.expect_write(2'b01, die, RegSwitchEpoch, epoch, 1'b0, "SWITCH_EPOCH");
        sw.expect_write(2'b01, die, RegSwitchCtrl, 32'h1, 1'b1, what);
        sw.expect_status(0, die, 6, count, what);
      end
      sw.clear_log(2'b01, 2'b11);
      wait_cycles(16 * 80);
      for (int die = 0; die < 2; die++) sw.expect_status(0, die, 6, count, {what, ", later"});
    endtask

    // Label 2 of partition 1 holds every confidentiality bit and no
    // integrity bit, like the page label of the test pages (tag 60), so
    // partition 1 reads and writes them. Taking confidentiality bit 0 from
    // it, in label 2 itself or by moving partition 1 to label 21, takes both.
    // Every other partition has label 0, which reads and writes neither label
    // before or after, so only domain 1's regions are revoked.
    task revoke_kind(int kind, bit revoke);
      if (kind == 0) sw.shadow_write(2'b01, 2'b11, RegLabel + 16'd4 * 16'd2, revoke ? 32'hFFFE_0000 : 32'hFFFF_0000);
      else sw.shadow_write(2'b01, 2'b11, RegPartition + 16'd4, {1'b1, 21'd0, 2'(Loser), revoke ? 8'd21 : 8'd2});
    endtask

    // Test: label and partition switches that take domain 1's permissions
    // on its coherent pages, refused until both homes have recalled its regions
    task test_switch_revoke_refused();
      lc_tb_coh_step s;
      int switches;
      coh_start(2'b01);
      sw.clear_log(2'b01, 2'b11);
      cfg_write(2'b01, 2'b11, RegLabel + 16'd4 * 16'd2, 32'hFFFF_0000);
      cfg_write(2'b01, 2'b11, RegLabel + 16'd4 * 16'd21, 32'hFFFE_0000);
      cfg_write(2'b01, 2'b11, RegLabel + 16'd4 * 16'd60, 32'hFFFF_0000);
      for (int home = 0; home < 2; home++) set_page_tag(0, home, coh_page(Loser, home, 7000), 8'd60);
      for (int home = 0; home < 2; home++) wait_recall_idle(0, home);
      switches = 0;
      for (int kind = 0; kind < 2; kind++) begin
        dirty_lines(7000 + 16 * kind);
        wait_not_busy(2'b01);
        revoke_kind(kind, 1'b1);
        arm_expect(1'b1, switches, $sformatf("%s switch that revokes, without a region recall", kind_name(kind)));

        // The refusal changed nothing, so the dirty lines are still there and
        // can be written again
        foreach (revoke_lines[i]) begin
          if (revoke_lines[i].state[i%2] != LC_MESI_M)
            tb_error($sformatf("%s: line lost its M state after the refusal: %s", kind_name(kind),
                               revoke_lines[i].describe()));
          run_op(0, i % 2, OpStore, revoke_lines[i], s);
        end

        // Die 1 still refuses with only die 0's region recalled
        region_recall(0, kind_name(kind));
        begin
          bit [31:0] now;
          sw.epoch_now(now);
          sw.expect_write(2'b01, 1, RegSwitchEpoch, now + 22, 1'b0, "SWITCH_EPOCH");
          sw.expect_write(2'b01, 1, RegSwitchCtrl, 32'h1, 1'b1, "arm of die 1 with its own region not recalled");
          sw.expect_status(0, 1, 6, switches, "arm of die 1 with its own region not recalled");
          sw.clear_log(2'b01, 2'b10);
        end
        region_recall(1, kind_name(kind));
        coh_quiet(2'b01, {kind_name(kind), " region recalls of dirty lines"});
        switches++;
        arm_expect(1'b0, switches, $sformatf("%s switch after the region recalls", kind_name(kind)));

        // Partition 1 can neither read nor write the recalled lines now
        foreach (revoke_lines[i])
          for (int op = 0; op < 2; op++) begin
            run_op(0, i % 2, op ? OpReadShared : OpReadUnique, revoke_lines[i], s);
            if (s.resp == RespOkay || s.state != LC_MESI_I || s.has_data)
              tb_error($sformatf("%s switch: %s after the revocation answered %s %s data %0d", kind_name(kind),
                                 s.describe(), resp_name(s.resp), state_name(s.state), s.has_data));
          end

        // Back to the first tables, again after recalls, and every line
        // still holds its last write
        wait_not_busy(2'b01);
        revoke_kind(kind, 1'b0);
        for (int home = 0; home < 2; home++) region_recall(home, {kind_name(kind), " restored"});
        switches++;
        switch_now(2'b01, switches, {kind_name(kind), " restored"});
        foreach (revoke_lines[i]) read_back(0, revoke_lines[i]);
      end
      coh_quiet(2'b01, "revoking switches");
      coh_figures(0);
    endtask

    // Test: a switch that only grants is taken without a region recall,
    // with dirty lines of every domain on both dies
    task test_switch_grant_only();
      int switches;
      coh_start(2'b01);
      sw.clear_log(2'b01, 2'b11);

      // Label 50 names no partition and is the page label of one page of
      // domain 1's region on each home. Readable by nobody before traffic starts.
      cfg_write(2'b01, 2'b11, RegLabel + 16'd4 * 16'd50, 32'h0001_0000);
      for (int home = 0; home < 2; home++) set_page_tag(0, home, coh_page(Loser, home, 7600), 8'd50);
      for (int home = 0; home < 2; home++) wait_recall_idle(0, home);
      switches = 0;
      dirty_lines(7400);

      // Label 50 loses its confidentiality bit, so reads of its pages are
      // granted to every partition and no write is taken
      wait_not_busy(2'b01);
      sw.shadow_write(2'b01, 2'b11, RegLabel + 16'd4 * 16'd50, 32'h0);
      switches++;
      arm_expect(1'b0, switches, "label switch that only grants");

      // Partition 13 was invalid and becomes a second partition of domain 1
      wait_not_busy(2'b01);
      sw.shadow_write(2'b01, 2'b11, RegPartition + 16'd4 * 16'd13, {1'b1, 21'd0, 2'(Loser), 8'd14});
      switches++;
      arm_expect(1'b0, switches, "partition switch that only grants");

      foreach (revoke_lines[i]) begin
        if (revoke_lines[i].state[i%2] != LC_MESI_M)
          tb_error($sformatf("grant-only switches: %s", revoke_lines[i].describe()));
        read_back(0, revoke_lines[i]);
      end
      coh_quiet(2'b01, "switches that only grant");
      coh_figures(0);
    endtask

    task run_resume(string test_name);
      case (test_name)
        "resume_coh_outage_d0": test_coh_outage(0);
        "resume_coh_outage_d1": test_coh_outage(1);
        "resume_short_outage": test_short_outage();
        "resume_noncoh_timeout": test_noncoh_timeout();
        "resume_recall_wb": test_recall_wb();
        "resume_peer_reset_inflight": test_peer_reset_inflight();
        "switch_revoke_refused": test_switch_revoke_refused();
        "switch_grant_only": test_switch_grant_only();
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
    endtask
  endclass

  class lc_tb_resume_sem_tests extends lc_tb_sem_tests;

    function new(int test_seed);
      super.new(test_seed);
    endfunction

    function bit owns_resume_sem(string test_name);
      return test_name == "resume_sem_outage";
    endfunction

    // Test: a try-acquire and a release to the other die's semaphores
    // outstanding across an outage past the timeout, from each PHY
    task test_sem_outage();
      bit [31:0] status_before;
      bit [31:0] status_after;
      int across;
      bring_up(2'b01);
      std_tables(2'b01);
      cfg_write(2'b01, 2'b11, RegLinkdownTimeout, 32'(OutageTimeout));
      read_reg(0, 0, RegStatus, status_before);
      sem_step(0, 1, SemAcquire, 42, 4'd5, SeenGranted, "die1 holds sem 42");
      across = 0;
      for (int round = 0; round < 4; round++) begin
        lc_tb_txn acq;
        lc_tb_txn busy;
        lc_tb_txn rel;
        longint down;
        longint up;
        int side;
        side = round % 2;
        sem_step(0, 0, SemAcquire, 41, 4'd4, SeenGranted, "die0 holds sem 41");
        acq = sem_op(0, 0, SemAcquire, 40, 4'd4, "try-acquire of a free semaphore across the outage");
        busy = sem_op(0, 0, SemAcquire, 42, 4'd6, "try-acquire of a held semaphore across the outage");
        rel = sem_op(0, 0, SemRelease, 41, 4'd4, "release across the outage");
        envs[0].push(acq);
        envs[0].push(busy);
        envs[0].push(rel);
        wait_cycles(10 + 12 * round);
        down = cycle_now;
        envs[0].phy_side_down[side] = 1'b1;
        wait_cycles(LongOutage);
        if ((acq.done_cycle >= down) || (busy.done_cycle >= down) || (rel.done_cycle >= down))
          tb_error($sformatf("round %0d: a semaphore operation answered while the link was down", round));
        envs[0].phy_side_down[side] = 1'b0;
        up = cycle_now;
        wait_link_up(2'b01, "semaphore outage");
        wait_txns('{acq, busy, rel}, 6000, "semaphore operations across the outage");
        if (acq.sem.seen != SeenGranted || busy.sem.seen != SeenBusy || rel.sem.seen != SeenOkay)
          tb_error($sformatf("round %0d: across the outage the try-acquires answered %s and %s, the release %s, expected granted, busy and OKAY",
                             round, sem_seen_name(acq.sem.seen), sem_seen_name(busy.sem.seen),
                             sem_seen_name(rel.sem.seen)));
        if (acq.done_cycle > up && busy.done_cycle > up && rel.done_cycle > up) across++;
        sem_expect_state(0, 40, "after the outage");
        sem_expect_state(0, 41, "after the outage");
        sem_expect_state(0, 42, "after the outage");
        sem_step(0, 0, SemRelease, 40, 4'd4, SeenOkay, "release of the grant made across the outage");
        sem_step(0, 0, SemAcquire, 40, 4'd4, SeenGranted, "and acquire again");
        sem_step(0, 0, SemRelease, 40, 4'd4, SeenOkay, "and release");
      end
      read_reg(0, 0, RegStatus, status_after);
      if (status_after[15:8] != status_before[15:8])
        tb_error($sformatf("session %0d after the outages, %0d before, expected the session to resume",
                           status_after[15:8], status_before[15:8]));
      if (across == 0) tb_error("cover: no round answered all three operations after the link returned");
      else figures.push_back($sformatf("cover: %0d of 4 rounds answered all three operations after the link returned", across));
      sem_wait_quiet(2'b01, 20000, "semaphore outages");
    endtask

    task run_resume_sem(string test_name);
      case (test_name)
        "resume_sem_outage": test_sem_outage();
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
    endtask
  endclass

endpackage
