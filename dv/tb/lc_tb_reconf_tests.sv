// Top-level tests of table switches at epochs, tracker handover and the fault log

package lc_tb_reconf_tests_pkg;
  import lc_tb_pkg::*;
  import lc_tb_tests_pkg::*;
  import lc_tb_port_tests_pkg::*;
  import lc_tb_sem_pkg::*;
  import lc_tb_sem_tests_pkg::*;

  localparam int MinLead = 20;
  localparam int SwitchDecideCycle = 71;
  localparam int LabelRefreshCycles = 1024;

  // Switch arm of one die as software wrote it
  typedef struct {
    bit        armed;
    bit [31:0] epoch;
  } arm_t;

  class lc_tb_reconf_tests extends lc_tb_port_tests;
    arm_t arms[2][2];

    function new(int test_seed);
      super.new(test_seed);
    endfunction

    function bit owns_reconf(string test_name);
      return test_name inside {"switch_traffic", "switch_one_die", "handover", "faults_all",
                               "regs_shadow"};
    endfunction

    // Calendar words
    function bit [31:0] pack_slots(int owner[16]);
      bit [31:0] word;
      word = '0;
      for (int s = 0; s < 16; s++) word[2*s+:2] = 2'(owner[s]);
      return word;
    endfunction

    function bit [39:0] pack_turns(int owner[20]);
      bit [39:0] word;
      word = '0;
      for (int t = 0; t < 20; t++) word[2*t+:2] = 2'(owner[t]);
      return word;
    endfunction

    // Outcome at frame cycle 71 of E - 1 of a switch armed on a die: -1 when
    // taken, else the refusal reason. A switch that leaves the must-match
    // tables as they are is taken alone. Otherwise each die compares the word
    // it sent with the peer's word, so a peer that is idle or armed for
    // another epoch gives reason 1, equal arms with unequal schedules give
    // reason 2, and unequal shadows of the other must-match tables reason 9.
    function int decide(int sys, int die);
      bit [31:0] own_schedule;
      bit [31:0] peer_schedule;
      if (envs[sys].model.cfg[die].one_die_switch()) return -1;
      own_schedule  = envs[sys].model.cfg[die].shadow_value(RegSchedule);
      peer_schedule = envs[sys].model.cfg[1-die].shadow_value(RegSchedule);
      if (!arms[sys][1-die].armed || arms[sys][1-die].epoch[15:0] != arms[sys][die].epoch[15:0])
        return 1;
      if (own_schedule != peer_schedule) return 2;
      for (int a = 0; a < 16'h200; a += 4)
        if (lc_tb_die_cfg::must_match(16'(a)) &&
            envs[sys].model.cfg[die].shadow_value(16'(a)) != envs[sys].model.cfg[1-die].shadow_value(16'(a)))
          return 9;
      return -1;
    endfunction

    // Arm check at the APB write: reason 4 for the epoch range or an arm
    // already pending, reason 5 for a group that changes owner undrained
    function int arm_check(int sys, int die, bit [31:0] epoch_now, bit [31:0] target,
                           bit [15:0] drained);
      bit [31:0] groups;
      if (arms[sys][die].armed) return 4;
      if (target - epoch_now < MinLead || target - epoch_now >= 32768) return 4;
      groups = envs[sys].model.cfg[die].shadow_value(RegTrkGroups);
      for (int g = 0; g < 16; g++)
        if (envs[sys].model.cfg[die].group_owner[g] != groups[2*g+:2] && !drained[g]) return 5;
      return -1;
    endfunction

    // The same APB write on several systems in the same cycle
    task write_systems(bit [1:0] systems, int die, bit [15:0] addr, bit [31:0] data,
                       output bit slverr[2]);
      lc_tb_apb_cmd cmds[$];
      for (int s = 0; s < 2; s++) if (systems[s]) cmds.push_back(apb_cmd(s, die, 1'b1, addr, data));
      apb_wait(cmds);
      slverr = '{1'b0, 1'b0};
      foreach (cmds[i]) slverr[cmds[i].sys] = cmds[i].slverr;
    endtask

    task expect_write(bit [1:0] systems, int die, bit [15:0] addr, bit [31:0] data, bit expect_error,
                      string what);
      bit slverr[2];
      write_systems(systems, die, addr, data, slverr);
      for (int s = 0; s < 2; s++)
        if (systems[s] && slverr[s] != expect_error)
          tb_error($sformatf("sys%0d die%0d: %s: PSLVERR %0d, expected %0d", s, die, what,
                             slverr[s], expect_error));
    endtask

    // Shadow write, model included
    task shadow_write(bit [1:0] systems, bit [1:0] dies, bit [15:0] addr, bit [31:0] data);
      for (int die = 0; die < 2; die++) begin
        if (!dies[die]) continue;
        expect_write(systems, die, RegShadow + addr, data, 1'b0, $sformatf("shadow %03h", addr));
        for (int s = 0; s < 2; s++)
          if (systems[s]) envs[s].model.cfg[die].write_reg(RegShadow + addr, data);
      end
    endtask

    // Arm one die of several systems for an epoch that the caller has
    // checked to be in range
    task arm(bit [1:0] systems, int die, bit [31:0] epoch);
      expect_write(systems, die, RegSwitchEpoch, epoch, 1'b0, "SWITCH_EPOCH");
      expect_write(systems, die, RegSwitchCtrl, 32'h1, 1'b0, "arm");
      for (int s = 0; s < 2; s++) begin
        if (!systems[s]) continue;
        arms[s][die].armed = 1'b1;
        arms[s][die].epoch = epoch;
      end
    endtask

    task epoch_now(output bit [31:0] epoch);
      read_reg(0, 0, RegEpoch, epoch);
    endtask

    // Poll die 0 of system 0 back to back until EPOCH reaches a value, and
    // return the cycle the read completed in
    task wait_epoch(bit [31:0] target, output longint seen);
      bit [31:0] now;
      longint deadline;
      deadline = cycle_now + 80 * 40000;
      do read_reg(0, 0, RegEpoch, now); while (now < target && cycle_now < deadline);
      seen = cycle_now;
      if (now < target) tb_error($sformatf("epoch %0d never reached", target));
    endtask

    // First transmit frame boundary of die 0 at or after a cycle
    function longint tx_boundary(int sys, longint from);
      longint c;
      c = from;
      while ((((c - envs[sys].tx_base[0]) % FrameCycles) + FrameCycles) % FrameCycles != 0) c++;
      return c;
    endfunction

    // Wait for the decision of a switch armed for epoch E on the armed dies of
    // the given systems and apply the model's outcome. A taken switch changes
    // the model's tables at slot 0 of each die's transmit frame E, which is
    // when the link monitor starts checking slots against them. Returns the
    // cycle die 0 of system 0 saw EPOCH read E - 1.
    task settle_switch(bit [1:0] systems, bit [31:0] epoch, output longint seen_before,
                       output longint boundary);
      int outcome[2][2];
      for (int s = 0; s < 2; s++)
        for (int die = 0; die < 2; die++)
          outcome[s][die] = (systems[s] && arms[s][die].armed && arms[s][die].epoch == epoch) ?
              decide(s, die) : -2;
      wait_epoch(epoch - 1, seen_before);
      boundary = tx_boundary(0, seen_before + 45);
      for (int s = 0; s < 2; s++) begin
        for (int die = 0; die < 2; die++) begin
          if (outcome[s][die] == -2) continue;
          arms[s][die].armed = 1'b0;
        end
      end
      wait_until(boundary + 1);
      for (int s = 0; s < 2; s++)
        if (outcome[s][0] == -1) envs[s].model.cfg[0].apply_switch();
      wait_until(boundary + PhyDelay + 1);
      for (int s = 0; s < 2; s++)
        if (outcome[s][1] == -1) envs[s].model.cfg[1].apply_switch();
    endtask

    // SWITCH_STATUS after a decision, bits 7:0 and the count
    task expect_status(int sys, int die, int reason, int count, string what);
      bit [31:0] expect_value;
      bit [31:0] mask;
      // The reason field keeps the last refusal, so a done switch leaves it out
      mask = reason < 0 ? 32'hFF0D : 32'hFF7D;

      // An arm refused at the APB write is never taken, so done may still
      // describe the switch before it
      if (reason >= 4) mask[2] = 1'b0;
      if (reason < 0) expect_value = {16'd0, 8'(count), 8'h04};
      else expect_value = {16'd0, 8'(count), 1'b0, 3'(reason), 4'h8};
      expect_field(sys, die, RegSwitchStatus, mask, expect_value, what);
    endtask

    // Fault log entry, count and interrupt after a single fault
    task expect_fault(int sys, int die, int kind, int domain, bit [3:0] pid, bit [31:0] line,
                      bit [31:0] line_mask, bit [31:0] count_before, bit switch_refused,
                      string what);
      bit [31:0] value;
      expect_field(sys, die, RegFaultStatus, 32'h0000_F373, fault_word(pid, domain, kind, 1'b0),
                   {what, ", FAULT_STATUS"});
      expect_field(sys, die, RegFaultLine, line_mask, line, {what, ", FAULT_LINE"});
      expect_field(sys, die, RegFaultCount, '1, count_before + 1, {what, ", FAULT_COUNT"});
      read_reg(sys, die, RegIrqStatus, value);
      if (!value[0]) tb_error($sformatf("sys%0d die%0d: %s, IRQ_STATUS.fault clear", sys, die, what));
      if (switch_refused && !value[7])
        tb_error($sformatf("sys%0d die%0d: %s, IRQ_STATUS.switch_refused clear", sys, die, what));
    endtask

    // Domain field of a CFG_WRITE or reason 4 and 5 entry
    function int cfg_domain(int sys, int die, bit [3:0] pid);
      if (!envs[sys].model.cfg[die].partition[pid].valid) return 0;
      return int'(envs[sys].model.cfg[die].partition[pid].domain);
    endfunction

    task clear_log(bit [1:0] systems, bit [1:0] dies);
      cfg_write(systems, dies, RegFaultStatus, 32'h1);
      cfg_write(systems, dies, RegIrqStatus, 32'hFF);
    endtask

    function void traffic(int sys, int die, int d, bit [63:0] gen_seed, int count, int gap_max,
                          int max_beats);
      lc_tb_gen g;
      g = make_gen(sys, die, d, gen_seed);
      g.count = count;
      g.gap_max = gap_max;
      g.max_beats = max_beats;
      g.coh_percent = 5;
      g.pool_lines = 256;
      g.start = cycle_now;
      g.run();
    endfunction

    task expect_link_clean(bit [1:0] systems, bit [31:0] down_before, string what);
      for (int s = 0; s < 2; s++) begin
        if (!systems[s]) continue;
        for (int die = 0; die < 2; die++) begin
          expect_field(s, die, RegLinkDownCount, '1, down_before, {what, ", LINK_DOWN_COUNT"});
          for (int d = 0; d < 4; d++)
            expect_field(s, die, RegCrcErrors + 16'(4 * d), '1, 0, {what, ", CRC_ERRORS"});
        end
      end
    endtask

    // Calendar fit with the tables changing at die-local cycle switch_cycle.
    // A memory AW belongs to the turn before it, and a response to the turn
    // its first beat started in.
    function bit fits_split(int die, bit home, int k, longint switch_cycle, bit [1:0] old_owner[20],
                            bit [1:0] new_owner[20], output int late_events);
      lc_tb_cal_event_t events[$];
      int position;
      int turn;
      longint reference;
      longint last_turn[2];
      bit [1:0] owner;
      events = home ? envs[0].home_events[die] : envs[0].rsp_events[die];
      last_turn = '{-1, -1};
      late_events = 0;
      foreach (events[i]) begin
        position = int'((events[i].cycle + 80 - k) % 80);
        turn = position / 4;
        reference = events[i].cycle - longint'(position % 4);
        if (home) begin
          if (events[i].kind == 1) begin
            turn = (turn + 19) % 20;
            reference -= 4;
          end
          if (position % 4 != 0) return 1'b0;
          if ((events[i].cycle + 80 - k) / 4 == last_turn[events[i].kind]) return 1'b0;
          last_turn[events[i].kind] = (events[i].cycle + 80 - k) / 4;
        end else if (position % 4 != events[i].turn_cycle) begin
          return 1'b0;
        end
        owner = reference >= switch_cycle ? new_owner[turn] : old_owner[turn];
        if (reference >= switch_cycle) late_events++;
        if (owner != 2'(events[i].domain)) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Test: schedule and both calendars switched under traffic
    task test_switch_traffic();
      int slots_new[16] = '{0, 1, 2, 1, 3, 1, 2, 1, 0, 1, 2, 1, 3, 1, 2, 1};
      int home_new[2][20] = '{
          '{0, 1, 2, 3, 1, 1, 0, 1, 2, 1, 3, 1, 0, 1, 2, 1, 3, 1, 2, 1},
          '{1, 0, 1, 2, 3, 1, 1, 0, 2, 1, 1, 3, 0, 1, 2, 1, 1, 3, 2, 1}
      };
      int rsp_new[2][20] = '{
          '{1, 0, 1, 2, 1, 3, 1, 1, 0, 2, 1, 3, 1, 0, 1, 2, 1, 3, 1, 2},
          '{2, 1, 0, 1, 3, 1, 2, 1, 0, 1, 3, 1, 1, 2, 0, 1, 3, 1, 2, 1}
      };
      bit [1:0] home_old[2][20];
      bit [1:0] rsp_old[2][20];
      bit [1:0] home_after[2][20];
      bit [1:0] rsp_after[2][20];
      bit [1:0] slot_old[16];
      bit [31:0] down_before;
      bit [31:0] epoch;
      bit [31:0] now;
      longint seen_before;
      longint seen_decide;
      longint boundary;
      int offset;
      int late[2][2];
      int moved_slots[16];
      bit [39:0] word;

      bring_up(2'b01);
      std_tables(2'b01);
      read_reg(0, 0, RegLinkDownCount, down_before);
      clear_log(2'b01, 2'b11);
      cfg_write(2'b01, 2'b11, RegIrqEnable, 32'h40);
      foreach (slot_old[s]) slot_old[s] = envs[0].model.cfg[0].slot_owner[s];
      for (int die = 0; die < 2; die++) begin
        foreach (home_old[die][t]) begin
          home_old[die][t] = envs[0].model.cfg[die].home_owner[t];
          rsp_old[die][t] = envs[0].model.cfg[die].rsp_owner[t];
          home_after[die][t] = 2'(home_new[die][t]);
          rsp_after[die][t] = 2'(rsp_new[die][t]);
        end
      end
      envs[0].cal_record = 1'b1;
      envs[0].log_wire = 1'b1;

      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++) traffic(0, die, d, stream_seed(die, d, 3), 260, 30, 16);
      wait_cycles(600);

      // New tables into the shadows, then one arm on each die
      shadow_write(2'b01, 2'b11, RegSchedule, pack_slots(slots_new));
      for (int die = 0; die < 2; die++) begin
        word = pack_turns(home_new[die]);
        shadow_write(2'b01, 2'(1 << die), RegHomeCalLo, word[31:0]);
        shadow_write(2'b01, 2'(1 << die), RegHomeCalHi, {24'd0, word[39:32]});
        word = pack_turns(rsp_new[die]);
        shadow_write(2'b01, 2'(1 << die), RegRspCalLo, word[31:0]);
        shadow_write(2'b01, 2'(1 << die), RegRspCalHi, {24'd0, word[39:32]});
      end
      for (int die = 0; die < 2; die++) begin
        expect_regs(2'b01, 2'(1 << die), RegShadow + RegSchedule);
        expect_regs(2'b01, 2'(1 << die), RegShadow + RegRspCalLo);
        expect_field(0, die, RegSchedule, '1, 32'h7464_6464, "active SCHEDULE before the switch");
      end
      epoch_now(now);
      epoch = now + 24;
      for (int die = 0; die < 2; die++) arm(2'b01, die, epoch);
      for (int die = 0; die < 2; die++)
        expect_field(0, die, RegSwitchStatus, 32'h7, 32'h1, "armed after the arm");
      settle_switch(2'b01, epoch, seen_decide, boundary);

      // Done and the count from frame E + 1, busy until the label shadow is copied
      wait_epoch(epoch + 1, seen_before);
      wait_cycles(PhyDelay + 24);
      for (int die = 0; die < 2; die++) begin
        expect_field(0, die, RegSwitchStatus, 32'hFF0D, 32'h0104, "switch done");
        expect_field(0, die, RegIrqStatus, 32'h40, 32'h40, "IRQ_STATUS.switch_done");
        if (!envs[0].irq[die]) tb_error($sformatf("die%0d: irq_o low with switch_done enabled", die));
        expect_regs(2'b01, 2'(1 << die), RegSchedule);
        expect_regs(2'b01, 2'(1 << die), RegHomeCalLo);
        expect_regs(2'b01, 2'(1 << die), RegHomeCalHi);
        expect_regs(2'b01, 2'(1 << die), RegRspCalLo);
        expect_regs(2'b01, 2'(1 << die), RegRspCalHi);
        expect_regs(2'b01, 2'(1 << die), RegShadow + RegSchedule);
        expect_regs(2'b01, 2'(1 << die), RegShadow + RegHomeCalLo);
      end
      wait_cycles(LabelRefreshCycles);
      for (int die = 0; die < 2; die++)
        expect_field(0, die, RegSwitchStatus, 32'h3, 32'h0, "neither armed nor busy");

      wait_idle(2'b01, 400000, "traffic across the switch");
      expect_link_clean(2'b01, down_before, "after the switch");
      for (int die = 0; die < 2; die++)
        expect_field(0, die, RegFaultStatus, 32'h1, 32'h0, "no fault logged");

      // Responses and memory requests: old tables before frame E, new ones from it
      offset = -1;
      for (int k = 0; k < 80 && offset < 0; k++) begin
        longint first;
        first = seen_decide + 45;
        while ((first - k) % 80 != 0) first++;
        if (fits_split(0, 1'b0, k, first, rsp_old[0], rsp_after[0], late[0][0]) &&
            fits_split(0, 1'b1, k, first, home_old[0], home_after[0], late[0][1]) &&
            fits_split(1, 1'b0, (k + PhyDelay) % 80, first + PhyDelay, rsp_old[1], rsp_after[1],
                       late[1][0]) &&
            fits_split(1, 1'b1, (k + PhyDelay) % 80, first + PhyDelay, home_old[1], home_after[1],
                       late[1][1]))
          offset = k;
      end
      if (offset < 0) begin
        tb_error("responses and memory requests fit no frame offset with the calendars switched at frame E");
      end else begin
        figures.push_back($sformatf(
                          "calendars switched at frame offset %0d, events after the switch: die0 R/B %0d home %0d, die1 R/B %0d home %0d",
                          offset, late[0][0], late[0][1], late[1][0], late[1][1]));
        // The old tables alone must not explain the events, or the check proves nothing
        begin
          int unused;
          longint first;
          first = seen_decide + 45;
          while ((first - offset) % 80 != 0) first++;
          if (fits_split(0, 1'b0, offset, first, rsp_old[0], rsp_old[0], unused) &&
              fits_split(0, 1'b1, offset, first, home_old[0], home_old[0], unused))
            tb_error("die0 events also fit the old calendars throughout");
        end
        for (int die = 0; die < 2; die++)
          for (int home = 0; home < 2; home++)
            if (late[die][home] < 50)
              tb_error($sformatf("die%0d: only %0d %s events after the switch", die, late[die][home],
                                 home ? "home" : "response"));
      end

      // Slots that changed owner carry the new owner's requests after frame E
      foreach (moved_slots[s]) moved_slots[s] = 0;
      foreach (envs[0].wire_log[i]) begin
        lc_tb_wire_t w;
        w = envs[0].wire_log[i];
        if (w.opcode == OpSemNotify || w.cycle < boundary + longint'(w.dir * PhyDelay) + 5) continue;
        if (slot_old[w.slot] != 2'(slots_new[w.slot]) &&
            envs[0].model.cfg[w.dir].group_owner[w.tracker[6:3]] == 2'(slots_new[w.slot]))
          moved_slots[w.slot]++;
      end
      for (int s = 0; s < 16; s++)
        if (slot_old[s] != 2'(slots_new[s]) && moved_slots[s] == 0)
          tb_error($sformatf("slot %0d carried no request of its new owner %0d after the switch", s,
                             slots_new[s]));
    endtask

    // Test: arms that must be refused, against a paired system that never arms
    task test_switch_one_die();
      bit [31:0] schedule_a;
      bit [31:0] schedule_b;
      bit [31:0] epoch;
      bit [31:0] now;
      bit [31:0] count_before[2][2];
      bit [31:0] down_before;
      bit [31:0] value;
      longint seen;
      longint boundary;
      int expect_reason[2];
      int slots_a[16] = '{0, 1, 2, 1, 0, 1, 2, 1, 0, 1, 3, 1, 0, 1, 3, 1};
      int slots_b[16] = '{0, 1, 3, 1, 0, 1, 2, 1, 0, 1, 2, 1, 0, 1, 3, 1};

      bring_up(2'b11);
      std_tables(2'b11);
      compare_mask = '1;
      read_reg(0, 0, RegLinkDownCount, down_before);
      schedule_a = pack_slots(slots_a);
      schedule_b = pack_slots(slots_b);
      for (int s = 0; s < 2; s++)
        for (int die = 0; die < 2; die++)
          for (int d = 0; d < 4; d++) traffic(s, die, d, stream_seed(die, d, 5), 260, 40, 32);
      cfg_write(2'b11, 2'b11, RegIrqEnable, 32'h80);
      clear_log(2'b11, 2'b11);
      shadow_write(2'b11, 2'b11, RegSchedule, schedule_a);
      wait_cycles(400);

      for (int round = 0; round < 3; round++) begin
        bit [31:0] epochs[2];
        string what;
        what = round == 0 ? "die 0 armed alone" : (round == 1 ? "different epochs" : "different schedules");
        if (round == 2) shadow_write(2'b11, 2'b10, RegSchedule, schedule_b);
        read_regs(2'b01, 2'b11, RegFaultCount, count_before);
        epoch_now(now);
        epochs[0] = now + 24;
        epochs[1] = round == 1 ? now + 28 : now + 24;
        arm(2'b01, 0, epochs[0]);
        if (round > 0) arm(2'b01, 1, epochs[1]);
        for (int die = 0; die < 2; die++)
          expect_reason[die] = (die == 0 || round > 0) ? decide(0, die) : -2;

        // Still armed two frames ahead, refused once decided
        wait_epoch(epochs[0] - 2, seen);
        expect_field(0, 0, RegSwitchStatus, 32'h1, 32'h1, {what, ", armed before the decision"});
        settle_switch(2'b01, epochs[0], seen, boundary);
        if (round == 1) settle_switch(2'b01, epochs[1], seen, boundary);
        wait_epoch(epochs[1] + 1, seen);
        wait_cycles(PhyDelay + 24);
        for (int die = 0; die < 2; die++) begin
          if (expect_reason[die] == -2) begin
            expect_field(0, die, RegSwitchStatus, 32'hFFFF, 32'h0, {what, ", peer untouched"});
            expect_field(0, die, RegFaultStatus, 32'h1, 32'h0, {what, ", no fault at the peer"});
            expect_field(0, die, RegIrqStatus, 32'h80, 32'h0, {what, ", no interrupt at the peer"});
            if (envs[0].irq[die]) tb_error($sformatf("die%0d: irq_o high, %s", die, what));
            continue;
          end
          if (expect_reason[die] < 0) begin
            tb_error($sformatf("die%0d: %s, the model takes the switch", die, what));
            continue;
          end
          expect_status(0, die, expect_reason[die], 0, {what, ", SWITCH_STATUS"});
          expect_fault(0, die, 5, 0, 4'd0, {13'd0, 3'(expect_reason[die]), epochs[die][15:0]},
                       32'h7_FFFF, count_before[0][die], 1'b1, what);
          if (!envs[0].irq[die]) tb_error($sformatf("die%0d: irq_o low after a refusal, %s", die, what));
          expect_regs(2'b01, 2'(1 << die), RegSchedule);
          expect_regs(2'b01, 2'(1 << die), RegShadow + RegSchedule);
        end
        clear_log(2'b01, 2'b11);
        wait_cycles(2);
        for (int die = 0; die < 2; die++)
          if (envs[0].irq[die]) tb_error($sformatf("die%0d: irq_o high after the clear, %s", die, what));
      end

      // The system that never armed shows nothing
      for (int die = 0; die < 2; die++) begin
        expect_field(1, die, RegSwitchStatus, 32'hFFFF, 32'h0, "unarmed system");
        expect_field(1, die, RegFaultStatus, 32'h1, 32'h0, "unarmed system, no fault");
      end
      wait_idle(2'b11, 400000, "traffic across the refusals");
      expect_link_clean(2'b11, down_before, "after the refusals");
      read_reg(0, 0, RegSchedule, value);
      if (value != 32'h7464_6464) tb_error($sformatf("SCHEDULE %08h after refusals", value));
    endtask

    // Test: group 3 from domain 1 to domain 2 in two switches. The systems
    // differ only in domain 1's traffic, and every other domain is compared.
    task test_handover();
      bit [31:0] epoch;
      bit [31:0] now;
      bit [31:0] drained[2][2];
      bit [31:0] count_before;
      bit [31:0] down_before;
      bit [31:0] value;
      longint seen;
      longint boundary;
      longint drained_at;
      longint switch_two;
      int tried;
      int reason;
      int gained;
      int late_losers;
      bit done;

      bring_up(2'b11);
      std_tables(2'b11);
      compare_mask = '{4'b1101, 4'b1101};

      // W beats follow AW order across domains, so the write channel is
      // windowed per domain to keep domain 1's bursts off the others' W beats
      for (int s = 0; s < 2; s++) begin
        envs[s].windowed = 1'b1;
        envs[s].window_len = 72;
      end
      read_reg(0, 0, RegLinkDownCount, down_before);
      clear_log(2'b11, 2'b11);
      for (int s = 0; s < 2; s++) envs[s].log_wire = 1'b1;
      for (int s = 0; s < 2; s++) begin
        for (int die = 0; die < 2; die++) begin
          for (int d = 0; d < 4; d++) begin
            if (d == 1 && s == 0) begin
              lc_tb_gen g;
              g = make_gen(s, die, d, stream_seed(die, d, 7));
              g.count = 500;
              g.gap_max = 2;
              g.max_beats = 64;
              g.long_percent = 60;
              g.write_percent = 20;
              g.remote_percent = 80;
              g.pool_lines = 256;
              g.start = cycle_now;
              g.run();
            end
            else if (d == 1) traffic(s, die, d, stream_seed(die, d, 8), 40, 200, 16);
            else if (d == 2) traffic(s, die, d, stream_seed(die, d, 9), 500, 4, 32);
            else traffic(s, die, d, stream_seed(die, d, 10), 200, 40, 32);
          end
        end
      end
      wait_cycles(500);

      // First switch: drain group 3
      shadow_write(2'b11, 2'b11, RegTrkDrain, 32'h8);
      epoch_now(now);
      epoch = now + 22;
      for (int die = 0; die < 2; die++) arm(2'b11, die, epoch);
      settle_switch(2'b11, epoch, seen, boundary);
      wait_epoch(epoch + 1, seen);
      wait_cycles(PhyDelay + 24);
      for (int s = 0; s < 2; s++)
        for (int die = 0; die < 2; die++) begin
          expect_regs(2'(1 << s), 2'(1 << die), RegTrkDrain);
          expect_status(s, die, -1, 1, "drain switch done");
        end

      // Commit as soon as busy clears, while domain 1 still holds group 3
      for (longint deadline = cycle_now + 2 * LabelRefreshCycles; cycle_now < deadline;) begin
        bit [31:0] status[2][2];
        read_regs(2'b11, 2'b11, RegSwitchStatus, status);
        if (!status[0][0][1] && !status[0][1][1] && !status[1][0][1] && !status[1][1][1]) break;
      end
      shadow_write(2'b11, 2'b11, RegTrkGroups, 32'hFEA9_5580);
      shadow_write(2'b11, 2'b11, RegTrkDrain, 32'h0);
      tried = 0;
      for (int die = 0; die < 2 && tried == 0; die++) begin
        bit [31:0] epoch_refused;
        read_reg(0, die, RegTrkDrained, value);
        if (value[3]) continue;
        epoch_now(now);
        epoch_refused = now + 28;
        reason = arm_check(0, die, now, epoch_refused, value[15:0]);
        if (reason != 5) tb_error($sformatf("model gives reason %0d for an undrained commit", reason));
        read_reg(0, die, RegFaultCount, count_before);
        expect_write(2'b01, die, RegSwitchEpoch, epoch_refused, 1'b0, "SWITCH_EPOCH");
        expect_write(2'b01, die, RegSwitchCtrl, 32'h1, 1'b1, "commit while group 3 is in use");
        expect_status(0, die, 5, 1, "commit refused");
        expect_field(0, die, RegSwitchStatus, 32'h1, 32'h0, "not armed after the refused commit");
        expect_fault(0, die, 5, cfg_domain(0, die, CfgPid), CfgPid,
                     {13'd0, 3'd5, epoch_refused[15:0]}, 32'h7_FFFF, count_before, 1'b0,
                     "refused commit");
        expect_regs(2'b01, 2'(1 << die), RegTrkGroups);
        tried++;
      end
      if (tried == 0) tb_error("group 3 drained on both dies before a commit could be tried");

      // Wait for both systems to drain, then commit on both at once
      done = 1'b0;
      for (longint deadline = cycle_now + 60000; !done && cycle_now < deadline;) begin
        done = 1'b1;
        read_regs(2'b11, 2'b11, RegTrkDrained, drained);
        for (int s = 0; s < 2; s++) for (int die = 0; die < 2; die++) if (!drained[s][die][3]) done = 1'b0;
      end
      if (!done) tb_error("group 3 never drained");
      drained_at = cycle_now;
      epoch_now(now);
      epoch = now + 22;
      for (int die = 0; die < 2; die++) begin
        if (arm_check(0, die, now, epoch, drained[0][die][15:0]) != -1)
          tb_error("model refuses the drained commit");
        arm(2'b11, die, epoch);
      end
      settle_switch(2'b11, epoch, seen, boundary);
      switch_two = boundary;
      wait_epoch(epoch + 1, seen);
      wait_cycles(PhyDelay + 24);
      for (int s = 0; s < 2; s++)
        for (int die = 0; die < 2; die++) begin
          expect_regs(2'(1 << s), 2'(1 << die), RegTrkGroups);
          expect_regs(2'(1 << s), 2'(1 << die), RegTrkDrain);
          expect_field(s, die, RegTrkDrained, 32'h8, 32'h0, "group 3 no longer draining");
          expect_status(s, die, -1, 2, "commit done");
        end

      wait_idle(2'b11, 600000, "traffic across the handover");
      expect_link_clean(2'b11, down_before, "after the handover");

      // Group 3 on the wire: domain 1 never after it drained, domain 2 after frame E2
      for (int s = 0; s < 2; s++) begin
        gained = 0;
        late_losers = 0;
        foreach (envs[s].wire_log[i]) begin
          lc_tb_wire_t w;
          w = envs[s].wire_log[i];
          if (w.opcode == OpSemNotify || w.tracker[6:3] != 4'd3) continue;
          if (w.cycle > drained_at && envs[s].model.cfg[w.dir].slot_owner[w.slot] == 2'd1) late_losers++;
          if (w.cycle > switch_two + longint'(w.dir * PhyDelay) &&
              envs[s].model.cfg[w.dir].slot_owner[w.slot] == 2'd2)
            gained++;
        end
        figures.push_back($sformatf("sys%0d: %0d requests of domain 2 in group 3 after the handover", s, gained));
        if (late_losers != 0)
          tb_error($sformatf("sys%0d: %0d requests of domain 1 in group 3 after it drained", s, late_losers));
        if (gained == 0) tb_error($sformatf("sys%0d: domain 2 never used group 3 after the handover", s));
      end
    endtask

    // Test: every fault kind, its fields, the count, overflow and the interrupts
    task test_faults_all();
      bit [31:0] count_before;
      bit [31:0] value;
      bit [31:0] now;
      bit [31:0] epoch;
      bit [47:0] addr;
      bit [47:0] held;
      longint seen;
      longint boundary;
      lc_tb_txn t;
      lc_tb_err_cmd cmd;
      bit [31:0] crc_before[2][4];
      bit [31:0] replays_before[2][4];
      bit [15:0] page;

      bring_up(2'b01);
      std_tables(2'b01);
      clear_log(2'b01, 2'b11);
      cfg_write(2'b01, 2'b11, RegIrqEnable, 32'h1);
      wait_cycles(2);
      for (int die = 0; die < 2; die++)
        if (envs[0].irq[die]) tb_error($sformatf("die%0d: irq_o high with an empty log", die));

      // DECODE: above the window
      read_reg(0, 0, RegFaultCount, count_before);
      addr = envs[0].model.cfg[0].window_base + 48'(WindowBytes) + 48'h1C0;
      t = make_txn(0, 0, 1'b0, addr, 1, 3'd4, BurstIncr, 4'd5);
      envs[0].push(t);
      wait_txns('{t}, 5000, "decode error");
      expect_fault(0, 0, 3, 1, 4'd5, 32'h7, 32'h3F_FFFF, count_before, 1'b0, "DECODE");
      if (!envs[0].irq[0]) tb_error("die0: irq_o low with a fault logged and enabled");
      cfg_write(2'b01, 2'b01, RegIrqEnable, 32'h0);
      wait_cycles(2);
      if (envs[0].irq[0]) tb_error("die0: irq_o high with IRQ_ENABLE zero");
      cfg_write(2'b01, 2'b01, RegIrqEnable, 32'h1);

      clear_log(2'b01, 2'b11);
      wait_cycles(2);
      if (envs[0].irq[0]) tb_error("die0: irq_o high after the log was cleared");

      // REGION: domain 2 in the domain 1 only page
      read_reg(0, 1, RegFaultCount, count_before);
      addr = window_addr(0, 1, PageDomain1Only + 16'h3, 16'h80);
      t = make_txn(0, 1, 1'b1, addr, 2, 3'd4, BurstIncr, 4'd2);
      envs[0].push(t);
      wait_txns('{t}, 5000, "region error");
      expect_fault(0, 1, 2, 2, 4'd2, {10'd0, PageDomain1Only + 16'h3, 6'd2}, 32'h3F_FFFF, count_before,
                   1'b0, "REGION");
      if (!envs[0].irq[1]) tb_error("die1: irq_o low with a fault logged and enabled");
      clear_log(2'b01, 2'b11);

      // LABEL_READ and LABEL_WRITE at the home die 1
      cfg_write(2'b01, 2'b11, RegLabel + 16'(4 * 200), 32'h0001_0000);
      cfg_write(2'b01, 2'b11, RegLabel + 16'(4 * 201), 32'h0000_0001);
      page = PagesHome1 + 16'h0203;
      cfg_write(2'b01, 2'b10, RegTagIndex, {19'd0, page[15:3]});
      cfg_write(2'b01, 2'b10, RegTagDataLo, 32'(200) << (8 * page[2:0]));
      cfg_write(2'b01, 2'b10, RegTagDataHi, 32'h0);
      cfg_write(2'b01, 2'b10, RegTagCmd, 32'd1);
      for (int write = 0; write < 2; write++) begin
        read_reg(0, 1, RegFaultCount, count_before);
        if (write) begin
          page = PagesHome1 + 16'h0207;
          cfg_write(2'b01, 2'b10, RegTagIndex, {19'd0, page[15:3]});
          cfg_write(2'b01, 2'b10, RegTagDataLo, 32'h0);
          cfg_write(2'b01, 2'b10, RegTagDataHi, 32'(201) << (8 * (page[2:0] - 3'd4)));
          cfg_write(2'b01, 2'b10, RegTagCmd, 32'd1);
        end
        addr = window_addr(0, 0, page, 16'h240);
        t = make_txn(0, 0, 1'(write), addr, 4, 3'd4, BurstIncr, 4'd3);
        envs[0].push(t);
        wait_txns('{t}, 8000, "label denial");
        if (t.resp != RespSlverr) tb_error($sformatf("%s answered %s, the label should deny it",
                                                     t.describe(), resp_name(t.resp)));
        expect_fault(0, 1, write, 3, 4'd3, {10'd0, page, 6'h9}, 32'h3F_FFFF, count_before, 1'b0,
                     write ? "LABEL_WRITE" : "LABEL_READ");
        expect_field(0, 0, RegFaultStatus, 32'h1, 32'h0, "no label fault at the requester");
        clear_log(2'b01, 2'b11);
      end

      // CFG_WRITE: partition 9 (domain 1) with a confidentiality bit the
      // configuration label lacks
      cfg_write(2'b01, 2'b01, RegLabel + 16'(4 * 10), 32'h0002_0000);
      read_reg(0, 0, RegFaultCount, count_before);
      cfg_write(2'b01, 2'b01, RegReplayTimeout, 32'd500, 4'd9);
      expect_fault(0, 0, 4, 1, 4'd9, 32'h18, 32'hFFFF, count_before, 1'b0, "CFG_WRITE");
      expect_regs(2'b01, 2'b01, RegReplayTimeout);
      clear_log(2'b01, 2'b11);

      // SCHEDULE reason 4: an arm too close, from the configuration partition
      read_reg(0, 0, RegFaultCount, count_before);
      epoch_now(now);
      epoch = now + 3;
      if (arm_check(0, 0, now, epoch, 16'h0) != 4) tb_error("model accepts an arm 3 frames ahead");
      expect_write(2'b01, 0, RegSwitchEpoch, epoch, 1'b0, "SWITCH_EPOCH");
      expect_write(2'b01, 0, RegSwitchCtrl, 32'h1, 1'b1, "arm too close");
      expect_status(0, 0, 4, 0, "arm too close");
      expect_fault(0, 0, 5, cfg_domain(0, 0, CfgPid), CfgPid, {13'd0, 3'd4, epoch[15:0]}, 32'h7_FFFF, count_before, 1'b0,
                   "SCHEDULE reason 4");
      clear_log(2'b01, 2'b11);

      // SCHEDULE reason 1 and the switch_refused interrupt. Die 1's schedule
      // shadow differs, because a switch of die-own tables alone is taken.
      cfg_write(2'b01, 2'b11, RegIrqEnable, 32'h80);
      shadow_write(2'b01, 2'b10, RegSchedule, 32'h7474_6464);
      read_reg(0, 1, RegFaultCount, count_before);
      epoch_now(now);
      epoch = now + 21;
      arm(2'b01, 1, epoch);
      if (decide(0, 1) != 1) tb_error("model takes a switch armed on one die");
      settle_switch(2'b01, epoch, seen, boundary);
      wait_cycles(80 - SwitchDecideCycle + 20);
      expect_fault(0, 1, 5, 0, 4'd0, {13'd0, 3'd1, epoch[15:0]}, 32'h7_FFFF, count_before, 1'b1,
                   "SCHEDULE reason 1");
      if (!envs[0].irq[1]) tb_error("die1: irq_o low with switch_refused enabled");
      if (envs[0].irq[0]) tb_error("die0: irq_o high, nothing pending");
      clear_log(2'b01, 2'b11);
      shadow_write(2'b01, 2'b10, RegSchedule, 32'h7464_6464);
      cfg_write(2'b01, 2'b11, RegIrqEnable, 32'h1);

      // PORT: RREADY held on die 1 behind a read of partition 7 (domain 3)
      read_reg(0, 1, RegFaultCount, count_before);
      addr = window_addr(0, 1, PagesHome0 + 16'h0311, 16'h1C0);
      t = make_txn(0, 1, 1'b0, addr, 2, 3'd4, BurstIncr, 4'd7);
      envs[0].hold_ready[1][0] = 1'b1;
      envs[0].push(t);
      begin
        longint deadline;
        deadline = cycle_now + 5000;
        while (!envs[0].irq[1] && cycle_now < deadline) @(tick);
      end
      wait_cycles(10);
      envs[0].hold_ready[1][0] = 1'b0;
      wait_txns('{t}, 5000, "held read");
      expect_fault(0, 1, 6, 3, 4'd7, {10'd0, addr[27:6]}, 32'h3F_FFFF, count_before, 1'b0, "PORT");
      clear_log(2'b01, 2'b11);

      // SEMAPHORE: release of a free semaphore homed on die 1, from die 0
      read_reg(0, 1, RegFaultCount, count_before);
      t = sem_txn(envs[0], 0, SemRelease, 40, 4'd6);
      envs[0].push(t);
      wait_txns('{t}, 8000, "release of a free semaphore");
      if (envs[0].sem_model.faults.size() == 0) begin
        tb_error("the semaphore model logged no fault for a release of a free semaphore");
      end else begin
        lc_tb_sem_fault_t f;
        f = envs[0].sem_model.faults[$];
        if (f.home != 1) tb_error($sformatf("semaphore model logs at die %0d", f.home));
        expect_field(0, 1, RegFaultStatus, 32'h0000_F373, f.status, "SEMAPHORE, FAULT_STATUS");
        expect_field(0, 1, RegFaultLine, '1, f.line, "SEMAPHORE, FAULT_LINE");
        expect_fault(0, 1, 7, 2, 4'd6, 32'h0002_0128, '1, count_before, 1'b0, "SEMAPHORE");
      end
      expect_field(0, 0, RegFaultStatus, 32'h1, 32'h0, "no semaphore fault at the requester");
      clear_log(2'b01, 2'b11);

      // Overflow: a second fault keeps the first entry and is counted
      read_reg(0, 0, RegFaultCount, count_before);
      addr = envs[0].model.cfg[0].window_base + 48'(WindowBytes) + 48'h1C0;
      t = make_txn(0, 0, 1'b0, addr, 1, 3'd4, BurstIncr, 4'd5);
      envs[0].push(t);
      wait_txns('{t}, 5000, "decode error");
      t = make_txn(0, 0, 1'b0, addr + 48'h40, 1, 3'd4, BurstIncr, 4'd6);
      envs[0].push(t);
      wait_txns('{t}, 5000, "second decode error");
      wait_cycles(4);
      expect_field(0, 0, RegFaultStatus, 32'h0000_F373, fault_word(4'd5, 1, 3, 1'b1),
                   "first entry kept with overflow");
      expect_field(0, 0, RegFaultLine, 32'h3F_FFFF, 32'h7, "first FAULT_LINE kept");
      expect_field(0, 0, RegFaultCount, '1, count_before + 2, "FAULT_COUNT after overflow");
      clear_log(2'b01, 2'b11);

      // Link counters: one corrupted header slot of domain 2 from die 0
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++) begin
          read_reg(0, die, RegCrcErrors + 16'(4 * d), crc_before[die][d]);
          read_reg(0, die, RegReplays + 16'(4 * d), replays_before[die][d]);
        end
      cmd = new();
      cmd.dir = 0;
      cmd.slot = -1;
      cmd.domain = 2;
      cmd.beat = 1;
      cmd.bit_index = 17;
      cmd.nonnull = 1'b1;
      cmd.at_cycle = -1;
      cmd.not_before = cycle_now;
      envs[0].err_q.push_back(cmd);
      for (int i = 0; i < 6; i++)
        envs[0].push(make_txn(0, 0, 1'b1, window_addr(0, 0, PagesHome1 + 16'h0140, 64 * i), 4,
                              3'd4, BurstIncr, 4'd6));
      wait_idle(2'b01, 20000, "writes across the corrupted slot");
      if (!cmd.done) tb_error("the bit error found no slot of domain 2 to corrupt");
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++) begin
          expect_field(0, die, RegCrcErrors + 16'(4 * d), '1,
                       crc_before[die][d] + 32'(die == 1 && d == 2), $sformatf("CRC_ERRORS[%0d]", d));
          expect_field(0, die, RegReplays + 16'(4 * d), '1,
                       replays_before[die][d] + 32'(die == 0 && d == 2), $sformatf("REPLAYS[%0d]", d));
        end
      for (int die = 0; die < 2; die++)
        expect_field(0, die, RegFaultStatus, 32'h1, 32'h0, "a CRC error logs no fault");
    endtask

    // Test: the switch registers and the shadow page, reset values and read-back
    task test_regs_shadow();
      bit [15:0] addrs[$];
      bring_up(2'b01);
      addrs = '{RegSwitchEpoch, RegSwitchStatus, RegTrkDrain, RegTrkDrained, RegSfWays, RegSfDrain,
                RegSfDrained, RegPeerWordLo, RegPeerWordHi};
      for (bit [15:0] a = RegWindowBaseLo; a <= RegTrkGroups; a += 4) addrs.push_back(RegShadow + a);
      addrs.push_back(RegShadow + RegTrkDrain);
      addrs.push_back(RegShadow + RegSfWays);
      addrs.push_back(RegShadow + RegSfDrain);
      for (int i = 0; i < 4; i++) begin
        addrs.push_back(RegShadow + RegPartition + 16'(4 * $urandom_range(0, 15)));
        addrs.push_back(RegShadow + RegRegionBase + 16'(16 * $urandom_range(0, 15) + 4 * $urandom_range(0, 2)));
        addrs.push_back(RegShadow + RegLabel + 16'(4 * $urandom_range(0, 255)));
      end

      // Reset values: the idle switch registers read zero, shadows as their registers
      foreach (addrs[i]) expect_regs(2'b01, 2'b11, addrs[i]);
      for (int die = 0; die < 2; die++) begin
        expect_field(0, die, RegSwitchStatus, '1, 0, "SWITCH_STATUS at reset");
        expect_field(0, die, RegTrkDrained, '1, 0, "TRK_DRAINED at reset");
        expect_field(0, die, RegSfDrained, '1, 0, "SF_DRAINED at reset");
        expect_field(0, die, RegPeerWordHi, 32'h8000_0000, 0, "PEER_WORD idle");
      end

      // Shadow writes change the shadow only, direct writes both copies
      for (int round = 0; round < 3; round++) begin
        foreach (addrs[i]) begin
          if (addrs[i] < RegShadow) continue;
          // A direct write of these would move slots or trackers under a running link
          if ((addrs[i] - RegShadow) inside {RegSchedule, RegTrkGroups, RegTrkDrain}) begin
            cfg_write(2'b01, 2'b11, addrs[i], $urandom);
            continue;
          end
          if ($urandom_range(0, 1)) cfg_write(2'b01, 2'b11, addrs[i] - RegShadow, $urandom);
          cfg_write(2'b01, 2'b11, addrs[i], $urandom);
        end
        cfg_write(2'b01, 2'b11, RegSwitchEpoch, $urandom);
        cfg_write(2'b01, 2'b11, RegSfWays, $urandom);
        foreach (addrs[i]) begin
          expect_regs(2'b01, 2'b11, addrs[i]);
          if (addrs[i] >= RegShadow) expect_regs(2'b01, 2'b11, addrs[i] - RegShadow);
        end
      end
    endtask

    task run_reconf(string test_name);
      case (test_name)
        "switch_traffic": test_switch_traffic();
        "switch_one_die": test_switch_one_die();
        "handover": test_handover();
        "faults_all": test_faults_all();
        "regs_shadow": test_regs_shadow();
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
    endtask
  endclass

endpackage
