// Top-level tests of filter way handover, page tag recalls and revoking switches

package lc_tb_reconf2_tests_pkg;
  import lc_pkg::*;
  import lc_tb_pkg::*;
  import lc_tb_tests_pkg::*;
  import lc_tb_port_tests_pkg::*;
  import lc_tb_coh_pkg::*;
  import lc_tb_coh_tests_pkg::*;
  import lc_tb_reconf_tests_pkg::*;

  localparam int MovedWay = 8;
  localparam int Loser = 1;
  localparam int Gainer = 2;
  localparam bit [31:0] WaysAfter = 32'hFEAA_5540;
  localparam longint DrainTimeout = 400000;
  localparam int RecallTimeout = 20000;
  localparam longint RegionRecallTimeout = 200000;
  localparam bit [15:0] RegRegionRecall = 16'h214;

  class lc_tb_reconf2_tests extends lc_tb_coh_tests;
    lc_tb_reconf_tests sw;
    lc_tb_coh_entry filled[2][$];
    int filled_base[bit [21:0]];
    int apb_measured;
    bit [31:0] last_rdata[2];
    bit [12:0] pending_word;
    bit [63:0] pending_data;
    bit [15:0] pending_page;
    lc_tb_coh_entry revoke_lines[$];

    function new(int test_seed);
      super.new(test_seed);
      sw = new(test_seed);
    endfunction

    function bit owns_reconf2(string test_name);
      return test_name inside {"handover_ways", "handover_ways_isolation", "apb_timing_recall",
                               "switch_revoke_dirty"};
    endfunction

    // Filter ways of a domain at a home die, drained ways left out
    function int ways_of(int sys, int home, int d);
      bit [31:0] owners;
      bit [31:0] drain;
      int count;
      owners = envs[sys].model.cfg[home].rw_value[RegSfWays];
      drain = envs[sys].model.cfg[home].rw_value.exists(RegSfDrain) ?
          envs[sys].model.cfg[home].rw_value[RegSfDrain] : 32'h0;
      count = 0;
      for (int w = 0; w < 16; w++) if (owners[2*w+:2] == 2'(d) && !drain[w]) count++;
      return count;
    endfunction

    // The peer reads `count` fresh lines of one filter set, one after the
    // other. Every line beyond the domain's usable ways takes the way of an
    // older one, which shows as a back-invalidation of the peer's copy.
    task probe_ways(int d, int home, int set, int count, string what);
      lc_tb_coh_entry lines[$];
      lc_tb_coh_step s;
      int peer;
      int earlier;
      int snooped;
      int expected;
      peer = 1 - home;
      expected = count - ways_of(0, home, d);
      if (expected < 0) expected = 0;
      earlier = 0;
      for (int k = 0; k < count; k++) begin
        lines.push_back(set_line(0, d, home, set, k));
        earlier += lines[k].snoops[peer];
      end
      foreach (lines[k]) run_op(0, peer, OpReadShared, lines[k], s);
      wait_cycles(400);
      snooped = -earlier;
      foreach (lines[k]) snooped += lines[k].snoops[peer];
      figures.push_back($sformatf("%s: domain %0d, home die%0d, %0d lines of set %0d, %0d back-invalidations",
                                  what, d, home, count, set, snooped));
      if (snooped != expected)
        tb_error($sformatf("%s: domain %0d read %0d lines of one set homed on die%0d with %0d usable ways, %0d back-invalidations, expected %0d",
                           what, d, count, home, ways_of(0, home, d), snooped, expected));
      foreach (lines[k]) if (lines[k].state[peer] != LC_MESI_I) run_op(0, peer, OpEvict, lines[k], s);
    endtask

    // The peer fills whole sets of the losing domain, half of the lines dirty
    task fill_sets(int sys, int home, int first_set, int sets);
      int peer;
      peer = 1 - home;
      for (int set = first_set; set < first_set + sets; set++) begin
        for (int k = 0; k < ways_of(sys, home, Loser); k++) begin
          lc_tb_coh_entry e;
          e = set_line(sys, Loser, home, set, k);
          make_state(sys, peer, e, k % 2 ? LC_MESI_M : LC_MESI_S);
          filled[home].push_back(e);
        end
      end
      foreach (filled[home][i]) begin
        if (filled[home][i].snoops[peer] != 0)
          tb_error($sformatf("sys%0d: full set lost a line while it filled: %s", sys,
                             filled[home][i].describe()));
        filled_base[filled[home][i].line] = filled[home][i].snoops[peer];
      end
    endtask

    // Lines of the filled sets taken from the peer since the drain started, per set
    function int full_sets_untouched(int home, output int over);
      int per_set[int];
      int untouched;
      over = 0;
      foreach (filled[home][i]) begin
        lc_tb_coh_entry e;
        int set;
        e = filled[home][i];
        set = int'(e.line[9:0]);
        if (!per_set.exists(set)) per_set[set] = 0;
        per_set[set] += e.snoops[1-home] - filled_base[e.line];
      end
      untouched = 0;
      foreach (per_set[set]) begin
        if (per_set[set] == 0) untouched++;
        if (per_set[set] > 1) over++;
      end
      return untouched;
    endfunction

    task wait_not_busy(bit [1:0] systems);
      for (longint deadline = cycle_now + 4 * 1024; cycle_now < deadline;) begin
        bit [31:0] status[2][2];
        bit busy;
        read_regs(systems, 2'b11, RegSwitchStatus, status);
        busy = 1'b0;
        for (int s = 0; s < 2; s++)
          for (int die = 0; die < 2; die++) if (systems[s] && status[s][die][1:0] != 0) busy = 1'b1;
        if (!busy) return;
      end
      tb_error("switch still armed or busy");
    endtask

    task switch_now(bit [1:0] systems, int count, string what);
      bit [31:0] now;
      bit [31:0] epoch;
      longint seen;
      longint boundary;
      sw.epoch_now(now);
      epoch = now + 22;
      for (int die = 0; die < 2; die++) sw.arm(systems, die, epoch);
      sw.settle_switch(systems, epoch, seen, boundary);
      sw.wait_epoch(epoch + 1, seen);
      wait_cycles(PhyDelay + 24);
      for (int s = 0; s < 2; s++)
        if (systems[s])
          for (int die = 0; die < 2; die++) sw.expect_status(s, die, -1, count, what);
    endtask

    task poll_drained(bit [1:0] systems, output longint drained_at);
      bit [31:0] drained[2][2];
      bit done;
      done = 1'b0;
      drained_at = -1;
      for (longint deadline = cycle_now + DrainTimeout; !done && cycle_now < deadline;) begin
        wait_cycles(200);
        read_regs(systems, 2'b11, RegSfDrained, drained);
        done = 1'b1;
        for (int s = 0; s < 2; s++)
          for (int die = 0; die < 2; die++)
            if (systems[s] && drained[s][die][15:0] != 16'(1 << MovedWay)) done = 1'b0;
      end
      if (!done) tb_error($sformatf("SF_DRAINED never read way %0d alone (die0 %04h, die1 %04h)",
                                    MovedWay, drained[0][0], drained[0][1]));
      drained_at = cycle_now;
    endtask

    // Test: way 8 from domain 1 to domain 2, with the peer holding domain 1's lines in it
    task test_handover_ways();
      lc_tb_coh_entry pool[$];
      bit [31:0] value;
      bit [31:0] count_before;
      bit [31:0] now;
      int tried;
      int over;
      longint drained_at;
      coh_start(2'b01);
      sw.clear_log(2'b01, 2'b11);
      if (ways_of(0, 0, Loser) != 6 || ways_of(0, 0, Gainer) != 4)
        tb_error("default SF_WAYS does not give domains 1 and 2 six and four ways");

      // Capacity before the handover
      probe_ways(Gainer, 0, 200, 5, "before the handover");
      probe_ways(Loser, 1, 201, 7, "before the handover");

      for (int home = 0; home < 2; home++) fill_sets(0, home, 100 + 10 * home, 4);

      // Losing domain's own traffic across the drain
      for (int d = 0; d < 4; d++) begin
        pool.delete();
        for (int k = 0; k < 24; k++) begin
          pool.push_back(line_of(0, d, 0, 4000 + k));
          pool.push_back(line_of(0, d, 1, 4000 + k));
        end
        for (int die = 0; die < 2; die++) start_random(0, die, d, d == Loser ? 1500 : 300, pool, 0, d == Loser ? 6 : 40);
      end

      // Drain
      sw.shadow_write(2'b01, 2'b11, RegSfDrain, 32'(1 << MovedWay));
      switch_now(2'b01, 1, "drain switch done");
      expect_regs(2'b01, 2'b11, RegSfDrain);
      expect_regs(2'b01, 2'b11, RegSfWays);

      // Commit before the way has drained
      wait_not_busy(2'b01);
      sw.shadow_write(2'b01, 2'b11, RegSfWays, WaysAfter);
      sw.shadow_write(2'b01, 2'b11, RegSfDrain, 32'h0);
      tried = 0;
      for (int die = 0; die < 2; die++) begin
        bit [31:0] epoch_refused;
        int untouched;
        read_reg(0, die, RegSfDrained, value);
        untouched = full_sets_untouched(die, over);
        if (value[MovedWay]) begin
          // A back-invalidation may leave the way before its snoop reaches the cluster
          wait_cycles(400);
          untouched = full_sets_untouched(die, over);
          if (untouched > 0)
            tb_error($sformatf("die%0d: SF_DRAINED reads %04h while %0d full sets of domain %0d still hold every line",
                               die, value[15:0], untouched, Loser));
          continue;
        end
        sw.epoch_now(now);
        epoch_refused = now + 28;
        read_reg(0, die, RegFaultCount, count_before);
        sw.expect_write(2'b01, die, RegSwitchEpoch, epoch_refused, 1'b0, "SWITCH_EPOCH");
        sw.expect_write(2'b01, die, RegSwitchCtrl, 32'h1, 1'b1, "commit while way 8 holds lines");
        sw.expect_status(0, die, 5, 1, "commit refused");
        expect_field(0, die, RegSwitchStatus, 32'h1, 32'h0, "not armed after the refused commit");
        sw.expect_fault(0, die, 5, sw.cfg_domain(0, die, CfgPid), CfgPid,
                        {13'd0, 3'd5, epoch_refused[15:0]}, 32'h7_FFFF, count_before, 1'b0,
                        "refused commit");
        expect_regs(2'b01, 2'(1 << die), RegSfWays);
        sw.clear_log(2'b01, 2'(1 << die));
        tried++;
      end
      if (tried == 0) tb_error("way 8 drained on both dies before a commit could be tried");

      // The losing domain allocates around the draining way
      probe_ways(Loser, 0, 202, 6, "while way 8 drains");

      poll_drained(2'b01, drained_at);
      wait_cycles(400);
      for (int home = 0; home < 2; home++) begin
        int untouched;
        untouched = full_sets_untouched(home, over);
        if (untouched > 0 || over > 0)
          tb_error($sformatf("die%0d: way %0d drained with %0d full sets untouched and %0d sets that lost more than one line",
                             home, MovedWay, untouched, over));
      end
      figures.push_back($sformatf("way %0d drained in cycle %0d", MovedWay, drained_at));

      // Commit on both dies
      switch_now(2'b01, 2, "commit done");
      expect_regs(2'b01, 2'b11, RegSfWays);
      expect_regs(2'b01, 2'b11, RegSfDrain);
      for (int die = 0; die < 2; die++)
        expect_field(0, die, RegSfDrained, 32'hFFFF, 32'h0, "no way draining after the commit");

      coh_quiet(2'b01, "traffic across the way handover", 600000);

      // Capacity after: one way more for domain 2, one fewer for domain 1
      probe_ways(Gainer, 0, 210, 5, "after the handover");
      probe_ways(Gainer, 1, 211, 6, "after the handover");
      probe_ways(Loser, 0, 212, 6, "after the handover");
      probe_ways(Loser, 1, 213, 6, "after the handover");
      for (int home = 0; home < 2; home++) foreach (filled[home][i]) read_back(0, filled[home][i]);
      coh_quiet(2'b01, "read back");
      need_traffic(0, 500);
      coh_figures(0);
    endtask

    // Test: paired runs that differ only in the losing domain's traffic
    task test_handover_ways_isolation();
      longint drained_at;
      coh_start(2'b11);
      compare_mask = '{4'b1101, 4'b1101};
      for (int s = 0; s < 2; s++) begin
        coh_env(s).windowed = 1'b1;
        envs[s].windowed = 1'b1;
        envs[s].window_len = 72;
      end
      start_pools(1'b0);
      fill_sets(0, 0, 100, 4);
      fill_sets(0, 1, 110, 4);

      sw.shadow_write(2'b11, 2'b11, RegSfDrain, 32'(1 << MovedWay));
      switch_now(2'b11, 1, "drain switch done");
      poll_drained(2'b11, drained_at);
      wait_not_busy(2'b11);
      sw.shadow_write(2'b11, 2'b11, RegSfWays, WaysAfter);
      sw.shadow_write(2'b11, 2'b11, RegSfDrain, 32'h0);
      start_pools(1'b1);
      switch_now(2'b11, 2, "commit done");
      expect_regs(2'b11, 2'b11, RegSfWays);
      coh_quiet(2'b11, "paired traffic across the way handover", 600000);
      need_traffic(0, 300);
      coh_figures(0);
      coh_figures(1);
    endtask

    // Random traffic for the paired runs. Domains 0, 2 and 3 run the same
    // streams in both systems (unless +perturb shortens the gaining domain's
    // second stream in the second system), and the gaining domain's pool
    // holds five lines of one set per home, which only fit once way 8 is its own.
    function void start_pools(bit second);
      for (int s = 0; s < 2; s++) begin
        for (int d = 0; d < 4; d++) begin
          lc_tb_coh_entry pool[$];
          for (int home = 0; home < 2; home++) begin
            for (int k = 0; k < 12; k++) pool.push_back(line_of(s, d, home, 4000 + 32 * d + k));
            if (d == Gainer) for (int k = 0; k < 5; k++) pool.push_back(set_line(s, d, home, 220 + home, k));
          end
          for (int die = 0; die < 2; die++) begin
            if (d == Loser && s == 1) start_random(s, die, d, second ? 20 : 60, pool, 0, 200);
            else if (d == Loser) start_random(s, die, d, second ? 600 : 1500, pool, 0, 4);
            else if (d == Gainer && s == 1 && perturb) start_random(s, die, d, second ? 390 : 300, pool, 0, 30);
            else start_random(s, die, d, second ? 400 : 300, pool, 0, 30);
          end
        end
      end
    endfunction

    // One APB transfer on one die of both systems in the same cycle, with a
    // read on the other die beside it. Each length is checked against the
    // bound and against the other system; expect_error < 0 leaves PSLVERR open.
    task timed_apb(int die, bit write, bit [15:0] addr, bit [31:0] data, int expect_error,
                   string kind, bit apply = 1'b1);
      lc_tb_apb_cmd cmds[2][2];
      lc_tb_apb_cmd all[$];
      bit [15:0] beside[4];
      beside = '{RegStatus, RegEpoch, RegFaultCount, RegRecallStatus};
      for (int s = 0; s < 2; s++) begin
        cmds[s][die] = apb_cmd(s, die, write, addr, data);
        cmds[s][1-die] = apb_cmd(s, 1 - die, 1'b0, beside[apb_measured%4]);
        all.push_back(cmds[s][0]);
        all.push_back(cmds[s][1]);
      end
      apb_wait(all);
      for (int s = 0; s < 2; s++) begin
        for (int k = 0; k < 2; k++) begin
          lc_tb_apb_cmd c;
          int length;
          c = cmds[s][k];
          length = int'(c.end_cycle - c.start_cycle + 1);
          apb_measured++;
          if (!apb_longest.exists(kind) || length > apb_longest[kind]) apb_longest[kind] = length;
          if (length > ApbBound)
            tb_error($sformatf("sys%0d die%0d: APB %s of %03h took %0d cycles, bound %0d", s, k,
                               k == die ? kind : "read", c.addr, length, ApbBound));
          if (s == 1 && (c.start_cycle != cmds[0][k].start_cycle ||
                         c.end_cycle != cmds[0][k].end_cycle || c.slverr != cmds[0][k].slverr))
            tb_error($sformatf("die%0d: APB %s of %03h took %0d cycles with PSLVERR %0d beside traffic and %0d cycles with PSLVERR %0d without",
                               k, k == die ? kind : "read", c.addr,
                               cmds[0][k].end_cycle - cmds[0][k].start_cycle + 1, cmds[0][k].slverr,
                               length, c.slverr));
        end
        if (expect_error >= 0 && cmds[s][die].slverr != 1'(expect_error))
          tb_error($sformatf("sys%0d die%0d: APB %s of %03h PSLVERR %0d, expected %0d", s, die, kind,
                             addr, cmds[s][die].slverr, expect_error));
        if (write && apply && !cmds[s][die].slverr) envs[s].model.cfg[die].write_reg(addr, data);
        last_rdata[s] = cmds[s][die].rdata;
      end
    endtask

    // RECALL_STATUS of die 0, the same in both systems because the recall
    // runs in domain 1's turns alone
    task recall_status(output bit [31:0] value);
      timed_apb(0, 1'b0, RegRecallStatus, 0, 0, "register read");
      if (last_rdata[0] != last_rdata[1])
        tb_error($sformatf("RECALL_STATUS reads %08h beside traffic and %08h without", last_rdata[0],
                           last_rdata[1]));
      value = last_rdata[0];
    endtask

    // The same coherent operation in both systems in the same cycle
    task both_op(int die, int op, int d, int home, int index);
      lc_tb_coh_step s[2];
      for (int sys = 0; sys < 2; sys++) s[sys] = issue(sys, die, op, line_of(sys, d, home, index), cycle_now + 2);
      wait_steps('{s[0], s[1]}, $sformatf("paired %s", op_name(op)));
    endtask

    // Page of domain 1 homed on die 0 with copies on both dies, the peer's half dirty
    task hold_page(int index);
      for (int k = 0; k < 6; k++) begin
        int die;
        die = k < 4 ? 1 : 0;
        both_op(die, k % 2 ? OpReadShared : OpReadUnique, Loser, 0, index + k);
        if (k % 2 == 0) both_op(die, OpStore, Loser, 0, index + k);
      end
    endtask

    // Copies of the page left on either die in system 0
    function int page_copies(int index);
      int copies;
      copies = 0;
      for (int k = 0; k < 6; k++)
        for (int die = 0; die < 2; die++)
          if (line_of(0, Loser, 0, index + k).state[die] != LC_MESI_I) copies++;
      return copies;
    endfunction

    // Tag word write of one page on die 0: index, data, command. A coherent
    // word takes its new tags only when the recall ends, so the model's copy
    // is applied by wait_recall.
    task tag_word(bit [15:0] page, bit [7:0] tag, int cmd_error, string kind);
      bit [63:0] data;
      for (int k = 0; k < 8; k++) data[8*k+:8] = envs[0].model.cfg[0].page_tag({page[15:3], 3'(k)});
      data[8*page[2:0]+:8] = tag;
      timed_apb(0, 1'b1, RegTagIndex, {19'd0, page[15:3]}, 0, "register write");
      timed_apb(0, 1'b1, RegTagDataLo, data[31:0], 0, "register write");
      timed_apb(0, 1'b1, RegTagDataHi, data[63:32], 0, "register write");
      timed_apb(0, 1'b1, RegTagCmd, 32'd1, cmd_error, kind, 1'b0);
      if (cmd_error == 0) begin
        pending_word = page[15:3];
        pending_data = data;
        pending_page = page;
      end
    endtask

    // Poll RECALL_STATUS until the tag recall ends, then check what it did
    task wait_recall(int index, string what);
      bit [31:0] status;
      longint deadline;
      deadline = cycle_now + RecallTimeout;
      do begin
        wait_cycles(40);
        recall_status(status);
      end while (status[0] && cycle_now < deadline);
      if (status[0]) begin
        tb_error($sformatf("%s: RECALL_STATUS.tag still 1 after %0d cycles", what, RecallTimeout));
        return;
      end
      if (status[15:8] != 8'(1 << pending_page[2:0]))
        tb_error($sformatf("%s: RECALL_STATUS pages %02h, expected %02h", what, status[15:8],
                           8'(1 << pending_page[2:0])));
      if (index >= 0 && page_copies(index) > 0)
        tb_error($sformatf("%s: %0d copies of the recalled page still held when the recall ended",
                           what, page_copies(index)));
      for (int s = 0; s < 2; s++)
        for (int k = 0; k < 8; k++)
          envs[s].model.cfg[0].tag[{pending_word, 3'(k)}] = pending_data[8*k+:8];
    endtask

    // A refused TAG_CMD logs a CFG_WRITE fault naming the register
    task expect_tag_fault(bit [31:0] count_before[2], string what);
      for (int s = 0; s < 2; s++)
        sw.expect_fault(s, 0, 4, 0, 4'(CfgPid), 32'h20C, 32'hFFFF, count_before[s], 1'b0, what);
      sw.clear_log(2'b11, 2'b01);
    endtask

    // Tag read during a recall returns the old word
    task tag_read_old(string what);
      bit [63:0] expected;
      for (int k = 0; k < 8; k++) expected[8*k+:8] = envs[0].model.cfg[0].page_tag({pending_word, 3'(k)});
      timed_apb(0, 1'b1, RegTagCmd, 32'd2, 0, "tag read during a recall");
      timed_apb(0, 1'b0, RegTagDataLo, 0, 0, "register read");
      if (last_rdata[0] != expected[31:0] || last_rdata[1] != expected[31:0])
        tb_error($sformatf("%s: TAG_DATA_LO reads %08h and %08h, old word %08h", what, last_rdata[0],
                           last_rdata[1], expected[31:0]));
      timed_apb(0, 1'b0, RegTagDataHi, 0, 0, "register read");
      if (last_rdata[0] != expected[63:32] || last_rdata[1] != expected[63:32])
        tb_error($sformatf("%s: TAG_DATA_HI reads %08h and %08h, old word %08h", what, last_rdata[0],
                           last_rdata[1], expected[63:32]));
    endtask

    // Test: APB transfer lengths with tag writes that recall a coherent
    // page, in every link state, against paired runs without other traffic
    task test_apb_timing_recall();
      bit [2:0] state[2];
      bit [31:0] status;
      bit [31:0] faults[2][2];
      bit [31:0] count_before[2];
      int index;
      bit [15:0] page;
      coh_start(2'b11, 1'b0);
      compare_on = 1'b0;
      read_only_label(2'b11);
      home_enable(2'b11);
      sw.clear_log(2'b11, 2'b11);

      // Other domains' coherent traffic in the first system only. Non-coherent
      // traffic is left out because lc_trk's a_read_order fires under the mix.
      // 800 requests a stream outlast the three rounds, which end near cycle 20,000.
      for (int d = 0; d < 4; d++) begin
        lc_tb_coh_entry pool[$];
        if (d == Loser) continue;
        for (int k = 0; k < 24; k++) begin
          pool.push_back(line_of(0, d, 0, 4000 + k));
          pool.push_back(line_of(0, d, 1, 4000 + k));
        end
        for (int die = 0; die < 2; die++) start_random(0, die, d, 800, pool, 0, 12);
      end

      for (int round = 0; round < 3; round++) begin
        index = 64 * (40 + round);
        page = line_of(0, Loser, 0, index).line[21:6];
        tb_info($sformatf("recall round %0d on page %04h", round, page));
        hold_page(index);
        read_regs(2'b11, 2'b01, RegFaultCount, faults);
        count_before = '{faults[0][0], faults[1][0]};

        // Link up: the first tag write starts a recall, the next is refused
        if (round == 0) begin
          tag_word(page, 8'd202, 0, "tag write, recall started");
          recall_status(status);
          if (!status[0]) tb_error("RECALL_STATUS.tag reads 0 after a tag write to a coherent word");
          timed_apb(0, 1'b1, RegTagCmd, 32'd1, 1, "tag write during a recall");
          expect_tag_fault(count_before, "tag write during a recall");
          tag_read_old("link up");
          for (int k = 0; k < 6; k++) timed_apb(k % 2, 1'b0, RegTagIndex, 0, 0, "register read");
          timed_apb(0, 1'b1, RegTagCmd, 32'd1, 1, "tag write during a recall");
          wait_recall(index, "link up");
        end

        // Link down: the recall cannot reach the peer and stays in progress
        if (round == 1) begin
          for (int s = 0; s < 2; s++) envs[s].phy_up = 1'b0;
          wait_cycles(300);
          link_state(0, state);
          if (state[0] == 3'(LinkUp)) tb_error("link still up with the PHY down");
          tag_word(page, 8'd202, 0, "tag write, recall started");
          for (int k = 0; k < 8; k++) begin
            timed_apb(0, 1'b1, RegTagCmd, 32'd1, 1, "tag write during a recall");
            // A shadow label write, since HOME_CTRL.enable locks the active table
            timed_apb(1, 1'b1, RegShadow + RegLabel + 16'(4 * (160 + k)), 32'(k), 0, "label write");
            wait_cycles(100);
          end
          recall_status(status);
          if (!status[0]) tb_error("RECALL_STATUS.tag reads 0 with the peer holding lines behind a down link");
          tag_read_old("link down");

          // Training, with the recall still waiting for the peer
          for (int s = 0; s < 2; s++) envs[s].phy_up = 1'b1;
          for (int k = 0; k < 8; k++) begin
            timed_apb(0, 1'b1, RegTagCmd, 32'd1, 1, "tag write during a recall");
            timed_apb(k % 2, 1'b0, RegStatus, 0, 0, "register read");
          end
          link_state(0, state);
          figures.push_back($sformatf("link state %0d at the end of the training round", state[0]));
          wait_link_up(2'b11, "PHY back");
          wait_recall(index, "link down and training");
          sw.clear_log(2'b11, 2'b01);
        end

        // A second word refused while the first recall runs
        if (round == 2) begin
          tag_word(page, 8'd202, 0, "tag write, recall started");
          tag_word(page + 16'd8, 8'd202, 1, "tag write during a recall");
          expect_tag_fault(count_before, "tag write of another word during a recall");
          wait_recall(index, "second word");
        end

        tag_word(page, 8'd0, 0, "tag write, recall started");
        wait_recall(-1, "tag back to 0");
      end

      coh_quiet(2'b11, "recall rounds", 400000);
      foreach (apb_longest[kind])
        figures.push_back($sformatf("longest APB %s: %0d cycles (bound %0d)", kind, apb_longest[kind], ApbBound));
      figures.push_back($sformatf("%0d APB transfers measured in both systems", apb_measured));
    endtask

    // Revoking switch of one kind: 0 label, 1 partition, 2 region
    task revoke_tables(int kind, bit revoke);
      case (kind)
        0: sw.shadow_write(2'b01, 2'b11, RegLabel + 16'd4 * 16'd2, revoke ? 32'h0001_0000 : 32'h0);
        1: sw.shadow_write(2'b01, 2'b11, RegPartition + 16'd4, {1'b1, 21'd0, 2'(Loser), revoke ? 8'd20 : 8'd2});
        default:
          for (int home = 0; home < 2; home++)
            sw.shadow_write(2'b01, 2'b11, RegRegionBase + 16'(16 * (CohRegionFirst + Loser * 2 + home) + 8),
                            32'h8000_0001 | (32'(home) << 8) | (32'(revoke ? 1 : 1 << Loser) << 4));
      endcase
    endtask

    // Region recall of domain 1's region homed on one die: start, clean the
    // home's own cluster, wait for region_done
    // The line queue is a member because passing it to this task crashed the
    // simulation built by Verilator 5.052 when the task returned.
    task region_recall(int home, string what);
      lc_tb_coh_step s;
      bit [31:0] status;
      int r;
      r = CohRegionFirst + Loser * 2 + home;
      cfg_write(2'b01, 2'(1 << home), RegRegionRecall, 32'h100 | 32'(r));
      expect_field(0, home, RegRecallStatus, 32'h2, 32'h2, {what, ", RECALL_STATUS.region after the start"});
      foreach (revoke_lines[i]) begin
        if (revoke_lines[i].home != home) continue;
        if (revoke_lines[i].state[home] == LC_MESI_M) run_op(0, home, OpWriteBack, revoke_lines[i], s);
        else if (revoke_lines[i].state[home] != LC_MESI_I) run_op(0, home, OpEvict, revoke_lines[i], s);
      end
      for (longint deadline = cycle_now + RegionRecallTimeout; cycle_now < deadline;) begin
        wait_cycles(200);
        read_reg(0, home, RegRecallStatus, status);
        if (status[2]) break;
      end
      if (!status[2] || status[19:16] != 4'(r))
        tb_error($sformatf("%s: RECALL_STATUS on die%0d reads %08h, expected region_done for region %0d",
                           what, home, status, r));
    endtask

    // Names come from a function because a local string array indexed in the
    // call of a waiting task crashed the simulation built by Verilator 5.052.
    function string kind_name(int kind);
      case (kind)
        0: return "label";
        1: return "partition";
        default: return "region";
      endcase
    endfunction

    // Test: a switch that revokes domain 1's write permission, or its
    // region, while both dies hold dirty lines of the region
    task test_switch_revoke_dirty();
      lc_tb_coh_step s;
      coh_start(2'b01, 1'b0);
      cfg_write(2'b01, 2'b11, RegLabel + 16'd4 * 16'd20, 32'h0001_0000);
      home_enable(2'b01);
      sw.clear_log(2'b01, 2'b11);

      // A region recall of a region homed on the other die is refused
      begin
        lc_tb_apb_cmd cmds[$];
        cmds.push_back(apb_cmd(0, 1, 1'b1, RegRegionRecall, 32'h100 | 32'(CohRegionFirst + Loser * 2)));
        apb_wait(cmds);
        if (!cmds[0].slverr) tb_error("die1: REGION_RECALL of a region homed on die 0 accepted");
        sw.clear_log(2'b01, 2'b10);
      end

      for (int kind = 0; kind < 3; kind++) begin
        lc_tb_coh_step held;
        bit [31:0] now;
        bit [31:0] epoch;
        longint seen;
        longint boundary;
        int switches;
        switches = 2 * kind;

        // Dirty lines on both dies, for both homes
        revoke_lines.delete();
        for (int home = 0; home < 2; home++)
          for (int k = 0; k < 4; k++) begin
            lc_tb_coh_entry e;
            e = line_of(0, Loser, home, 6000 + 64 * kind + 8 * home + k);
            make_state(0, k % 2, e, LC_MESI_M);
            revoke_lines.push_back(e);
          end
        wait_not_busy(2'b01);
        revoke_tables(kind, 1'b1);

        // The region change is refused until its region recall has completed
        if (kind == 2) begin
          sw.epoch_now(now);
          for (int die = 0; die < 2; die++) begin
            sw.expect_write(2'b01, die, RegSwitchEpoch, now + 28, 1'b0, "SWITCH_EPOCH");
            sw.expect_write(2'b01, die, RegSwitchCtrl, 32'h1, 1'b1, "arm of a region change without a recall");
            sw.expect_status(0, die, 6, switches, "arm without a region recall");
          end
          sw.clear_log(2'b01, 2'b11);
        end

        for (int home = 0; home < 2; home++) region_recall(home, kind_name(kind));
        foreach (revoke_lines[i])
          if (revoke_lines[i].state[0] != LC_MESI_I || revoke_lines[i].state[1] != LC_MESI_I)
            tb_error($sformatf("%s: a copy is left after the region recalls: %s", kind_name(kind), revoke_lines[i].describe()));
        coh_quiet(2'b01, {kind_name(kind), " region recall of dirty lines"});

        // A peer read of the region waits at its home until the switch
        if (kind == 0) held = issue(0, 1, OpReadShared, line_of(0, Loser, 0, 6000 + 64 * kind + 40), cycle_now + 2);

        sw.epoch_now(now);
        epoch = now + 22;
        for (int die = 0; die < 2; die++) sw.arm(2'b01, die, epoch);
        sw.settle_switch(2'b01, epoch, seen, boundary);
        sw.wait_epoch(epoch + 1, seen);
        wait_cycles(PhyDelay + 24);
        for (int die = 0; die < 2; die++) begin
          sw.expect_status(0, die, -1, switches + 1, {kind_name(kind), " switch done"});
          expect_field(0, die, RegRecallStatus, 32'h6, 32'h0, {kind_name(kind), ", region recall released at the epoch"});
        end
        if (kind == 0) begin
          wait_steps('{held}, "read held by the region recall");
          if (held.done && held.done_cycle <= boundary)
            tb_error($sformatf("%s answered in cycle %0d, before the switch in cycle %0d", held.describe(),
                               held.done_cycle, boundary));
          expect_grant(held, RespOkay, LC_MESI_S, 1, "read held by the region recall");
          run_op(0, 1, OpEvict, held.entry, s);
        end

        // A denied request answers with an error and changes nothing
        foreach (revoke_lines[i]) begin
          lc_tb_coh_entry e;
          int other;
          int snoops_before;
          e = revoke_lines[i];
          other = 1 - i % 2;
          if (kind != 2) run_op(0, other, OpReadShared, e, s);
          snoops_before = e.snoops[other];
          run_op(0, i % 2, kind == 2 ? OpReadShared : OpReadUnique, e, s);
          if (s.resp == RespOkay || s.state != LC_MESI_I || s.has_data)
            tb_error($sformatf("%s switch: %s after the revocation answered %s %s data %0d",
                               kind_name(kind), s.describe(), resp_name(s.resp), state_name(s.state),
                               s.has_data));
          if (e.snoops[other] != snoops_before || e.state[other] != (kind == 2 ? LC_MESI_I : LC_MESI_S))
            tb_error($sformatf("%s switch: denied %s disturbed the other die: %s", kind_name(kind),
                               s.describe(), e.describe()));
          if (kind != 2) run_op(0, other, OpEvict, e, s);
        end
        coh_quiet(2'b01, {kind_name(kind), " switch, denied requests"});

        // Back to the first tables, again with a recall, because a changed
        // requester label also takes permissions away
        wait_not_busy(2'b01);
        revoke_tables(kind, 1'b0);
        for (int home = 0; home < 2; home++) region_recall(home, {kind_name(kind), " restored"});
        switch_now(2'b01, switches + 2, {kind_name(kind), " restored"});
        foreach (revoke_lines[i]) read_back(0, revoke_lines[i]);
      end
      coh_quiet(2'b01, "revoking switches");
      coh_figures(0);
    endtask

    task run_reconf2(string test_name);
      case (test_name)
        "handover_ways": test_handover_ways();
        "handover_ways_isolation": test_handover_ways_isolation();
        "apb_timing_recall": test_apb_timing_recall();
        "switch_revoke_dirty": test_switch_revoke_dirty();
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
    endtask
  endclass

endpackage
