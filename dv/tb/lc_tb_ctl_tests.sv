// Top-level tests of the table check, the replay timeout, register write timing and session numbers

package lc_tb_ctl_tests_pkg;
  import lc_tb_pkg::*;
  import lc_tb_sem_pkg::*;
  import lc_tb_tests_pkg::*;
  import lc_tb_port_tests_pkg::*;
  import lc_tb_sem_tests_pkg::*;
  import lc_tb_reconf_tests_pkg::*;

  // Control word periods
  localparam int PeriodFrames = 8;
  localparam int PeriodCycles = PeriodFrames * FrameCycles;
  // Frame cycle in which a die samples the word of the next period
  localparam int WordSampleCycle = 74;
  // The table check of the period sampled at a switch epoch, and of the
  // next one, has run on both dies by then
  localparam int CheckedAfterSwitch = 11 * FrameCycles + 40;
  localparam int StatusPollGap = 40;
  // A table write shows in TABLE_SUM within this many cycles
  localparam int SumSettle = 200;
  localparam longint SwitchIdleTimeout = 4000;

  // First configuration: the word that a die writes last, an entry of the
  // unused region 7, and the periods watched after its enable
  localparam bit [15:0] LastTableWord = RegRegionBase + 16'd16 * 16'd7 + 16'd4;
  localparam bit [31:0] LastTableValue = 32'h0000_00FF;
  localparam int WatchPeriods = 3;

  // Table switches
  localparam int ResetLag = 41;
  localparam int MovedSlot = 1;
  localparam bit [15:0] SwitchedRegionWord = RegRegionBase + 16'd16 * 16'd7 + 16'd4;

  // Replay timeout of zero. With it, a domain may resend its window in every
  // slot it owns until the peer acknowledges it, so in the worst case it sends
  // one new slot per acknowledgement round trip: a frame for its own next
  // slot, two slots of build ahead, the PHY and the receive check, and the
  // same back in the peer's slot of the domain.
  localparam int RequestsPerStream = 6;
  localparam int AckRoundTrip = 2 * (FrameCycles + 10 + PhyDelay + 6);
  localparam bit [15:0] FirstReadPage = PagesHome1 + 16'h0321;

  // Semaphore label write against a try-acquire
  localparam int RacedSem = 5;
  localparam bit [31:0] RequesterLabel = 32'h0;
  localparam bit [31:0] OtherLabel = 32'h0001_0001;
  localparam int WriteLeadFirst = 3;
  localparam int WriteLeadLast = 14;
  localparam int EdgeLow = -4;
  localparam int EdgeHigh = 3;

  // Session handshake after a die reset
  localparam int ResetCycles = 6;
  localparam longint HandshakeTimeout = 4000;
  localparam int LockWatch = 120;

  // New session entered by one die alone. The bit error goes into beat 2 of
  // a training slot of the reset die in frame E - 1. From die 0 it is slot 13
  // or 12, which leave 10 to 20 cycles ahead of frame E. Die 1's frame lags
  // die 0's by the PHY delay, so from die 1 it is slot 8 or 7, 35 to 45 cycles
  // ahead, which reaches die 0 before its own frame E starts.
  localparam int SlotCycles = 5;
  localparam int FrameSlots = FrameCycles / SlotCycles;
  localparam int AloneResetCycles = 20;
  localparam int FlipSlotLate[2] = '{13, 8};
  localparam int FlipSlotEarly[2] = '{12, 7};
  localparam int FlipBeat = 2;
  localparam int FlipBit = 40;
  localparam int FlipLeadMin[2] = '{10, 35};
  localparam int FlipLeadMax[2] = '{20, 45};
  localparam longint AloneTrafficTimeout = 20000;

  // Latest start of the session after a lone entry into UP, counted from die
  // 0's frame E. The lone die leaves UP by cycle 6 of its second receive
  // frame and passes DOWN and DESKEW, the slots it decided in UP go out, the
  // peer locks on two training slots and die 1 may hold for a frame. Die 0
  // then sees die 1 locked, and its proposal starts two frames after the frame
  // it is made in, die 1 one PHY delay later.
  localparam int LeaveUp = FrameCycles + 2 * PhyDelay + 6 + 2;
  localparam int Relock = 2 * SlotCycles + PhyDelay + 2 * SlotCycles + FrameCycles;
  localparam int Propose = 3 * SlotCycles + PhyDelay + 3 * FrameCycles + PhyDelay;
  localparam int RetrainBound = LeaveUp + Relock + Propose;

  // Training payload fields in beats 0 and 1 of a training slot
  function automatic bit train_ready(bit [127:0] beat);
    return beat[2];
  endfunction

  function automatic bit train_new_session(bit [127:0] beat);
    return beat[4];
  endfunction

  function automatic bit train_fresh(bit [127:0] beat);
    return beat[14];
  endfunction

  function automatic bit [31:0] train_epoch(bit [127:0] beat);
    return beat[47:16];
  endfunction

  function automatic int train_slot(bit [127:0] beat);
    return int'(beat[51:48]);
  endfunction

  function automatic bit [31:0] train_start_epoch(lc_tb_train_t t);
    return {t.beat[1:0], t.beat1[127:98]};
  endfunction

  // First cycle of the sender's transmit frame of an epoch
  function automatic longint train_frame_start(lc_tb_train_t t, bit [31:0] epoch);
    return t.cycle - longint'(SlotCycles * train_slot(t.beat)) +
        (longint'(epoch) - longint'(train_epoch(t.beat))) * longint'(FrameCycles);
  endfunction

  function automatic bit train_locked(bit [127:0] beat);
    return beat[3];
  endfunction

  function automatic bit [7:0] train_session(bit [127:0] beat);
    return beat[12:5];
  endfunction

  class lc_tb_ctl_tests extends lc_tb_reconf_tests;
    lc_tb_sem_tests sem;

    function new(int test_seed);
      super.new(test_seed);
      sem = new(test_seed);
    endfunction

    function bit owns_ctl(string test_name);
      return test_name inside {"ctl_table_first_config", "ctl_table_switches_e7", "ctl_table_switches_e6",
                               "ctl_replay_timeout_zero", "ctl_sem_label_edge", "ctl_session_relock",
                               "ctl_session_alone_d0", "ctl_session_alone_d1"};
    endfunction

    function int phase_of(int die, longint c);
      return int'((((c - envs[0].tx_base[die]) % FrameCycles) + FrameCycles) % FrameCycles);
    endfunction

    // An epoch and the first cycle of die 0's transmit frame of it. EPOCH is
    // read where no frame boundary falls inside the transfer.
    task epoch_origin(output bit [31:0] epoch, output longint start);
      lc_tb_apb_cmd read;
      int phase;
      do begin
        read = apb_cmd(0, 0, 1'b0, RegEpoch);
        apb_wait('{read});
        phase = phase_of(0, read.end_cycle);
      end while (phase < 3);
      epoch = read.rdata;
      start = read.end_cycle - longint'(phase);
    endtask

    // The next cycle, at least `ahead` cycles from now, in which a die samples
    // the control word of a new period
    task next_word_sample(int die, int ahead, output longint sample);
      bit [31:0] epoch;
      longint start;
      epoch_origin(epoch, start);
      sample = start + longint'(die * PhyDelay + WordSampleCycle);
      while (epoch % PeriodFrames != PeriodFrames - 1 || sample < cycle_now + longint'(ahead)) begin
        epoch++;
        sample += FrameCycles;
      end
    endtask

    // Polls STATUS on both dies until a cycle, and fails at the first
    // reading of table_mismatch
    task watch_table_check(longint last_cycle, longint from, string what);
      bit [31:0] status[2][2];
      while (cycle_now < last_cycle) begin
        read_regs(2'b01, 2'b11, RegStatus, status);
        for (int die = 0; die < 2; die++)
          if (status[0][die][7]) begin
            tb_error($sformatf("die%0d: %s: STATUS.table_mismatch reads 1 %0d cycles after cycle %0d with equal tables",
                               die, what, cycle_now - from, from));
            return;
          end
        wait_cycles(StatusPollGap);
      end
    endtask

    // No SCHEDULE fault, no switch_refused, and the words still compared.
    // The peer words are read once both dies have sent a word sampled after
    // the last table change in cycle `changed` had shown in the checksums.
    task expect_tables_agree(bit [31:0] count_before[2][2], longint changed, string what);
      bit [31:0] sum[2][2];
      bit [31:0] peer_sum[2][2];
      bit [31:0] peer_hi[2][2];
      bit [31:0] irq[2][2];
      read_regs(2'b01, 2'b11, RegIrqStatus, irq);
      for (int die = 0; die < 2; die++) begin
        if (irq[0][die][7] || irq[0][die][0])
          tb_error($sformatf("die%0d: %s: IRQ_STATUS %08h, switch_refused or fault set with equal tables", die, what,
                             irq[0][die]));
        expect_field(0, die, RegFaultStatus, 32'h1, 32'h0, {what, ", FAULT_STATUS"});
        expect_field(0, die, RegFaultCount, '1, count_before[0][die], {what, ", FAULT_COUNT"});
      end

      // Both words carry enabled and the same active checksum
      wait_until(changed + SumSettle + 2 * PeriodCycles + PhyDelay);
      read_regs(2'b01, 2'b11, RegTableSum, sum);
      read_regs(2'b01, 2'b11, RegPeerWord3, peer_sum);
      read_regs(2'b01, 2'b11, RegPeerWordHi, peer_hi);
      if (sum[0][0] != sum[0][1])
        tb_error($sformatf("%s: TABLE_SUM %08h and %08h with equal tables", what, sum[0][0], sum[0][1]));
      for (int die = 0; die < 2; die++) begin
        if (peer_sum[0][die] != sum[0][1-die] || !peer_hi[0][die][30])
          tb_error($sformatf("die%0d: %s: PEER_WORD_3 %08h and PEER_WORD_HI %08h, expected the peer's TABLE_SUM %08h and enabled",
                             die, what, peer_sum[0][die], peer_hi[0][die], sum[0][1-die]));
      end
    endtask

    // One first configuration after reset. Both dies write the same tables.
    // The die `last` writes its last table word and HOME_CTRL.enable in back
    // to back transfers, placed so that the enable completes shortly before
    // that die samples its next control word, while the checksum may still
    // miss the last word.
    task first_config(int last, int lead, string what);
      bit [31:0] count_before[2][2];
      lc_tb_apb_cmd table_write;
      lc_tb_apb_cmd enable;
      longint sample;
      int first;
      first = 1 - last;
      bring_up(2'b01);
      read_regs(2'b01, 2'b11, RegFaultCount, count_before);
      cfg_write(2'b01, 2'b11, RegIrqStatus, 32'hFF);

      std_tables(2'b01, 2'(1 << first), 1'b0);
      cfg_write(2'b01, 2'(1 << first), LastTableWord, LastTableValue);
      home_enable(2'b01, 2'(1 << first));

      std_tables(2'b01, 2'(1 << last), 1'b0);
      next_word_sample(last, lead + 40, sample);
      wait_until(sample - longint'(lead));
      table_write = apb_cmd(0, last, 1'b1, LastTableWord, LastTableValue);
      enable = apb_cmd(0, last, 1'b1, RegHomeCtrl, 32'h1);
      apb_wait('{table_write, enable});
      if (table_write.slverr || enable.slverr)
        tb_error($sformatf("%s: die%0d's last table write or enable answered PSLVERR", what, last));
      envs[0].model.cfg[last].write_reg(LastTableWord, LastTableValue);
      envs[0].model.cfg[last].write_reg(RegHomeCtrl, 32'h1);
      if (enable.start_cycle != table_write.end_cycle + 1 || enable.end_cycle >= sample)
        tb_error($sformatf("%s: enable from cycle %0d to %0d after the table write ending in cycle %0d, expected back to back and before the word sample in cycle %0d",
                           what, enable.start_cycle, enable.end_cycle, table_write.end_cycle, sample));
      figures.push_back($sformatf("%s: die%0d's last table write completed %0d and its enable %0d cycles before it sampled its control word",
                                  what, last, sample - table_write.end_cycle, sample - enable.end_cycle));

      watch_table_check(sample + WatchPeriods * PeriodCycles, enable.end_cycle,
                        $sformatf("%s, after die%0d's enable", what, last));
      expect_tables_agree(count_before, table_write.end_cycle, what);
    endtask

    // Test: the first configuration after reset, the later die's enable
    // written right after its last table word, die 1 last and then die 0 last
    task test_table_first_config();
      first_config(1, 45, "die 1 enabled last");
      if (error_count > 0) return;
      for (int die = 0; die < 2; die++) begin
        envs[0].model.die_reset(die, cycle_now);
        envs[0].init_seen[die] = 1'b0;
      end
      first_config(0, 80, "die 0 enabled last");
    endtask

    // Reset of both dies as in bring_up, die 1 leaving reset `lag` cycles
    // after die 0, as separate resets may
    task bring_up_apart(int lag);
      used |= 2'b01;
      envs[0].clock_on = 1'b1;
      envs[0].rst_n[0] = 1'b0;
      envs[0].rst_n[1] = 1'b0;
      envs[0].phy_up = 1'b0;
      wait_cycles(20);
      envs[0].rst_n[0] = 1'b1;
      wait_cycles(lag);
      envs[0].rst_n[1] = 1'b1;
      wait_cycles(10);
      envs[0].phy_up = 1'b1;
      wait_link_up(2'b01, "reset");
    endtask

    task wait_switch_idle(string what);
      bit [31:0] status[2][2];
      longint deadline;
      deadline = cycle_now + SwitchIdleTimeout;
      do begin
        read_regs(2'b01, 2'b11, RegSwitchStatus, status);
        if (status[0][0][1:0] == 2'b00 && status[0][1][1:0] == 2'b00) return;
        wait_cycles(StatusPollGap);
      end while (cycle_now < deadline);
      tb_error($sformatf("%s: SWITCH_STATUS %08h %08h, still armed or busy", what, status[0][0], status[0][1]));
    endtask

    // Test: two-die switches of must-match tables at epochs E with
    // E mod 8 = residue. At 7 slot 1 of SCHEDULE moves between domains 1
    // and 3, at 6 a word of the region table changes. Every switch is taken
    // on both dies, and the tables never differ, so the table check must
    // stay quiet throughout. The dies leave reset 41 cycles apart.
    task test_table_switches(int residue, int count);
      bit [31:0] count_before[2][2];
      bit [31:0] down_before[2][2];
      longint last_boundary;
      bring_up_apart(ResetLag);
      std_tables(2'b01);
      clear_log(2'b01, 2'b11);
      read_regs(2'b01, 2'b11, RegFaultCount, count_before);
      read_regs(2'b01, 2'b11, RegLinkDownCount, down_before);
      for (int k = 0; k < count; k++) begin
        bit [15:0] addr;
        bit [31:0] value;
        bit [31:0] now;
        bit [31:0] epoch;
        longint seen;
        longint boundary;
        string what;
        addr = residue == PeriodFrames - 1 ? RegSchedule : SwitchedRegionWord;
        value = envs[0].model.cfg[0].active_value(addr);
        if (addr == RegSchedule) value[2*MovedSlot+:2] = value[2*MovedSlot+:2] == 2'd1 ? 2'd3 : 2'd1;
        else value = value ^ 32'h0000_00FF;
        wait_switch_idle($sformatf("before switch %0d", k));
        shadow_write(2'b01, 2'b11, addr, value);
        epoch_now(now);
        epoch = now + MinLead + 1;
        while (epoch % PeriodFrames != residue) epoch++;
        what = $sformatf("switch %0d of %03h to %08h at epoch %0d", k, addr, value, epoch);
        for (int die = 0; die < 2; die++) arm(2'b01, die, epoch);
        settle_switch(2'b01, epoch, seen, boundary);
        wait_epoch(epoch + 1, seen);
        wait_cycles(PhyDelay + 24);
        for (int die = 0; die < 2; die++) expect_status(0, die, -1, k + 1, what);
        expect_regs(2'b01, 2'b11, addr);
        last_boundary = boundary;
        watch_table_check(boundary + CheckedAfterSwitch, boundary, what);
        if (error_count > 0 && !keep_going) return;
      end
      expect_tables_agree(count_before, last_boundary + FrameCycles + PhyDelay,
                          $sformatf("after %0d switches at epochs %0d mod 8", count, residue));
      for (int die = 0; die < 2; die++)
        expect_field(0, die, RegLinkDownCount, '1, down_before[0][die], "LINK_DOWN_COUNT after the switches");
    endtask

    // Test: REPLAY_TIMEOUT of 0 on both dies, with non-coherent traffic in
    // every domain. The first slot of domain 1 from die 0 fails its CRC at
    // die 1, and so does the copy sent after the nak. Die 1 raises no second
    // nak, so only the replay timeout can bring the slot again.
    task test_replay_timeout_zero();
      lc_tb_txn first;
      lc_tb_err_cmd cuts[2];
      bit [31:0] crc_before[2][2];
      bit [31:0] replays_before[2][2];
      bit [31:0] down_before[2][2];
      bit [31:0] crc_after[2][2];
      bit [31:0] replays_after[2][2];
      bit [21:0] line;
      longint deadline;
      longint bound;

      bring_up(2'b01);
      std_tables(2'b01);
      cfg_write(2'b01, 2'b11, RegReplayTimeout, 32'h0);
      read_regs(2'b01, 2'b11, RegCrcErrors + 16'd4, crc_before);
      read_regs(2'b01, 2'b11, RegReplays + 16'd4, replays_before);
      read_regs(2'b01, 2'b11, RegLinkDownCount, down_before);

      // A read of die 1's memory is the first packet of domain 1 from die 0.
      // Both errors match its line, so the second one takes the next copy of
      // the same slot.
      first = make_txn(0, 0, 1'b0, window_addr(0, 0, FirstReadPage), 4, 3'd4, BurstIncr, 4'd1);
      line = 22'((first.addr - envs[0].model.cfg[0].window_base) >> 6);
      foreach (cuts[k]) begin
        cuts[k] = new();
        cuts[k].dir = 0;
        cuts[k].slot = -1;
        cuts[k].domain = 1;
        cuts[k].beat = 2;
        cuts[k].bit_index = 40;
        cuts[k].nonnull = 1'b1;
        cuts[k].match_line = 1'b1;
        cuts[k].line = line;
        cuts[k].at_cycle = -1;
        cuts[k].not_before = cycle_now;
        envs[0].err_q.push_back(cuts[k]);
      end
      envs[0].push(first);

      // Single-line reads and full-line writes in every domain of both dies.
      // Domain 1 starts later on both dies, so that no response shares the
      // first read's slot.
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++) begin
          lc_tb_gen g;
          g = make_gen(0, die, d, stream_seed(die, d, 61));
          g.count = RequestsPerStream;
          g.single_line = 1'b1;
          g.remote_percent = 80;
          g.gap_min = 0;
          g.gap_max = 20;
          g.start = cycle_now + (d == 1 ? 2 * FrameCycles : 0);
          g.run();
        end

      deadline = cycle_now + 10 * FrameCycles;
      while (!cuts[1].done && cycle_now < deadline) @(tick);
      if (!cuts[0].done || !cuts[1].done) begin
        tb_error($sformatf("the read of line %06h left die 0 %0d times in %0d cycles, expected twice for the two errors",
                           line, int'(cuts[0].done) + int'(cuts[1].done), 10 * FrameCycles));
        return;
      end
      if (cuts[1].hit_slot == cuts[0].hit_slot && cuts[1].hit_cycle - cuts[0].hit_cycle <= 2 * FrameCycles)
        tb_error($sformatf("both errors hit slot %0d in consecutive frames, which takes the link down",
                           cuts[0].hit_slot));
      figures.push_back($sformatf("the read failed in slot %0d in cycle %0d and its copy in slot %0d in cycle %0d",
                                  cuts[0].hit_slot, cuts[0].hit_cycle, cuts[1].hit_slot, cuts[1].hit_cycle));

      // Every stream carries at most 2 * RequestsPerStream slots in each
      // direction, requests and responses, and the lost copies cost two more
      // round trips
      bound = longint'((2 * RequestsPerStream + 3) * AckRoundTrip + MemLatency + 2 * FrameCycles);
      wait_idle(2'b01, bound, "traffic with REPLAY_TIMEOUT 0 after a failed resend");
      if (error_count > 0) return;
      figures.push_back($sformatf("every request completed %0d cycles after the second error, bound %0d",
                                  cycle_now - cuts[1].hit_cycle, bound));

      read_regs(2'b01, 2'b11, RegCrcErrors + 16'd4, crc_after);
      read_regs(2'b01, 2'b11, RegReplays + 16'd4, replays_after);
      if (crc_after[0][1] != crc_before[0][1] + 2)
        tb_error($sformatf("die1: CRC_ERRORS[1] rose by %0d, expected 2", crc_after[0][1] - crc_before[0][1]));
      if (replays_after[0][0] < replays_before[0][0] + 2)
        tb_error($sformatf("die0: REPLAYS[1] rose by %0d, expected the nak's rewind and at least one timeout rewind",
                           replays_after[0][0] - replays_before[0][0]));
      for (int die = 0; die < 2; die++)
        expect_field(0, die, RegLinkDownCount, '1, down_before[0][die], "LINK_DOWN_COUNT with REPLAY_TIMEOUT 0");
    endtask

    // Test: a SEM_LABEL write on die 0 against a try-acquire of each domain
    // on die 0, swept over the cycle the operation reaches the semaphore unit
    // (from the port latency formula) around the cycle the write completes.
    // An arrival before the completion cycle must see the old label, which
    // equals the requester's, and be granted. An arrival in the completion
    // cycle or later must see the new one and answer SLVERR with reason 1.
    // Local arrivals of domain d fall on turn cycle d, so the four domains
    // between them reach every distance to the completion cycle.
    task test_sem_label_edge();
      int seen[int];
      string outcomes;
      bring_up(2'b01);
      std_tables(2'b01);
      outcomes = "";
      for (int d = 0; d < 4; d++) begin
        for (int lead = WriteLeadFirst; lead <= WriteLeadLast; lead++) begin
          lc_tb_txn t;
          lc_tb_apb_cmd write;
          longint arrive;
          int distance;
          bit expect_new;
          cfg_write(2'b01, 2'b01, RegSemLabel + 16'(4 * RacedSem), RequesterLabel);
          cfg_write(2'b01, 2'b01, RegFaultStatus, 32'h1);
          t = sem.sem_op(0, 0, SemAcquire, RacedSem, 4'(d), "races a SEM_LABEL write");
          t.sem.label_from_port = 1'b1;
          t.not_before = cycle_now + 40;
          t.force_present = 1'b1;
          arrive = sem.sem_arrival(0, 0, d, RacedSem, 1'b0, t.not_before, -1);
          write = apb_cmd(0, 0, 1'b1, RegSemLabel + 16'(4 * RacedSem), OtherLabel);
          envs[0].push(t);
          wait_until(arrive - longint'(lead));
          envs[0].apb_q[0].push_back(write);
          while (!write.done) @(tick);
          wait_txns('{t}, 6000, "try-acquire racing a SEM_LABEL write");
          if (t.done_cycle < 0) return;
          if (write.slverr) tb_error("SEM_LABEL write answered PSLVERR");
          envs[0].model.cfg[0].write_reg(RegSemLabel + 16'(4 * RacedSem), OtherLabel);

          arrive = sem.sem_arrival(0, 0, d, RacedSem, 1'b0, t.accept_cycle, -1);
          distance = int'(arrive - write.end_cycle);
          expect_new = distance >= 0;
          if (seen.exists(distance)) seen[distance]++;
          else seen[distance] = 1;
          outcomes = {outcomes, $sformatf(" d%0d:%0d:%s", d, distance, sem_seen_name(t.sem.seen))};
          if (t.sem.seen != (expect_new ? SeenError : SeenGranted)) begin
            tb_error($sformatf("domain %0d try-acquire reaching the unit in cycle %0d, %0d cycles %s the SEM_LABEL write completed (cycle %0d), answered %s, expected %s of the %s label",
                               d, arrive, distance < 0 ? -distance : distance, distance < 0 ? "before" : "after",
                               write.end_cycle, sem_seen_name(t.sem.seen),
                               sem_seen_name(expect_new ? SeenError : SeenGranted), expect_new ? "new" : "old"));
            if (!keep_going) return;
          end else if (expect_new) begin
            expect_field(0, 0, RegFaultStatus, 32'h0000_F373, sem_fault_status(4'(d), d, 1'b0),
                         $sformatf("label denial %0d cycles after the write, FAULT_STATUS", distance));
            expect_field(0, 0, RegFaultLine, '1, sem_fault_line(RacedSem, SemAcquire, 0, ReasonLabel),
                         $sformatf("label denial %0d cycles after the write, FAULT_LINE", distance));
          end else begin
            expect_field(0, 0, RegFaultStatus, 32'h1, 32'h0, "no fault for a grant under the old label");
          end
          if (t.sem.seen == SeenGranted) begin
            cfg_write(2'b01, 2'b01, RegSemLabel + 16'(4 * RacedSem), RequesterLabel);
            sem.sem_step(0, 0, SemRelease, RacedSem, 4'(d), SeenOkay, "release after the race");
          end
        end
      end
      figures.push_back($sformatf("try-acquire against a SEM_LABEL write, domain:arrival minus completion:answer:%s",
                                  outcomes));
      for (int distance = EdgeLow; distance <= EdgeHigh; distance++)
        if (!seen.exists(distance))
          tb_error($sformatf("no try-acquire reached the unit %0d cycles from the completion of a SEM_LABEL write",
                             distance));
      sem.sem_wait_quiet(2'b01, 20000, "SEM_LABEL races");
    endtask

    // Test: both dies up in session 1 with traffic, then die 0 reset alone.
    // Die 1 echoes die 0's proposal of a new session, and one bit error in
    // the echo's slot makes die 0's receiver drop its lock before any echo
    // has arrived. Die 0 withdraws and proposes again, while die 1 goes on
    // echoing the first proposal until the withdrawal reaches it. Every new
    // session raises the session number by exactly one.
    task test_session_relock();
      bit [31:0] session_before[2][2];
      bit [31:0] down_before[2][2];
      bit [31:0] status[2][2];
      bit [31:0] down_after[2][2];
      bit [7:0] proposed;
      longint released;
      longint proposal;
      longint ready_since;
      longint echo;
      longint deadline;
      int scanned;
      int proposals;
      bit was_ready;
      bit unlocked;

      bring_up(2'b01);
      std_tables(2'b01);
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++) traffic(0, die, d, stream_seed(die, d, 71), 20, 30, 8);
      wait_idle(2'b01, 40000, "traffic of the first session");
      read_regs(2'b01, 2'b11, RegStatus, session_before);
      read_regs(2'b01, 2'b11, RegLinkDownCount, down_before);
      cfg_write(2'b01, 2'b10, RegIrqStatus, 32'hFF);

      // Die 1 keeps its local traffic going through die 0's reset
      for (int d = 0; d < 4; d++) begin
        lc_tb_gen g;
        g = make_gen(0, 1, d, stream_seed(1, d, 72));
        g.count = 60;
        g.max_beats = 8;
        g.remote_percent = 0;
        g.start = cycle_now;
        g.run();
      end
      wait_cycles(200);

      envs[0].log_train = 1'b1;
      envs[0].mem_range_check[0] = 1'b0;
      envs[0].rst_n[0] = 1'b0;
      envs[0].init_seen[0] = 1'b0;
      wait_cycles(ResetCycles);
      envs[0].model.die_reset(0, cycle_now);
      envs[0].rst_n[0] = 1'b1;
      released = cycle_now;

      // Die 0's first proposal after the reset that it keeps for two slots,
      // and die 1's first echo of it. A proposal made just before die 1 moves
      // its frame to die 0's is withdrawn at once.
      proposal = -1;
      echo = -1;
      scanned = 0;
      was_ready = 1'b0;
      deadline = cycle_now + HandshakeTimeout;
      while (echo < 0 && cycle_now < deadline) begin
        @(tick);
        while (scanned < envs[0].train_log.size()) begin
          lc_tb_train_t t;
          t = envs[0].train_log[scanned++];
          if (t.cycle <= released) continue;
          if (t.dir == 0 && proposal < 0) begin
            if (train_ready(t.beat) && was_ready) begin
              proposal = ready_since;
              proposed = train_session(t.beat);
            end
            if (train_ready(t.beat) && !was_ready) ready_since = t.cycle;
            was_ready = train_ready(t.beat);
          end else if (t.dir == 1 && proposal >= 0 && t.cycle > proposal + PhyDelay && train_ready(t.beat)) begin
            echo = t.cycle;
            break;
          end
        end
      end
      if (echo < 0) begin
        tb_error($sformatf("no proposal and echo of a new session within %0d cycles of die 0's reset", HandshakeTimeout));
        return;
      end
      for (int beat = 1; beat < 5; beat++) begin
        lc_tb_err_cmd cut;
        cut = new();
        cut.dir = 1;
        cut.slot = -1;
        cut.domain = -1;
        cut.beat = beat;
        cut.bit_index = 7;
        cut.at_cycle = echo + longint'(beat);
        cut.not_before = 0;
        envs[0].err_q.push_back(cut);
      end

      // Die 0's payload shows its receiver unlocked once the bad slot has
      // arrived, then its proposals until both dies are up
      wait_until(released + SweepCycles + 100);
      wait_link_up(2'b01, "die 0 reset");
      unlocked = 1'b0;
      proposals = 0;
      was_ready = 1'b0;
      foreach (envs[0].train_log[i]) begin
        lc_tb_train_t t;
        t = envs[0].train_log[i];
        if (t.dir != 0 || t.cycle <= released) continue;
        if (t.cycle > echo + PhyDelay && t.cycle < echo + PhyDelay + LockWatch && !train_locked(t.beat))
          unlocked = 1'b1;
        if (train_ready(t.beat) && !was_ready) proposals++;
        was_ready = train_ready(t.beat);
      end
      envs[0].log_train = 1'b0;
      if (!unlocked)
        tb_error($sformatf("die 0's receiver kept its lock after the bad slot of die 1's echo in cycle %0d", echo));
      figures.push_back($sformatf("die 0 proposed session %0d in cycle %0d, die 1 echoed in cycle %0d, %0d proposals in all",
                                  proposed, proposal, echo, proposals));

      // One entry into UP on die 1 per new session since the reset
      read_regs(2'b01, 2'b11, RegStatus, status);
      read_regs(2'b01, 2'b11, RegLinkDownCount, down_after);
      begin
        int sessions;
        sessions = int'(down_after[0][1] - down_before[0][1]);
        for (int die = 0; die < 2; die++)
          if (status[0][die][15:8] != session_before[0][1][15:8] + 8'(sessions))
            tb_error($sformatf("die%0d: STATUS.session %0d, expected %0d (session %0d before the reset, %0d entries of die 1 into UP since)",
                               die, status[0][die][15:8], session_before[0][1][15:8] + 8'(sessions),
                               session_before[0][1][15:8], sessions));
        figures.push_back($sformatf("STATUS.session %0d before die 0's reset and %0d after, sessions started: %0d",
                                    session_before[0][1][15:8], status[0][1][15:8], sessions));
      end
      expect_field(0, 1, RegIrqStatus, 32'h10, 32'h10, "IRQ_STATUS.peer_reset on die 1");

      // Die 0 is configured again and both dies carry traffic
      std_tables(2'b01, 2'b01);
      envs[0].mem_range_check[0] = 1'b1;
      wait_idle(2'b01, 100000, "die 1's local traffic across the reset");
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++) traffic(0, die, d, stream_seed(die, d, 73), 20, 30, 8);
      wait_idle(2'b01, 40000, "traffic of the new session");
    endtask

    // Sequence number of the first slot of each direction and domain in the
    // final session, -1 until one is logged
    int first_seq[2][4];
    int wire_scanned;

    function void check_first_slots(longint final_start[2], string what);
      while (wire_scanned < envs[0].wire_log.size()) begin
        lc_tb_wire_t w;
        int owner;
        w = envs[0].wire_log[wire_scanned++];
        owner = int'(envs[0].model.cfg[w.dir].slot_owner[w.slot]);
        if (w.cycle <= final_start[w.dir] || first_seq[w.dir][owner] >= 0) continue;
        first_seq[w.dir][owner] = int'(w.seq);
        if (w.seq != 4'd0)
          tb_error($sformatf("%s: die%0d's first slot of domain %0d in the final session (slot %0d, cycle %0d) has seq %0d, expected 0",
                             what, w.dir, owner, w.slot, w.cycle, w.seq));
      end
    endfunction

    function void plain_traffic(int die, int d, int salt, int count);
      lc_tb_gen g;
      g = make_gen(0, die, d, stream_seed(die, d, salt));
      g.count = count;
      g.gap_max = 30;
      g.max_beats = 8;
      g.start = cycle_now;
      g.run();
    endfunction

    // Entries of a die into UP after cycle `from`, each as the slot 1 of its
    // start frame, which is the last training slot and carries the handshake
    function void up_entries(int die, longint from, ref lc_tb_train_t entries[$]);
      bit sent[longint];
      entries.delete();
      foreach (envs[0].train_log[i])
        if (envs[0].train_log[i].dir == die) sent[envs[0].train_log[i].cycle] = 1'b1;
      foreach (envs[0].train_log[i]) begin
        lc_tb_train_t t;
        t = envs[0].train_log[i];
        if (t.dir != die || t.cycle <= from || train_slot(t.beat) != 1 || !train_ready(t.beat)) continue;
        if (t.cycle + SlotCycles < cycle_now - 1 && !sent.exists(t.cycle + SlotCycles)) entries.push_back(t);
      end
    endfunction

    function string entries_text(lc_tb_train_t entries[$]);
      string text;
      text = "";
      foreach (entries[i])
        text = {text, $sformatf(" epoch %0d (cycle %0d, session %0d, %s, fresh %0d)", train_epoch(entries[i].beat),
                                entries[i].cycle - SlotCycles, train_session(entries[i].beat),
                                train_new_session(entries[i].beat) ? "new" : "resumed",
                                train_fresh(entries[i].beat))};
      return text == "" ? " none" : text;
    endfunction

    // One reset and bit error, then the final session
    task alone_trial(int victim, int flip_slot, int trial);
      lc_tb_txn at_risk[$];
      lc_tb_train_t proposal;
      lc_tb_train_t echo;
      lc_tb_train_t flipped;
      lc_tb_train_t entries[2][$];
      lc_tb_train_t final_entry[2];
      lc_tb_err_cmd cut;
      bit [31:0] status[2][2];
      bit [31:0] start_epoch;
      bit entered[2];
      longint released;
      longint proposed;
      longint frame_e[2];
      longint flip_cycle;
      longint deadline;
      longint first_start[2];
      longint final_start[2];
      longint queued;
      int missing;
      int survivor;
      int scanned;
      int failed_at_session;
      bit proposing;
      bit found;
      string what;
      survivor = 1 - victim;
      what = $sformatf("trial %0d, die%0d reset, flip in its slot %0d", trial, victim, flip_slot);

      // Traffic across the reset, longer on the survivor
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++) plain_traffic(die, d, 81 + trial, die == survivor ? 80 : 40);
      wait_cycles(600);
      cfg_write(2'b01, 2'(1 << survivor), RegIrqStatus, 32'hFF);

      // Victim reset, its queued requests dropped. The survivor's requests
      // to the peer may now end with SLVERR at a new session.
      envs[0].train_log.delete();
      envs[0].wire_log.delete();
      envs[0].log_train = 1'b1;
      envs[0].log_wire_all = 1'b1;
      for (int d = 0; d < 4; d++) begin
        envs[0].ar_q[victim][d].delete();
        envs[0].aw_q[victim][d].delete();
        envs[0].coh_q[victim][d].delete();
        foreach (envs[0].rd_out[survivor][d][i]) at_risk.push_back(envs[0].rd_out[survivor][d][i]);
        foreach (envs[0].wr_out[survivor][d][i]) at_risk.push_back(envs[0].wr_out[survivor][d][i]);
        foreach (envs[0].ar_q[survivor][d][i]) at_risk.push_back(envs[0].ar_q[survivor][d][i]);
        foreach (envs[0].aw_q[survivor][d][i]) at_risk.push_back(envs[0].aw_q[survivor][d][i]);
      end
      foreach (at_risk[i]) at_risk[i].session_risk = 1'b1;
      envs[0].mem_range_check[victim] = 1'b0;
      envs[0].rst_n[victim] = 1'b0;
      envs[0].init_seen[victim] = 1'b0;
      wait_cycles(AloneResetCycles);
      envs[0].model.die_reset(victim, cycle_now);
      envs[0].rst_n[victim] = 1'b1;
      released = cycle_now;

      // Die 0's proposal of a new session and die 1's echo of it. Beat 1 of
      // an entry is logged a cycle after beat 0.
      scanned = 0;
      proposing = 1'b0;
      found = 1'b0;
      deadline = released + HandshakeTimeout;
      while (!found && cycle_now < deadline) begin
        @(tick);
        while (!found && scanned < envs[0].train_log.size() && envs[0].train_log[scanned].cycle < cycle_now - 1) begin
          lc_tb_train_t t;
          t = envs[0].train_log[scanned++];
          if (t.dir == 0) begin
            if (!proposing || !train_ready(t.beat) || train_start_epoch(t) != train_start_epoch(proposal))
              proposed = t.cycle;
            proposing = train_ready(t.beat) && train_new_session(t.beat);
            if (proposing) proposal = t;
          end else if (proposing && train_ready(t.beat) && train_new_session(t.beat) &&
                       train_start_epoch(t) == train_start_epoch(proposal)) begin
            echo  = t;
            found = 1'b1;
          end
        end
      end
      if (!found) begin
        tb_error($sformatf("%s: no proposal of a new session and echo of it within %0d cycles of the reset", what,
                           HandshakeTimeout));
        return;
      end
      start_epoch = train_start_epoch(proposal);
      frame_e[0] = train_frame_start(proposal, start_epoch);
      frame_e[1] = train_frame_start(echo, start_epoch);
      if (frame_e[1] != frame_e[0] + PhyDelay)
        tb_error($sformatf("%s: die 1's frame %0d starts in cycle %0d, die 0's in cycle %0d, expected the PHY delay between them",
                           what, start_epoch, frame_e[1], frame_e[0]));
      if (echo.cycle + SlotCycles - 1 + PhyDelay >= frame_e[0])
        tb_error($sformatf("%s: die 1's echo of epoch %0d left in cycle %0d and reaches die 0 after its frame starts in cycle %0d",
                           what, start_epoch, echo.cycle, frame_e[0]));

      // The bit error in the victim's training slot
      flip_cycle = frame_e[victim] - longint'(SlotCycles * (FrameSlots - flip_slot) - FlipBeat);
      if (flip_cycle <= cycle_now + 1) begin
        tb_error($sformatf("%s: echo seen in cycle %0d, too late for the bit error in cycle %0d", what, cycle_now,
                           flip_cycle));
        return;
      end
      cut = new();
      cut.dir = victim;
      cut.slot = -1;
      cut.domain = -1;
      cut.beat = FlipBeat;
      cut.bit_index = FlipBit;
      cut.at_cycle = flip_cycle;
      cut.not_before = 0;
      envs[0].err_q.push_back(cut);
      wait_until(flip_cycle + 2);

      found = 1'b0;
      foreach (envs[0].train_log[i])
        if (envs[0].train_log[i].dir == victim && envs[0].train_log[i].cycle == flip_cycle - FlipBeat) begin
          flipped = envs[0].train_log[i];
          found = 1'b1;
        end
      if (!cut.done || cut.hit_cycle != flip_cycle || !found || train_slot(flipped.beat) != flip_slot ||
          train_epoch(flipped.beat) != start_epoch - 1 || !train_ready(flipped.beat) ||
          train_start_epoch(flipped) != start_epoch || flipped.cycle < frame_e[victim] - FlipLeadMax[victim] ||
          flipped.cycle + SlotCycles - 1 > frame_e[victim] - FlipLeadMin[victim]) begin
        tb_error($sformatf("%s: the bit error in cycle %0d did not hit die%0d's training slot %0d of epoch %0d with the handshake of epoch %0d, %0d to %0d cycles before cycle %0d",
                           what, flip_cycle, victim, flip_slot, start_epoch - 1, start_epoch,
                           FlipLeadMax[victim], FlipLeadMin[victim], frame_e[victim]));
        return;
      end

      // Final entries into UP
      wait_until(frame_e[0] + RetrainBound + 2 * FrameCycles);
      for (int die = 0; die < 2; die++) begin
        up_entries(die, proposal.cycle, entries[die]);
        entered[die] = 1'b0;
        foreach (entries[die][i]) if (train_epoch(entries[die][i].beat) == start_epoch) entered[die] = 1'b1;
      end
      figures.push_back($sformatf("%s: die 0 proposed epoch %0d (session %0d) in cycle %0d, die 1 echoed in cycle %0d, bit error in cycle %0d, %0d cycles before die%0d's frame %0d",
                                  what, start_epoch, train_session(proposal.beat), proposed, echo.cycle,
                                  flip_cycle, frame_e[victim] - flip_cycle, victim, start_epoch));
      for (int die = 0; die < 2; die++)
        figures.push_back($sformatf("%s: die%0d entered UP at%s", what, die, entries_text(entries[die])));
      if (!(entered[victim] && !entered[survivor]))
        tb_error($sformatf("%s: die 0 %s and die 1 %s UP at epoch %0d, expected die%0d alone after die%0d lost its lock",
                           what, entered[0] ? "entered" : "did not enter", entered[1] ? "entered" : "did not enter",
                           start_epoch, victim, survivor));
      for (int die = 0; die < 2; die++) begin
        if (entries[die].size() == 0) begin
          tb_error($sformatf("%s: die%0d did not enter UP after the reset", what, die));
          return;
        end
        final_entry[die] = entries[die][$];
        first_start[die] = entries[die][0].cycle - SlotCycles;
        final_start[die] = final_entry[die].cycle - SlotCycles;
        foreach (envs[0].train_log[i])
          if (envs[0].train_log[i].dir == die && envs[0].train_log[i].cycle > final_entry[die].cycle) begin
            tb_error($sformatf("%s: die%0d sends training slots again in cycle %0d, after entering UP in cycle %0d",
                               what, die, envs[0].train_log[i].cycle, final_start[die]));
            return;
          end
      end
      if (final_start[1] != final_start[0] + PhyDelay || train_epoch(final_entry[0].beat) != train_epoch(final_entry[1].beat) ||
          train_session(final_entry[0].beat) != train_session(final_entry[1].beat))
        tb_error($sformatf("%s: die 0 last entered UP at epoch %0d (session %0d) in cycle %0d, die 1 at epoch %0d (session %0d) in cycle %0d",
                           what, train_epoch(final_entry[0].beat), train_session(final_entry[0].beat), final_start[0],
                           train_epoch(final_entry[1].beat), train_session(final_entry[1].beat), final_start[1]));
      if (final_start[1] - frame_e[0] > RetrainBound)
        tb_error($sformatf("%s: both dies up %0d cycles after die 0's frame %0d, bound %0d", what,
                           final_start[1] - frame_e[0], start_epoch, RetrainBound));
      figures.push_back($sformatf("%s: both dies up in session %0d from epoch %0d, die 1 %0d cycles after die 0's frame %0d (bound %0d)",
                                  what, train_session(final_entry[0].beat), train_epoch(final_entry[0].beat),
                                  final_start[1] - frame_e[0], start_epoch, RetrainBound));
      foreach (first_seq[dir, d]) first_seq[dir][d] = -1;
      wire_scanned = 0;
      check_first_slots(final_start, what);
      if (error_count > 0 && !keep_going) return;

      // Exact answers from the final session start
      foreach (at_risk[i])
        if (at_risk[i].accept_cycle < 0 || at_risk[i].accept_cycle >= final_start[survivor])
          at_risk[i].session_risk = 1'b0;

      // Victim's sweep, STATUS and tables, then new traffic
      wait_until(released + SweepCycles + 100);
      wait_link_up(2'b01, what);
      read_regs(2'b01, 2'b11, RegStatus, status);
      for (int die = 0; die < 2; die++)
        if (status[0][die][15:8] != train_session(final_entry[die].beat))
          tb_error($sformatf("%s: die%0d STATUS.session %0d, the handshake of its last entry into UP carried %0d", what,
                             die, status[0][die][15:8], train_session(final_entry[die].beat)));
      std_tables(2'b01, 2'(1 << victim));
      envs[0].mem_range_check[victim] = 1'b1;
      for (int die = 0; die < 2; die++) for (int d = 0; d < 4; d++) plain_traffic(die, d, 91 + trial, 16);
      queued = cycle_now;

      // First slots of every domain
      deadline = cycle_now + AloneTrafficTimeout;
      do begin
        wait_cycles(16);
        missing = 0;
        check_first_slots(final_start, what);
        foreach (first_seq[dir, d]) if (first_seq[dir][d] < 0) missing++;
      end while (missing > 0 && cycle_now < deadline);
      foreach (first_seq[dir, d])
        if (first_seq[dir][d] < 0)
          tb_error($sformatf("%s: die%0d sent no header or data slot of domain %0d in the final session within %0d cycles",
                             what, dir, d, AloneTrafficTimeout));
      expect_field(0, survivor, RegIrqStatus, 32'h10, 32'h10, $sformatf("%s: IRQ_STATUS.peer_reset", what));

      wait_idle(2'b01, AloneTrafficTimeout, $sformatf("%s: traffic of the final session", what));
      figures.push_back($sformatf("%s: traffic of the final session done %0d cycles after it was queued", what,
                                  cycle_now - queued));
      foreach (envs[0].train_log[i])
        if (envs[0].train_log[i].cycle > final_entry[envs[0].train_log[i].dir].cycle) begin
          tb_error($sformatf("%s: die%0d left UP again, training slot in cycle %0d", what, envs[0].train_log[i].dir,
                             envs[0].train_log[i].cycle));
          break;
        end

      // SLVERR only for a request to the peer accepted before the final
      // session start, and no earlier than the survivor's first new session
      failed_at_session = 0;
      foreach (at_risk[i]) begin
        if (at_risk[i].done_cycle < 0 || at_risk[i].resp != RespSlverr) continue;
        failed_at_session++;
        if (at_risk[i].accept_cycle >= final_start[survivor] || at_risk[i].done_cycle < first_start[survivor])
          tb_error($sformatf("%s: %s accepted in cycle %0d answered SLVERR in cycle %0d, the survivor's sessions started in cycles %0d and %0d",
                             what, at_risk[i].describe(), at_risk[i].accept_cycle, at_risk[i].done_cycle,
                             first_start[survivor], final_start[survivor]));
      end
      figures.push_back($sformatf("%s: %0d of die%0d's %0d requests at risk answered SLVERR", what, failed_at_session,
                                  survivor, at_risk.size()));
      envs[0].log_train = 1'b0;
      envs[0].log_wire_all = 1'b0;
    endtask

    // Test: one die reset alone, and a bit error in one of its last training
    // slots before frame E of the new session, on the way to the other die.
    // The slot costs the other die its lock just before the start, so the
    // reset die enters UP alone and a second new session must follow. Two
    // trials, with the error in the later and the earlier slot of the window.
    task test_session_alone(int victim);
      bring_up(2'b01);
      std_tables(2'b01);
      alone_trial(victim, FlipSlotLate[victim], 0);
      if (error_count > 0 && !keep_going) return;
      alone_trial(victim, FlipSlotEarly[victim], 1);
    endtask

    task run_ctl(string test_name);
      case (test_name)
        "ctl_table_first_config": test_table_first_config();
        "ctl_table_switches_e7": test_table_switches(7, 6);
        "ctl_table_switches_e6": test_table_switches(6, 4);
        "ctl_replay_timeout_zero": test_replay_timeout_zero();
        "ctl_sem_label_edge": test_sem_label_edge();
        "ctl_session_relock": test_session_relock();
        "ctl_session_alone_d0": test_session_alone(0);
        "ctl_session_alone_d1": test_session_alone(1);
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
    endtask
  endclass

endpackage
