// Top-level tests of retried peer reads, home writes of snoop data and reads held at the enable

package lc_tb_coh4_tests_pkg;
  import lc_pkg::*;
  import lc_tb_pkg::*;
  import lc_tb_tests_pkg::*;
  import lc_tb_port_tests_pkg::*;
  import lc_tb_coh_pkg::*;
  import lc_tb_coh_tests_pkg::*;
  import lc_tb_retry_tests_pkg::*;

  localparam int RetryDomain = 3;
  localparam int RetrySetFirst = 720;
  localparam int RetryTrials = 8;
  localparam int RetryReadPhase = 8;
  localparam int SfSetCount = 1024;
  // Domain 3 keeps way 15 alone, ways 12 to 14 go to domain 2
  localparam bit [31:0] SfWaysOneWay = 32'hEAA9_5540;
  localparam longint RetryTimeout = 6000;
  // The write-back's W beats reach die 0's memory 44 cycles or more after the
  // first memory read of B, so at this latency the read returns the line
  // from before the write-back
  localparam int RetryMemLatency = 32;

  localparam int FaultDomain = 1;
  localparam bit [7:0] DenyLabel = 8'd9;
  // Confidentiality and integrity bit 3: neither rule passes against a page of label 0
  localparam bit [31:0] DenyLabelValue = 32'h0008_0008;
  localparam bit [7:0] RecallTag = 8'd11;
  localparam int ResetAfterAnswer = 30;

  localparam int HeldWritesDomain0 = 12;
  localparam int HeldWritesOther = 2;
  localparam longint HeldDelivery = 800;

  // Memory requests of system 0, from the port trace in tb_top
  typedef struct {
    longint    cycle;
    int        die;
    bit        write;
    bit [41:0] line;
  } mem_request_t;

  bit mem_watch_on;
  mem_request_t mem_requests[$];

  // The trace shows a handshake one cycle late
  function automatic void note_mem_request(int die, bit write, bit [47:0] addr);
    mem_request_t r;
    r.cycle = cycle_now - 1;
    r.die = die;
    r.write = write;
    r.line = addr[47:6];
    mem_requests.push_back(r);
  endfunction

  class lc_tb_coh4_tests extends lc_tb_coh_tests;
    int window_hits;
    int offsets_seen[int];
    longint ar_lead;

    function new(int test_seed);
      super.new(test_seed);
    endfunction

    function bit owns_coh4(string test_name);
      return test_name inside {"coh_retry_after_local_wb", "coh_retry_after_local_wb_one_way",
                               "coh_home_write_no_fault", "home_enable_held_reads"};
    endfunction

    // Memory requests

    function longint first_request(int die, bit write, lc_tb_coh_entry e, longint from);
      bit [47:0] addr;
      addr = coh_env(0).model.mem_addr(die, e.line);
      foreach (mem_requests[i])
        if (mem_requests[i].die == die && mem_requests[i].write == write &&
            mem_requests[i].line == addr[47:6] && mem_requests[i].cycle >= from)
          return mem_requests[i].cycle;
      return -1;
    endfunction

    function int request_count(int die, bit write, lc_tb_coh_entry e, longint from);
      bit [47:0] addr;
      int count;
      addr = coh_env(0).model.mem_addr(die, e.line);
      count = 0;
      foreach (mem_requests[i])
        if (mem_requests[i].die == die && mem_requests[i].write == write &&
            mem_requests[i].line == addr[47:6] && mem_requests[i].cycle >= from)
          count++;
      return count;
    endfunction

    function int cancels_between(int d, longint from, longint to);
      int count;
      count = 0;
      foreach (cancel_log[d][i]) if (cancel_log[d][i] >= from && cancel_log[d][i] <= to) count++;
      return count;
    endfunction

    // Retried peer read against a local write-back

    function int home_ways(int home, int d);
      bit [31:0] ways;
      int count;
      ways = envs[0].model.cfg[home].rw_value[RegSfWays];
      count = 0;
      for (int w = 0; w < 16; w++) if (ways[2*w+:2] == 2'(d)) count++;
      return count;
    endfunction

    // Line k of a filter set of domain 3's region homed on die 0
    function lc_tb_coh_entry set_member(int set, int k);
      return line_of(0, RetryDomain, 0, set + SfSetCount * k);
    endfunction

    function int frame_position(longint c);
      return int'(((c - envs[0].tx_base[0]) % FrameCycles + FrameCycles) % FrameCycles);
    endfunction

    // Die 0's cluster holds B modified and die 1 holds every way of domain 3
    // in B's set. Die 0's cluster reads those lines, so each way's line has an
    // open transaction at the home. Die 1 then reads B, whose victim is busy,
    // so the home cancels the read after its memory read and retries it
    // later. Die 0's cluster writes B back `delay` cycles after that memory
    // read, and the retried grant must carry the written-back line.
    //
    // Die 1's read leaves at one frame position, so its memory read comes the
    // same number of cycles later in every trial. The first trial measures
    // that lead on the memory port, which lets the later ones present the
    // write-back in the cycle of the memory read or soon after it.
    //
    // With at most AnswerBuffers ways, die 1 holds its lines modified and each
    // read of die 0 waits for its snoop-shared of die 1 and the memory write of
    // the dirty answer. With more ways, a read beyond the answer buffers would
    // snoop-invalidate and free its way, so die 1 holds the lines shared, die
    // 0's reads need no snoop, and die 0's responses are held until B has been
    // written to memory.
    task retry_trial(int trial, int delay);
      lc_tb_coh_entry b;
      lc_tb_coh_entry victims[$];
      lc_tb_coh_step list[$];
      lc_tb_coh_step read;
      lc_tb_coh_step write_back;
      longint started;
      longint ar_cycle;
      longint aw_cycle;
      longint deadline;
      bit hold;
      int set;
      int ways;
      int offset;
      int cancels;
      string what;
      set = RetrySetFirst + trial;
      ways = home_ways(0, RetryDomain);
      hold = ways > AnswerBuffers;
      b = set_member(set, 0);
      what = $sformatf("trial %0d, line %06h", trial, b.line);

      make_state(0, 0, b, LC_MESI_M);

      for (int k = 0; k < ways; k++) begin
        victims.push_back(set_member(set, k + 1));
        list.push_back(issue(0, 1, hold ? OpReadShared : OpReadUnique, victims[k], cycle_now + 2 * k));
      end
      wait_steps(list, {what, ", set fill"}, RetryTimeout);
      if (!hold) begin
        list.delete();
        foreach (victims[k]) list.push_back(issue(0, 1, OpStore, victims[k], cycle_now));
        wait_steps(list, {what, ", stores"}, RetryTimeout);
      end
      foreach (victims[k])
        expect_state(0, 1, victims[k], hold ? LC_MESI_S : LC_MESI_M, {what, ", set fill"});

      // Die 1's read of B goes once every read of the victims has started at the home
      coh_env(0).hold_ready[0][0] = hold;
      started = cycle_now;
      list.delete();
      foreach (victims[k]) list.push_back(issue(0, 0, OpReadShared, victims[k], cycle_now));
      deadline = cycle_now + RetryTimeout;
      foreach (victims[k])
        while (first_request(0, 1'b0, victims[k], started) < 0 && cycle_now < deadline) @(tick);
      do @(tick); while (frame_position(cycle_now) != RetryReadPhase);
      started = cycle_now;
      read = issue(0, 1, OpReadShared, b, started);
      if (ar_lead >= 0) write_back = issue(0, 0, OpWriteBack, b, started + ar_lead + longint'(delay));

      deadline = cycle_now + RetryTimeout;
      while (first_request(0, 1'b0, b, started) < 0 && cycle_now < deadline) @(tick);
      ar_cycle = first_request(0, 1'b0, b, started);
      if (ar_cycle < 0) begin
        coh_env(0).hold_ready[0][0] = 1'b0;
        tb_error($sformatf("%s: no memory read of B at die 0 within %0d cycles of die 1's read", what,
                           RetryTimeout));
        return;
      end
      if (ar_lead < 0) begin
        ar_lead = ar_cycle - started;
        write_back = issue(0, 0, OpWriteBack, b, ar_cycle + longint'(delay));
      end

      // Held responses go once memory has answered the write-back
      if (hold) begin
        deadline = cycle_now + RetryTimeout;
        while (first_request(0, 1'b1, b, ar_cycle) < 0 && cycle_now < deadline) @(tick);
        wait_cycles(longint'(RetryMemLatency) + 8);
        coh_env(0).hold_ready[0][0] = 1'b0;
      end
      list.push_back(read);
      list.push_back(write_back);
      wait_steps(list, what, RetryTimeout);
      if (!read.done || !write_back.done) return;

      expect_grant(read, RespOkay, LC_MESI_S, 1, what);
      if (read.has_data && read.data != b.data_of(b.latest))
        tb_error($sformatf("%s: die 1's read-shared granted v%0d, last write v%0d (die 0's write-back accepted %0d cycles after the memory read)",
                           what, b.version_of(read.data), b.latest, write_back.accept_cycle - ar_cycle));

      // The window: write-back after the first memory read, written to memory
      // before the grant, and the read cancelled in between
      offset = int'(write_back.accept_cycle - ar_cycle);
      aw_cycle = first_request(0, 1'b1, b, ar_cycle);
      cancels = cancels_between(RetryDomain, ar_cycle, read.done_cycle);
      if (offset >= 0 && offset <= 8 && aw_cycle >= 0 && aw_cycle < read.done_cycle && cancels > 0) begin
        window_hits++;
        offsets_seen[offset] = 1;
      end
      figures.push_back($sformatf(
                        "%s: memory read in cycle %0d, write-back accepted %0d cycles later and written in cycle %0d, %0d cancels, granted in cycle %0d, %0d memory reads of B",
                        what, ar_cycle, offset, aw_cycle, cancels, read.done_cycle,
                        request_count(0, 1'b0, b, ar_cycle)));
    endtask

    // Test: the lead measured, then trials at write-back delays of 0 to 6
    // cycles after the memory read, with domain 3's default ways or one way
    // of its own
    task test_retry_after_local_wb(bit one_way);
      string offsets;
      coh_start(2'b01, 1'b0);
      if (one_way) cfg_write(2'b01, 2'b01, RegSfWays, SfWaysOneWay);
      home_enable(2'b01);
      envs[0].mem_latency[0] = RetryMemLatency;
      mem_watch_on = 1'b1;
      home_probe_on = 1'b1;
      window_hits = 0;
      figures.push_back($sformatf("die 0 filter: %0d ways of domain %0d", home_ways(0, RetryDomain),
                                  RetryDomain));
      ar_lead = -1;
      for (int trial = 0; trial < RetryTrials; trial++) retry_trial(trial, trial == 0 ? 0 : trial - 1);
      coh_quiet(2'b01, "retried reads");
      offsets = "";
      foreach (offsets_seen[k]) offsets = {offsets, $sformatf(" %0d", k)};
      need(window_hits >= RetryTrials / 2, $sformatf(
           "retried read granted after a write-back that followed its memory read (%0d of %0d, at offsets%s)",
           window_hits, RetryTrials, offsets));
      coh_figures(0);
    endtask

    // Home writes of dirty snoop data and the label check

    // A partition of domain d that may read and write every page
    function bit [3:0] open_pid(int d);
      return 4'(4 + d);
    endfunction

    task own_op(int die, int op, lc_tb_coh_entry e, output lc_tb_coh_step s);
      run_op(0, die, op, e, s, open_pid(e.domain));
    endtask

    task own_modified(int die, lc_tb_coh_entry e);
      lc_tb_coh_step s;
      own_op(die, OpReadUnique, e, s);
      expect_grant(s, RespOkay, LC_MESI_E, 1, $sformatf("die%0d read-unique of line %06h", die, e.line));
      own_op(die, OpStore, e, s);
    endtask

    // Both dies give up their copies, each read from both dies first
    task own_read_back(lc_tb_coh_entry e);
      lc_tb_coh_step s;
      for (int die = 0; die < 2; die++) begin
        if (e.state[die] == LC_MESI_I) own_op(die, OpReadShared, e, s);
        if (e.state[die] == LC_MESI_M) own_op(die, OpWriteBack, e, s);
        else if (e.state[die] != LC_MESI_I) own_op(die, OpEvict, e, s);
      end
    endtask

    task clear_faults(int die);
      cfg_write(2'b01, 2'(1 << die), RegFaultStatus, 32'h1);
      cfg_write(2'b01, 2'(1 << die), RegIrqStatus, 32'h1);
    endtask

    // No fault on either die since the counts were taken
    task expect_no_fault(inout bit [31:0] count_before[2], input string what);
      bit [31:0] status;
      bit [31:0] line;
      bit [31:0] count;
      bit [31:0] irq;
      for (int die = 0; die < 2; die++) begin
        read_reg(0, die, RegFaultStatus, status);
        read_reg(0, die, RegFaultLine, line);
        read_reg(0, die, RegFaultCount, count);
        read_reg(0, die, RegIrqStatus, irq);
        if (status[0] || count != count_before[die] || irq[0])
          tb_error($sformatf("die%0d %s: FAULT_STATUS %08h FAULT_LINE %06h, FAULT_COUNT rose by %0d, IRQ_STATUS.fault %0d, expected no fault",
                             die, what, status, line[21:0], count - count_before[die], irq[0]));
        if (status[0] || irq[0]) clear_faults(die);
        count_before[die] = count;
      end
    endtask

    // One entry logged at die 0, the home
    task expect_denial_fault(inout bit [31:0] count_before, input bit [31:0] fault_status,
                             input bit [21:0] fault_line, input string what);
      bit [31:0] status;
      bit [31:0] line;
      bit [31:0] count;
      bit [31:0] irq;
      read_reg(0, 0, RegFaultStatus, status);
      read_reg(0, 0, RegFaultLine, line);
      read_reg(0, 0, RegFaultCount, count);
      read_reg(0, 0, RegIrqStatus, irq);
      if ((status & 32'h0000_F373) != fault_status || line[21:0] != fault_line)
        tb_error($sformatf("die0 %s: FAULT_STATUS %08h FAULT_LINE %06h, expected %08h and %06h", what,
                           status, line[21:0], fault_status, fault_line));
      if (count != count_before + 1)
        tb_error($sformatf("die0 %s: FAULT_COUNT rose by %0d, expected one", what, count - count_before));
      if (!irq[0]) tb_error($sformatf("die0 %s: IRQ_STATUS.fault clear", what));
      clear_faults(0);
      count_before = count;
    endtask

    // Die 0's tables again after its reset, with partition 0 on the denying label
    task reset_home(int hold);
      envs[0].mem_range_check[0] = 1'b0;
      envs[0].rst_n[0] = 1'b0;
      envs[0].init_seen[0] = 1'b0;
      wait_cycles(longint'(hold));
      envs[0].model.die_reset(0, cycle_now);
      envs[0].rst_n[0] = 1'b1;
      std_tables(2'b01, 2'b01, 1'b0);
      coh_regions(2'b01, 2'b01);
      deny_partition_zero(2'b01);
      home_enable(2'b01, 2'b01);
      envs[0].mem_range_check[0] = 1'b1;
      wait_link_up(2'b01, "die 0 reset");
    endtask

    task deny_partition_zero(bit [1:0] dies);
      cfg_write(2'b01, dies, RegLabel + 16'd4 * 16'(DenyLabel), DenyLabelValue);
      cfg_write(2'b01, dies, RegPartition, {1'b1, 21'd0, 2'd0, DenyLabel});
    endtask

    // Test: partition 0 names a label that fails both rules on every page,
    // and every request comes from partitions 4 to 7. The home's own memory
    // writes of dirty snoop data must log no fault, while a request from
    // partition 0 is still denied with its fault.
    task test_home_write_no_fault();
      lc_tb_coh_entry e;
      lc_tb_coh_entry lines[$];
      lc_tb_coh_step s;
      lc_tb_coh_step list[$];
      lc_tb_txn t;
      bit [31:0] count_before[2];
      bit [15:0] page;
      bit [47:0] addr;
      int d;
      int set;
      int lost;
      d = FaultDomain;
      coh_start(2'b01, 1'b0);
      deny_partition_zero(2'b11);
      home_enable(2'b01);
      for (int die = 0; die < 2; die++) begin
        clear_faults(die);
        read_reg(0, die, RegFaultCount, count_before[die]);
      end

      // Peer read-shared and read-unique of a line die 0's cluster holds modified
      for (int op = OpReadShared; op <= OpReadUnique; op++) begin
        e = fresh(0, d, 0);
        own_modified(0, e);
        own_op(1, op, e, s);
        expect_grant(s, RespOkay, op == OpReadShared ? LC_MESI_S : LC_MESI_E, 1,
                     $sformatf("peer %s of a modified line", op_name(op)));
        coh_quiet(2'b01, "peer read of a modified line");
        expect_no_fault(count_before, $sformatf("after a peer %s of a line modified at the home",
                                                op_name(op)));
        own_read_back(e);
      end

      // Local read-shared of a line the peer holds modified
      e = fresh(0, d, 0);
      own_modified(1, e);
      own_op(0, OpReadShared, e, s);
      expect_grant(s, RespOkay, LC_MESI_S, 1, "local read-shared of a line the peer modified");
      coh_quiet(2'b01, "local read-shared of a peer modified line");
      expect_no_fault(count_before, "after a local read-shared of a line modified at the peer");
      own_read_back(e);

      // Filter eviction: the peer modifies a line in each of the domain's ways
      // of a set, then reads one more line of the set
      set = 780;
      lines.delete();
      for (int k = 0; k <= home_ways(0, d); k++) lines.push_back(line_of(0, d, 0, set + SfSetCount * k));
      for (int k = 0; k < home_ways(0, d); k++) own_modified(1, lines[k]);
      own_op(1, OpReadShared, lines[$], s);
      expect_grant(s, RespOkay, LC_MESI_S, 1, "peer read-shared into a full set");
      coh_quiet(2'b01, "filter eviction");
      lost = 0;
      for (int k = 0; k < home_ways(0, d); k++) if (lines[k].state[1] == LC_MESI_I) lost++;
      if (lost != 1)
        tb_error($sformatf("peer read-shared into a full set of %0d ways: %0d modified lines lost, expected one victim",
                           home_ways(0, d), lost));
      expect_no_fault(count_before, "after a filter eviction of a modified peer line");
      foreach (lines[k]) own_read_back(lines[k]);

      // Page tag recall with modified lines on both dies
      lines.delete();
      for (int k = 0; k < 4; k++) begin
        lines.push_back(line_of(0, d, 0, 3200 + k));
        own_modified(k % 2, lines[k]);
      end
      page = coh_page(d, 0, 3200);
      set_page_tag(0, 0, page, RecallTag);
      wait_recall_idle(0, 0);
      need(recalls_started > 0, "page tag recall of modified lines");
      foreach (lines[k])
        if (lines[k].state[0] != LC_MESI_I || lines[k].state[1] != LC_MESI_I)
          tb_error($sformatf("a copy is left after the recall: %s", lines[k].describe()));
      coh_quiet(2'b01, "page tag recall");
      expect_no_fault(count_before, "after a page tag recall of modified lines");
      foreach (lines[k]) own_read_back(lines[k]);

      // Requests from partition 0 are denied, and the home logs them
      t = make_txn(0, 1, 1'b1, window_addr(0, 1, PagesHome0 + 16'h0321, 'h180), 4, 3'd4, BurstIncr,
                   4'd0);
      envs[0].push(t);
      wait_txns('{t}, 8000, "write from partition 0");
      if (t.resp != RespSlverr)
        tb_error($sformatf("%s answered %s, the label of partition 0 denies it", t.describe(),
                           resp_name(t.resp)));
      addr = t.addr - envs[0].model.cfg[1].window_base;
      expect_denial_fault(count_before[0], fault_word(4'd0, 0, FaultLabelWrite, 1'b0), addr[27:6],
                          "write from partition 0");
      e = fresh(0, 0, 0);
      run_op(0, 1, OpReadShared, e, s, 4'd0);
      expect_grant(s, RespSlverr, LC_MESI_I, 0, "coherent read-shared from partition 0");
      expect_denial_fault(count_before[0], fault_word(4'd0, 0, FaultLabelRead, 1'b0), e.line,
                          "coherent read-shared from partition 0");

      // Orphaned write-back: die 0 resets while die 1 keeps a dirty
      // snoop-shared answer, and die 1 sends it again in the new session
      e = fresh(0, d, 0);
      own_modified(1, e);
      s = issue(0, 0, OpReadShared, e, cycle_now, 1'b0, open_pid(d));
      while (e.snoops_dirty[1] == 0 && !s.done) @(tick);
      if (e.snoops_dirty[1] == 0) tb_error("local read-shared of a modified peer line did not snoop the peer");
      wait_cycles(longint'(ResetAfterAnswer));
      reset_home(40);
      count_before[0] = 0;
      recover(0, 0);
      coh_quiet(2'b01, "orphaned write-back");
      expect_no_fault(count_before, "after the orphaned write-back of a die 0 reset");
      own_read_back(e);
      coh_quiet(2'b01, "home writes of snoop data");
      coh_figures(0);
    endtask

    // Local reads held at the enable

    // Die 1 writes lines homed on die 0 while die 0's HOME_CTRL.enable is low,
    // domain 0 many more than the others, so that the other domains' held
    // writes have their B responses long before domain 0's. Die 0 then sets
    // the bit and its cluster reads the written lines and lines next to them
    // at once. The reads must return the written data.
    task held_round(int round, string what);
      lc_tb_txn writes[$];
      lc_tb_txn reads[$];
      lc_tb_txn t;
      bit [31:0] value;
      longint deadline;
      for (int d = 0; d < 4; d++)
        for (int k = 0; k < (d == 0 ? HeldWritesDomain0 : HeldWritesOther); k++) begin
          t = make_txn(0, 1, 1'b1, window_addr(0, 1, PagesHome0 + 16'h0600 + 16'(16 * round + d), 128 * k),
                       4, 3'd4, BurstIncr, 4'(d));
          writes.push_back(t);
          envs[0].push(t);
        end
      deadline = cycle_now + 20000;
      foreach (writes[i]) while (writes[i].accept_cycle < 0 && cycle_now < deadline) @(tick);
      wait_cycles(HeldDelivery);
      read_reg(0, 0, RegHomeCtrl, value);
      if (value[0]) tb_error($sformatf("%s: die 0 HOME_CTRL reads %08h, enable set", what, value));
      foreach (writes[i])
        if (writes[i].done_cycle >= 0)
          tb_error($sformatf("%s: %s answered before die 0's enable", what, writes[i].describe()));

      // None is refused once the bit is set, so the model takes them now and
      // the reads right after the enable expect their data
      foreach (writes[i]) begin
        envs[0].model.predict(writes[i]);
        envs[0].model.commit_write(writes[i], 1'b0);
        writes[i].defer_commit = 1'b1;
      end

      home_enable(2'b01, 2'b01);
      foreach (writes[i]) begin
        for (int next = 0; next < 2; next++) begin
          t = make_txn(0, 0, 1'b0, writes[i].addr - envs[0].model.cfg[1].window_base +
                       envs[0].model.cfg[0].window_base + 48'(64 * next), 4, 3'd4, BurstIncr,
                       4'(writes[i].domain));
          t.overlap_ok = 1'b1;
          reads.push_back(t);
          envs[0].push(t);
        end
      end
      wait_txns(writes, 20000, {what, ", held writes"});
      wait_txns(reads, 20000, {what, ", reads after the enable"});
      foreach (reads[i])
        if (reads[i].resp != RespOkay)
          tb_error($sformatf("%s: %s answered %s", what, reads[i].describe(), resp_name(reads[i].resp)));
      figures.push_back($sformatf("%s: %0d held writes, %0d reads from cycle %0d, last read done in cycle %0d",
                                  what, writes.size(), reads.size(), reads[0].accept_cycle,
                                  reads[$].done_cycle));
    endtask

    // Test: held writes and reads right after the enable at the first
    // configuration, after software cleared the bit, and after a die 0 reset
    task test_home_enable_held_reads();
      bring_up(2'b01);
      std_tables(2'b01, 2'b10);
      std_tables(2'b01, 2'b01, 1'b0);
      held_round(0, "first configuration");

      cfg_write(2'b01, 2'b01, RegHomeCtrl, 32'h0);
      held_round(1, "enable cleared");

      envs[0].mem_range_check[0] = 1'b0;
      envs[0].rst_n[0] = 1'b0;
      envs[0].init_seen[0] = 1'b0;
      wait_cycles(40);
      envs[0].model.die_reset(0, cycle_now);
      envs[0].rst_n[0] = 1'b1;
      std_tables(2'b01, 2'b01, 1'b0);
      envs[0].mem_range_check[0] = 1'b1;
      wait_link_up(2'b01, "die 0 reset");
      held_round(2, "after a die 0 reset");
      wait_idle(2'b01, 20000, "held writes and reads");
    endtask

    task run_coh4(string test_name);
      case (test_name)
        "coh_retry_after_local_wb": test_retry_after_local_wb(1'b0);
        "coh_retry_after_local_wb_one_way": test_retry_after_local_wb(1'b1);
        "coh_home_write_no_fault": test_home_write_no_fault();
        "home_enable_held_reads": test_home_enable_held_reads();
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
    endtask
  endclass

endpackage
