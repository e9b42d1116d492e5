// Top-level semaphore tests

package lc_tb_sem_tests_pkg;
  import lc_tb_pkg::*;
  import lc_tb_sem_pkg::*;
  import lc_tb_tests_pkg::*;

  // Random semaphore operations of one stream (die, domain) on the
  // semaphores given to it
  class lc_tb_sem_gen;
    lc_tb_env env;
    lc_tb_rng rng;
    int die;
    int domain;
    int sems[$];
    bit [3:0] pids[$];
    int count;
    int gap_min;
    int gap_max;
    int acquire_percent;
    int release_percent;
    int subscribe_percent;
    longint start;

    function new(lc_tb_env e, int die_index, int domain_index, bit [63:0] seed);
      env = e;
      die = die_index;
      domain = domain_index;
      rng = new(seed);
      pids.push_back(4'(domain));
      pids.push_back(4'(domain + 4));
      pids.push_back(4'(domain + 8));
      count = 40;
      gap_min = 0;
      gap_max = 40;
      acquire_percent = 45;
      release_percent = 35;
      subscribe_percent = 12;
    endfunction

    function lc_tb_txn make(longint when);
      lc_tb_txn t;
      int n;
      int roll;
      bit [3:0] pid;
      lc_tb_sem_op_e op;
      n = sems[rng.range(0, sems.size() - 1)];
      pid = pids[rng.range(0, pids.size() - 1)];
      roll = int'(rng.range(0, 99));
      if (roll < acquire_percent) op = SemAcquire;
      else if (roll < acquire_percent + release_percent) op = SemRelease;
      else if (roll < acquire_percent + release_percent + subscribe_percent) op = SemSubscribe;
      else op = SemUnsubscribe;
      t = sem_txn(env, die, op, n, pid, int'(rng.range(0, 3)), rng.next64());
      t.not_before = when;
      return t;
    endfunction

    function void run();
      longint when;
      when = start;
      for (int i = 0; i < count; i++) begin
        when += longint'(rng.range(gap_min, gap_max));
        env.push(make(when));
      end
    endfunction
  endclass

  // One single-beat semaphore access: try-acquire is a read of lane 0,
  // release a write of lane 0, subscribe and unsubscribe a write of lane 1
  // with bit 0 of byte 16 of the line. Paired runs pass their own random
  // value for the ID and data, because serial numbers differ between systems.
  function automatic lc_tb_txn sem_txn(lc_tb_env env, int die, lc_tb_sem_op_e op, int n,
                                       bit [3:0] pid, int page = 0, bit [63:0] noise = 0);
    lc_tb_txn t;
    bit write;
    t = new();
    write = op != SemAcquire;
    t.die = die;
    t.write = write;
    t.addr = env.model.cfg[die].window_base + {20'd0, PageSem + 16'(page), 6'(n),
                                               op >= SemSubscribe ? 2'd1 : 2'd0, 4'd0};
    t.len = 8'd0;
    t.size = 3'd4;
    t.burst = BurstIncr;
    t.pid = pid;
    t.domain = env.model.request_domain(die, pid);
    if (noise == 0) noise = mix64(64'(t.serial));
    t.id = {2'(t.domain), noise[5:0]};
    if (write) begin
      t.wdata.push_back({mix64(noise), noise[63:1], op == SemSubscribe});
      t.wstrb.push_back(16'hFFFF);
    end
    t.sem = new();
    t.sem.op = op;
    t.sem.sem = n;
    return t;
  endfunction

  class lc_tb_sem_tests extends lc_tb_tests;
    int alone_checked;

    function new(int test_seed);
      super.new(test_seed);
    endfunction

    // Operations
    function lc_tb_txn sem_op(int sys, int die, lc_tb_sem_op_e op, int n, bit [3:0] pid,
                              string what = "");
      lc_tb_txn t;
      t = sem_txn(envs[sys], die, op, n, pid);
      t.sem.what = what;
      return t;
    endfunction

    // Issue one operation alone, wait for it and check that the model agrees
    // with what the test intends, so that every case really happens
    // An operation issued alone must also answer in the cycle of the latency
    // formula, whatever its outcome.
    task sem_do(int sys, lc_tb_txn t, lc_tb_sem_seen_e intent);
      bit alone;
      longint expect_done;
      alone = envs[sys].pending() == 0;
      envs[sys].push(t);
      wait_txns('{t}, 6000, "semaphore operation");
      if (t.sem == null) begin
        tb_error($sformatf("%s was not taken as a semaphore operation", t.describe()));
        return;
      end
      if (t.done_cycle < 0) return;
      if (t.sem.seen != intent)
        tb_error($sformatf("test intends %s for %s, it answered %s", sem_seen_name(intent),
                           t.sem.describe(), sem_seen_name(t.sem.seen)));
      if (alone && envs[sys].tx_up[0] && envs[sys].tx_up[1]) begin
        alone_checked++;
        if (!sem_latency_ok(sys, t, expect_done))
          tb_error($sformatf("%s answered %s in cycle %0d, formula %0d; %s", t.sem.describe(),
                             sem_seen_name(t.sem.seen), t.done_cycle, expect_done,
                             sem_latency_hint(sys, t)));
      end
    endtask

    task sem_step(int sys, int die, lc_tb_sem_op_e op, int n, bit [3:0] pid,
                  lc_tb_sem_seen_e intent, string what = "");
      sem_do(sys, sem_op(sys, die, op, n, pid, what), intent);
    endtask

    // SEM_STATE of semaphore n at its home against the model
    task sem_expect_state(int sys, int n, string what);
      bit [31:0] value;
      bit [31:0] expect_value;
      read_reg(sys, sem_home(n), RegSemState + 16'(4 * (n % 32)), value);
      expect_value = envs[sys].sem_model.state_word(n);
      if ((value & envs[sys].sem_model.state_mask(n)) != (expect_value & envs[sys].sem_model.state_mask(n)))
        tb_error($sformatf("sys%0d die%0d: SEM_STATE of sem %0d reads %08h, model %08h (%s)", sys,
                           sem_home(n), n, value, expect_value, what));
    endtask

    // The last semaphore fault of the model, against the home's fault log
    task sem_expect_fault(int sys, string what);
      lc_tb_sem_fault_t f;
      if (envs[sys].sem_model.faults.size() == 0) begin
        tb_error($sformatf("%s: the model logged no semaphore fault", what));
        return;
      end
      f = envs[sys].sem_model.faults[$];
      expect_field(sys, f.home, RegFaultStatus, 32'h0000_F373, f.status, {"FAULT_STATUS, ", what});
      expect_field(sys, f.home, RegFaultLine, '1, f.line, {"FAULT_LINE, ", what});
    endtask

    task fault_clear(int sys);
      cfg_write(2'(1 << sys), 2'b11, RegFaultStatus, 32'h1);
    endtask

    task expect_no_fault(int sys, int die, string what);
      expect_field(sys, die, RegFaultStatus, 32'h1, 32'h0, {"FAULT_STATUS, ", what});
    endtask

    task sem_label_write(int sys, int n, bit [31:0] value);
      cfg_write(2'(1 << sys), 2'(1 << sem_home(n)), RegSemLabel + 16'(4 * (n % 32)), value);
    endtask

    // Pending bits and interrupt lines of every domain on both dies
    task sem_expect_pending(int sys, string what);
      bit [31:0] lo[2][2];
      bit [31:0] hi[2][2];
      bit [63:0] expect_bits;
      bit [31:0] enable;
      for (int d = 0; d < 4; d++) begin
        read_regs(2'(1 << sys), 2'b11, RegSemPendingLo + 16'(8 * d), lo);
        read_regs(2'(1 << sys), 2'b11, RegSemPendingHi + 16'(8 * d), hi);
        for (int die = 0; die < 2; die++) begin
          bit [63:0] open_bits;
          expect_bits = envs[sys].sem_model.pending[die][d];
          open_bits = envs[sys].sem_model.unsure[die][d];
          if (({hi[sys][die], lo[sys][die]} & ~open_bits) != (expect_bits & ~open_bits))
            tb_error($sformatf("sys%0d die%0d: SEM_PENDING[%0d] reads %016h, model %016h, open %016h (%s)",
                               sys, die, d, {hi[sys][die], lo[sys][die]}, expect_bits, open_bits, what));
          enable = envs[sys].model.cfg[die].rw_value[RegSemIrqEnable];
          if ((expect_bits & ~open_bits) == 0 && open_bits != 0) continue;
          if (envs[sys].irq_domain[die][d] != (expect_bits != 0 && enable[d]))
            tb_error($sformatf("sys%0d die%0d: irq_domain_o[%0d] is %0d with pending %016h and enable %0d (%s)",
                               sys, die, d, envs[sys].irq_domain[die][d], expect_bits, enable[d],
                               what));
        end
      end
    endtask

    // Write 1 to clear pending bits of one domain
    // The register changes at the end of the completion cycle, and the
    // interrupt check is relaxed from the start of the transfer until a few
    // cycles after it
    task sem_clear_pending(bit [1:0] systems, int die, int d, bit [63:0] bits);
      for (int s = 0; s < 2; s++) if (systems[s]) envs[s].sem_irq_touched[die] = longint'(1) << 62;
      cfg_write(systems, 2'(1 << die), RegSemPendingLo + 16'(8 * d), bits[31:0]);
      cfg_write(systems, 2'(1 << die), RegSemPendingHi + 16'(8 * d), bits[63:32]);
      for (int s = 0; s < 2; s++) begin
        if (!systems[s]) continue;
        envs[s].sem_model.clear_pending(die, d, bits);
        envs[s].sem_irq_touched[die] = cycle_now;
      end
    endtask

    task sem_irq_enable(bit [1:0] systems, int die, bit [3:0] enable);
      for (int s = 0; s < 2; s++) if (systems[s]) envs[s].sem_irq_touched[die] = longint'(1) << 62;
      cfg_write(systems, 2'(1 << die), RegSemIrqEnable, {28'd0, enable});
      for (int s = 0; s < 2; s++) if (systems[s]) envs[s].sem_irq_touched[die] = cycle_now;
    endtask

    // Port timing for the current frame
    function lc_tb_sem_timing sem_timing(int sys);
      lc_tb_sem_timing tm;
      tm = new();
      for (int die = 0; die < 2; die++) begin
        for (int s = 0; s < 16; s++) tm.slot_owner[die][s] = envs[sys].model.cfg[die].slot_owner[s];
        for (int t = 0; t < 20; t++) tm.rsp_owner[die][t] = envs[sys].model.cfg[die].rsp_owner[t];
      end
      tm.phy_delay = PhyDelay;
      tm.base = envs[sys].tx_base[0];
      return tm;
    endfunction

    // First cycle at or after from in which die's frame is at phase
    function longint cycle_at_phase(int sys, int die, longint from, int phase);
      longint c;
      c = from;
      while ((((c - envs[sys].tx_base[die]) % FrameCycles) + FrameCycles) % FrameCycles != phase)
        c++;
      return c;
    endfunction

    function int frame_phase(int sys, int die, longint c);
      return int'((((c - envs[sys].tx_base[die]) % FrameCycles) + FrameCycles) % FrameCycles);
    endfunction

    // Arrival phases of this part of the latency sweep
    function bit latency_phase(int phase);
      return phase % parts == part;
    endfunction

    function int latency_phases();
      int count;
      count = 0;
      for (int phase = 0; phase < 80; phase++) if (latency_phase(phase)) count++;
      return count;
    endfunction

    // Check a completed operation of an otherwise idle domain against the
    // latency formula
    function bit sem_latency_ok(int sys, lc_tb_txn t, output longint expect_done);
      lc_tb_sem_timing tm;
      longint decide;
      tm = sem_timing(sys);
      expect_done = tm.predict(t.die, sem_home(t.sem.sem), t.sem.domain, t.write, t.accept_cycle,
                               t.w_cycle, decide);
      return expect_done == t.done_cycle;
    endfunction

    // Frame offsets under which the formula would have held, for the message
    function string sem_latency_hint(int sys, lc_tb_txn t);
      lc_tb_sem_timing tm;
      longint decide;
      string fits;
      fits = "";
      tm = sem_timing(sys);
      for (int k = 0; k < FrameCycles; k++) begin
        tm.base = envs[sys].tx_base[0] + longint'(k);
        if (tm.predict(t.die, sem_home(t.sem.sem), t.sem.domain, t.write, t.accept_cycle,
                       t.w_cycle, decide) == t.done_cycle)
          fits = {fits, $sformatf(" %0d", k)};
      end
      return fits == "" ? "no frame offset fits" : {"the formula fits with the frame moved by", fits};
    endfunction

    // Cycle in which an operation of an otherwise idle domain reaches the
    // home's semaphore unit, from the formula
    function longint sem_arrival(int sys, int die, int d, int n, bit write, longint accept,
                                 longint w_accept);
      lc_tb_sem_timing tm;
      longint decide;
      tm = sem_timing(sys);
      void'(tm.predict(die, sem_home(n), d, write, accept, w_accept, decide));
      return decide - 3;
    endfunction

    // Accept cycle that brings an operation to the unit in cycle arrive, with
    // the W beat in the cycle after the AW
    function longint accept_for_arrival(int sys, int die, int d, int n, bit write, longint arrive,
                                        longint earliest);
      for (longint t = earliest; t < arrive; t++)
        if (sem_arrival(sys, die, d, n, write, t, t + 1) == arrive) return t;
      return -1;
    endfunction

    // Two operations on one semaphore that reach its home in the same cycle,
    // one over the link (domain 0) and one from the home's own die (domain 2)
    task sem_same_cycle(int home, lc_tb_sem_op_e remote_op, bit [3:0] remote_pid,
                        lc_tb_sem_op_e local_op, bit [3:0] local_pid, int n,
                        output lc_tb_txn remote_txn, output lc_tb_txn local_txn);
      longint arrive;
      longint local_accept;
      remote_txn = sem_op(0, 1 - home, remote_op, n, remote_pid, "arrives with a local operation");
      local_txn = sem_op(0, home, local_op, n, local_pid, "arrives with an operation from the link");
      remote_txn.not_before = cycle_now + 100;
      arrive = sem_arrival(0, 1 - home, remote_txn.domain, n, remote_txn.write, remote_txn.not_before,
                           remote_txn.not_before + 1);
      local_accept = accept_for_arrival(0, home, local_txn.domain, n, local_txn.write, arrive,
                                        cycle_now + 20);
      if (local_accept < 0) begin
        tb_error($sformatf("no accept cycle brings the local %s to sem %0d in cycle %0d",
                           sem_op_name(local_op), n, arrive));
        return;
      end
      local_txn.not_before = local_accept;
      remote_txn.force_present = 1'b1;
      local_txn.force_present = 1'b1;
      envs[0].push(remote_txn);
      envs[0].push(local_txn);
      wait_txns('{remote_txn, local_txn}, 6000, "operations arriving in the same cycle");
      if (remote_txn.done_cycle < 0 || local_txn.done_cycle < 0) return;
      if (sem_arrival(0, 1 - home, remote_txn.domain, n, remote_txn.write, remote_txn.accept_cycle,
                      remote_txn.w_cycle) != arrive ||
          sem_arrival(0, home, local_txn.domain, n, local_txn.write, local_txn.accept_cycle,
                      local_txn.w_cycle) != arrive)
        tb_error($sformatf("the two operations on sem %0d did not reach the home in cycle %0d", n,
                           arrive));
    endtask

    function int sems_of(int d, int k);
      return (k < 8) ? 8 * d + k : 32 + 8 * d + (k - 8);
    endfunction

    task sem_wait_quiet(bit [1:0] systems, longint timeout, string what);
      wait_idle(systems, timeout, what);
      for (int s = 0; s < 2; s++)
        if (systems[s] && !envs[s].sem_model.quiet())
          tb_error($sformatf("sys%0d: semaphore model not quiet after %s", s, what));
    endtask

    // Test: try-acquire, busy, release and re-acquire on semaphores homed at
    // each die from each die, refused releases, and the operation shapes
    task test_sem_basic();
      bring_up(2'b01);
      std_tables(2'b01);

      for (int die = 0; die < 2; die++) begin
        for (int home = 0; home < 2; home++) begin
          int n;
          int other;
          bit [3:0] owner_pid;
          bit [3:0] other_pid;
          n = 32 * home + 5 + 9 * die;
          other = 1 - die;
          owner_pid = 4'(1 + die);
          other_pid = 4'd7;
          fault_clear(0);
          sem_expect_state(0, n, "before the first operation");
          sem_step(0, die, SemAcquire, n, owner_pid, SeenGranted, "first try-acquire");
          sem_expect_state(0, n, "after the grant");
          sem_step(0, die, SemAcquire, n, owner_pid, SeenBusy, "owner again");
          sem_step(0, other, SemAcquire, n, owner_pid, SeenBusy, "owner's partition, other die");
          sem_step(0, die, SemAcquire, n, other_pid, SeenBusy, "another partition");
          expect_no_fault(0, home, "busy answers");

          sem_step(0, die, SemRelease, n, other_pid, SeenError, "release by another partition");
          sem_expect_state(0, n, "after a refused release");
          sem_expect_fault(0, $sformatf("release of sem %0d by another partition", n));
          fault_clear(0);
          sem_step(0, other, SemRelease, n, owner_pid, SeenError,
                   "release by the owner's partition on the other die");
          sem_expect_state(0, n, "after a refused release from the other die");
          sem_expect_fault(0, $sformatf("release of sem %0d from the other die", n));
          fault_clear(0);

          sem_step(0, die, SemRelease, n, owner_pid, SeenOkay, "release by the owner");
          sem_expect_state(0, n, "after the release");
          expect_no_fault(0, home, "a release by the owner");
          sem_step(0, die, SemRelease, n, owner_pid, SeenError, "release of a free semaphore");
          sem_expect_state(0, n, "after a release of a free semaphore");
          sem_expect_fault(0, $sformatf("release of free sem %0d", n));
          fault_clear(0);

          sem_step(0, other, SemAcquire, n, other_pid, SeenGranted, "re-acquire from the other die");
          sem_expect_state(0, n, "after the re-acquire");
          sem_step(0, other, SemRelease, n, other_pid, SeenOkay, "release after the re-acquire");
          sem_expect_state(0, n, "at the end");
        end
      end

      // Narrow and FIXED single beats: only the lane of the address counts
      begin
        lc_tb_txn t[$];
        t.push_back(make_txn(0, 0, 1'b0, window_addr(0, 0, PageSem + 16'h1, 'hFC4), 1, 3'd2,
                             BurstIncr, 4'd0));
        t.push_back(make_txn(0, 1, 1'b0, window_addr(0, 1, PageSem + 16'h7, 'hFC8), 1, 3'd3,
                             BurstFixed, 4'd4));
        t.push_back(make_txn(0, 1, 1'b1, window_addr(0, 1, PageSem + 16'h20, 'hFC1), 1, 3'd0,
                             BurstFixed, 4'd4));
        t.push_back(make_txn(0, 0, 1'b1, window_addr(0, 0, PageSem + 16'h3, 'hFCC), 1, 3'd2,
                             BurstIncr, 4'd0));
        foreach (t[i]) begin
          lc_tb_sem_seen_e intent[4] = '{SeenGranted, SeenBusy, SeenError, SeenOkay};
          envs[0].push(t[i]);
          wait_txns('{t[i]}, 6000, "narrow semaphore access");
          if (t[i].sem == null || t[i].sem.sem != 63)
            tb_error($sformatf("%s was not taken as an operation on sem 63", t[i].describe()));
          else if (t[i].sem.seen != intent[i])
            tb_error($sformatf("%s answered %s, test intends %s", t[i].sem.describe(),
                               sem_seen_name(t[i].sem.seen), sem_seen_name(intent[i])));
        end
        sem_expect_state(0, 63, "after the narrow accesses");
      end

      // Shapes that are classification errors at the requesting die
      for (int die = 0; die < 2; die++) begin
        typedef struct {
          bit write;
          int offset;
          int beats;
        } shape_t;
        shape_t shapes[$];
        shapes.push_back('{1'b0, 'h0C0, 2});
        shapes.push_back('{1'b0, 'h0D0, 1});
        shapes.push_back('{1'b0, 'h0E0, 1});
        shapes.push_back('{1'b0, 'h0F0, 1});
        shapes.push_back('{1'b1, 'h0E0, 1});
        shapes.push_back('{1'b1, 'h0F0, 1});
        shapes.push_back('{1'b1, 'h0C0, 2});
        shapes.push_back('{1'b1, 'h0D0, 3});
        foreach (shapes[i]) begin
          lc_tb_txn t;
          bit [47:0] a;
          a = window_addr(0, die, PageSem + 16'(i), shapes[i].offset);
          fault_clear(0);
          t = make_txn(0, die, shapes[i].write, a, shapes[i].beats, 3'd4, BurstIncr, 4'd6);
          envs[0].push(t);
          wait_txns('{t}, 6000, "semaphore shape error");
          if (t.sem != null) tb_error($sformatf("%s was taken as a semaphore operation", t.describe()));
          if (t.resp != RespSlverr)
            tb_error($sformatf("%s answered %s, expected SLVERR", t.describe(), resp_name(t.resp)));
          expect_field(0, die, RegFaultStatus, 32'h0000_F373, fault_word(4'd6, 2, FaultRegion, 1'b0),
                       $sformatf("FAULT_STATUS after shape %0d", i));
          expect_field(0, die, RegFaultLine, 32'h003F_FFFF,
                       32'((a - envs[0].model.cfg[die].window_base) >> 6), "FAULT_LINE");
          expect_no_fault(0, 1 - die, "a classification error at the peer");
          sem_expect_state(0, 3, "after a shape error");
        end
      end

      // Meeting points at the home: the operation from the link is applied
      // first and the local one sees its result
      for (int home = 0; home < 2; home++) begin
        lc_tb_txn from_link;
        lc_tb_txn from_home;
        bit [31:0] lo;
        bit [31:0] hi;
        bit [63:0] bits;
        int n;
        n = 32 * home + 30;
        sem_same_cycle(home, SemAcquire, 4'd0, SemAcquire, 4'd2, n, from_link, from_home);
        if (from_link.sem.seen != SeenGranted || from_home.sem.seen != SeenBusy)
          tb_error($sformatf("same-cycle try-acquires of sem %0d: link %s, local %s, expected granted and busy",
                             n, sem_seen_name(from_link.sem.seen), sem_seen_name(from_home.sem.seen)));
        sem_step(0, 1 - home, SemRelease, n, 4'd0, SeenOkay, "release after the same-cycle grant");

        // A release from the link does not notify a local subscriber of that cycle
        sem_step(0, 1 - home, SemAcquire, n, 4'd0, SeenGranted, "remote owner");
        sem_same_cycle(home, SemRelease, 4'd0, SemSubscribe, 4'd2, n, from_link, from_home);
        wait_cycles(300);
        read_reg(0, home, RegSemPendingLo + 16'(8 * 2), lo);
        read_reg(0, home, RegSemPendingHi + 16'(8 * 2), hi);
        bits = {hi, lo};
        if (bits[n])
          tb_error($sformatf("sem %0d: a subscriber arriving with a release from the link was notified", n));
        envs[0].sem_model.unsure[home][2][n] = 1'b0;
        envs[0].sem_model.pending[home][2][n] = 1'b0;
        sem_step(0, home, SemUnsubscribe, n, 4'd2, SeenOkay, "cleanup");

        // A local release notifies a subscriber arriving from the link in that cycle
        sem_step(0, home, SemAcquire, n, 4'd2, SeenGranted, "local owner");
        sem_same_cycle(home, SemSubscribe, 4'd0, SemRelease, 4'd2, n, from_link, from_home);
        wait_cycles(400);
        read_reg(0, 1 - home, RegSemPendingLo, lo);
        read_reg(0, 1 - home, RegSemPendingHi, hi);
        bits = {hi, lo};
        if (!bits[n])
          tb_error($sformatf("sem %0d: a subscriber arriving from the link with a local release was not notified",
                             n));
        sem_clear_pending(2'b01, 1 - home, 0, '1);
        sem_step(0, 1 - home, SemUnsubscribe, n, 4'd0, SeenOkay, "cleanup");
        sem_expect_pending(0, "after the same-cycle cases");

        // Two refused releases in one cycle log two faults, the link's first
        begin
          bit [31:0] count_before;
          lc_tb_sem_fault_t f;
          fault_clear(0);
          read_reg(0, home, RegFaultCount, count_before);
          sem_same_cycle(home, SemRelease, 4'd4, SemRelease, 4'd6, n, from_link, from_home);
          if (from_link.sem.seen != SeenError || from_home.sem.seen != SeenError)
            tb_error("same-cycle releases of a free semaphore were not both refused");
          f.status = sem_fault_status(4'd4, 0, 1'b1);
          f.line = sem_fault_line(n, SemRelease, 1 - home, ReasonNotOwner);
          expect_field(0, home, RegFaultStatus, 32'h0000_F373, f.status,
                       "FAULT_STATUS after two faults in one cycle");
          expect_field(0, home, RegFaultLine, '1, f.line, "FAULT_LINE after two faults in one cycle");
          expect_field(0, home, RegFaultCount, '1, count_before + 2,
                       "FAULT_COUNT after two faults in one cycle");
          fault_clear(0);
        end
      end
      sem_wait_quiet(2'b01, 20000, "basic operations");
    endtask

    // Test: try-acquire latency at every arrival phase against the formula,
    // alone and with other domains hammering the same and other semaphores
    task test_sem_latency();
      int latency[2][4][2][2][80];
      bit seen[2][4][2][2][80];
      int formula_misses;
      int release_checks;
      lc_tb_rng rng;
      keep_going = 1'b1;
      formula_misses = 0;
      release_checks = 0;
      rng = new(stream_seed(0, 0, 40));
      bring_up(2'b01);
      std_tables(2'b01);
      envs[0].sem_probe.clear();

      for (int contended = 0; contended < 2; contended++) begin
        for (int d = 0; d < 4; d++) begin
          for (int die = 0; die < 2; die++) begin
            for (int remote = 0; remote < 2; remote++) begin
              int n;
              int home;
              bit todo[80];
              bit held;
              home = remote ? 1 - die : die;
              n = 32 * home + 8 * d + 2 * die + remote;
              held = 1'b0;
              foreach (todo[phase]) todo[phase] = latency_phase(phase);
              for (int step = 0; step < latency_phases(); step++) begin
                lc_tb_txn t;
                lc_tb_txn list[$];
                longint when;
                longint expect_done;
                int phase;
                // The phases of a part are every parts-th one, taken in the order
                // the frame reaches them, so a step rarely waits out a frame
                when = cycle_now + 8;
                phase = frame_phase(0, die, when);
                while (!todo[phase]) begin
                  when++;
                  phase = (phase + 1) % 80;
                end
                todo[phase] = 1'b0;
                t = sem_op(0, die, SemAcquire, n, 4'(d), "measured");
                t.not_before = when;
                t.force_present = 1'b1;
                list.push_back(t);
                if (contended) begin
                  for (int x = 0; x < 2; x++) begin
                    for (int e = 0; e < 4; e++) begin
                      if (e == d) continue;
                      for (int k = 0; k < 2; k++) begin
                        lc_tb_txn h;
                        int target;
                        target = rng.chance(60) ? n : int'(rng.range(0, NumSems - 1));
                        h = sem_op(0, x, rng.chance(55) ? SemAcquire : SemRelease, target,
                                   4'(e + 4 * rng.range(0, 2)), "hammer");
                        h.not_before = when - 12 + longint'(rng.range(0, 60));
                        list.push_back(h);
                      end
                    end
                  end
                end
                foreach (list[i]) envs[0].push(list[i]);
                wait_txns(list, 20000, "latency step");
                if (t.done_cycle < 0) return;
                if (t.accept_cycle != when) begin
                  tb_error($sformatf("%s accepted in cycle %0d, wanted %0d (phase %0d)",
                                     t.sem.describe(), t.accept_cycle, when, phase));
                  continue;
                end
                if (t.sem.phase != phase)
                  tb_error($sformatf("%s: the probe saw phase %0d, wanted %0d", t.sem.describe(),
                                     t.sem.phase, phase));
                seen[contended][d][die][remote][phase] = 1'b1;
                latency[contended][d][die][remote][phase] = t.sem.latency();
                if (!sem_latency_ok(0, t, expect_done)) begin
                  formula_misses++;
                  if (formula_misses <= 6)
                    tb_error($sformatf("%s at phase %0d: R beat in cycle %0d (latency %0d), formula %0d (latency %0d); %s",
                                       t.sem.describe(), phase, t.done_cycle, t.sem.latency(),
                                       expect_done, int'(expect_done - t.accept_cycle),
                                       sem_latency_hint(0, t)));
                end

                // A granted try-acquire is released by a write of the same domain.
                // The hold is kept over the next step, whose try-acquire then
                // answers busy at the same latency, so half the steps save a release.
                if (t.sem.seen == SeenGranted) held = 1'b1;
                if (held && (step % 2 == 1 || step == latency_phases() - 1)) begin
                  lc_tb_txn r;
                  r = sem_op(0, die, SemRelease, n, 4'(d), "measured release");
                  r.not_before = cycle_now + 2 + longint'(rng.range(0, 79));
                  r.force_present = 1'b1;
                  envs[0].push(r);
                  wait_txns('{r}, 20000, "measured release");
                  if (r.done_cycle < 0) return;
                  held = 1'b0;
                  release_checks++;
                  if (!sem_latency_ok(0, r, expect_done)) begin
                    formula_misses++;
                    if (formula_misses <= 6)
                      tb_error($sformatf("%s with W in cycle %0d: B in cycle %0d (latency %0d), formula %0d; %s",
                                         r.sem.describe(), r.w_cycle, r.done_cycle, r.sem.latency(),
                                         expect_done, sem_latency_hint(0, r)));
                  end
                end
              end
            end
          end
        end
        sem_wait_quiet(2'b01, 50000, contended ? "contended latency sweep" : "latency sweep");
      end

      // The same arrival phase gives the same latency with and without contention
      for (int d = 0; d < 4; d++) begin
        for (int die = 0; die < 2; die++) begin
          for (int remote = 0; remote < 2; remote++) begin
            int low;
            int high;
            int phases;
            int differ;
            string where;
            where = "local";
            if (remote) where = "remote";
            low = 1 << 30;
            high = 0;
            phases = 0;
            differ = 0;
            for (int phase = 0; phase < 80; phase++) begin
              if (!seen[0][d][die][remote][phase] || !seen[1][d][die][remote][phase]) continue;
              phases++;
              if (latency[0][d][die][remote][phase] < low) low = latency[0][d][die][remote][phase];
              if (latency[0][d][die][remote][phase] > high) high = latency[0][d][die][remote][phase];
              if (latency[0][d][die][remote][phase] != latency[1][d][die][remote][phase]) begin
                differ++;
                if (differ == 1)
                  tb_error($sformatf("domain %0d die%0d %s try-acquire at phase %0d: %0d cycles alone, %0d with contention",
                                     d, die, where, phase,
                                     latency[0][d][die][remote][phase],
                                     latency[1][d][die][remote][phase]));
              end
            end
            if (phases != latency_phases())
              tb_error($sformatf("domain %0d die%0d %s: only %0d of %0d phases measured in both runs",
                                 d, die, where, phases, latency_phases()));
            figures.push_back($sformatf("semaphore try-acquire, domain %0d, die%0d, %s: %0d to %0d cycles over %0d phases, %0d phases differ under contention",
                                        d, die, where, low, high, phases,
                                        differ));
          end
        end
      end
      figures.push_back($sformatf("%0d measured releases, %0d operations off the formula, %0d operations in the probe",
                                  release_checks, formula_misses, envs[0].sem_probe.log.size()));
    endtask

    // Test: paired systems that differ only in other domains' semaphore and
    // memory traffic, each domain observed in turn
    task test_sem_isolation();
      int sem_pick[4] = '{0, 1, 8, 9};
      for (int observed = 0; observed < 4; observed++) begin
        // Each round starts from reset, because tracker numbers and sequence
        // numbers left by the previous round's differing traffic show at
        // the memory port
        compare_mask = '0;
        bring_up(2'b11);
        for (int s = 0; s < 2; s++) begin
          envs[s].model.die_reset(0, cycle_now);
          envs[s].model.die_reset(1, cycle_now);
          envs[s].windowed = 1'b0;
        end
        std_tables(2'b11, 2'b11, 1'b0);

        // Partition d + 8 carries domain d's semaphore traffic with label
        // integrity bit d, so no domain's label may flow to another's, and
        // the observed domain's subscriptions to other domains' semaphores
        // are withheld
        for (int d = 0; d < 4; d++)
          cfg_write(2'b11, 2'b11, RegLabel + 16'(4 * (d + 9)), {16'h0, 16'(1 << d)});
        for (int n = 0; n < NumSems; n++)
          cfg_write(2'b11, 2'(1 << sem_home(n)), RegSemLabel + 16'(4 * (n % 32)),
                    {16'h0, 16'(1 << ((n % 32) / 8))});
        home_enable(2'b11);
        for (int s = 0; s < 2; s++) begin
          envs[s].windowed   = 1'b1;
          envs[s].window_len = 72;
        end
        compare_mask[0][observed] = 1'b1;
        compare_mask[1][observed] = 1'b1;
        for (int s = 0; s < 2; s++) begin
          for (int die = 0; die < 2; die++) begin
            for (int d = 0; d < 4; d++) begin
              lc_tb_sem_gen sg;
              lc_tb_gen g;
              bit [63:0] salt;
              if (d == observed) salt = stream_seed(die, d, 50 + observed + (perturb && s == 1 ? 99 : 0));
              else salt = stream_seed(die, d, 60 + 10 * observed + s);
              sg = new(envs[s], die, d, salt);
              sg.pids.delete();
              sg.pids.push_back(4'(d + 8));
              // Few semaphores per domain, so that grants, owner releases and
              // notifications all happen
              foreach (sem_pick[k]) sg.sems.push_back(sems_of(d, sem_pick[k]));
              sg.subscribe_percent = 20;
              sg.count = d == observed ? 60 : (s == 0 ? 60 : 15 * ((d + die) % 3));
              sg.gap_max = d == observed ? 60 : (s == 0 ? 20 : 90);
              sg.start = cycle_now;
              sg.run();
              g = make_gen(s, die, d, salt ^ 64'h55);
              void'(g.pids.pop_back());
              // Each round writes its own lines, so that lines written by a
              // domain's differing traffic are never read when it is observed
              g.stream = die * 4 + d + 8 * observed;
              g.count = d == observed ? 20 : (s == 0 ? 30 : 10 * ((d + die) % 2));
              g.max_beats = 16;
              g.error_percent = 5;
              g.gap_max = 120;
              g.pool_lines = 128;
              g.start = cycle_now;
              g.run();
            end
          end
        end
        // Rounds of domains 2 and 3 also carry the same random link errors in both systems
        if (observed >= 2) plan_random_errors(16, cycle_now + 200, 8000);
        for (int s = 0; s < 2; s++)
          for (int die = 0; die < 2; die++)
            for (int m = 0; m < 4; m++)
              if (m != observed)
                foreach (sem_pick[k])
                  envs[s].push(sem_txn(envs[s], die, SemSubscribe, sems_of(m, sem_pick[k]),
                                       4'(observed + 8), 0, mix64(64'(die * 64 + m * 4 + k + 1))));
        wait_idle(2'b11, 300000, $sformatf("semaphore isolation of domain %0d", observed));
        if (observed >= 2) begin
          int hits;
          hits = 0;
          foreach (envs[0].err_q[i]) if (envs[0].err_q[i].done) hits++;
          figures.push_back($sformatf("domain %0d observed: %0d link errors injected in each system so far",
                                      observed, hits));
          if (hits == 0) tb_error("no link error was injected");
        end
        wait_cycles(600);
        sem_expect_pending(0, "after the paired traffic");
        sem_expect_pending(1, "after the paired traffic");
        begin
          int granted;
          int notes;
          granted = 0;
          notes = 0;
          foreach (envs[0].sem_model.history[i]) begin
            lc_tb_sem_rec r;
            r = envs[0].sem_model.history[i];
            if (r.domain == observed && r.result == SemGranted) granted++;
          end
          for (int die = 0; die < 2; die++)
            for (int n = 0; n < NumSems; n++) notes += envs[0].sem_model.notified[die][observed][n];
          figures.push_back($sformatf("domain %0d observed: %0d grants, %0d notifications so far",
                                      observed, granted, notes));
          if (granted == 0 || notes == 0)
            tb_error($sformatf("domain %0d saw no grant or no notification", observed));
        end

        figures.push_back($sformatf("domain %0d observed: %0d/%0d subscription outcomes left open by overlapping operations",
                                    observed, envs[0].sem_model.unsure_marks,
                                    envs[1].sem_model.unsure_marks));

        sem_wait_quiet(2'b11, 50000, $sformatf("round of domain %0d", observed));
      end
    endtask

    // Requester and subscriber labels of the label test
    localparam bit [31:0] SemLabelBase = 32'h0F0F_00F0;

    function bit [31:0] label_variant(int variant);
      case (variant)
        1: return {16'h0F0E, 16'h00F0};
        2: return {16'h0F1F, 16'h00F0};
        3: return {16'h0F0F, 16'h01F0};
        4: return {16'h0F0F, 16'h00E0};
        5: return {16'h1F0F, 16'h00F0};
        6: return {16'h0F0F, 16'h0070};
        default: return SemLabelBase;
      endcase
    endfunction

    function string variant_name(int variant);
      case (variant)
        1: return "confidentiality bit missing (read rule)";
        2: return "confidentiality bit extra (write rule)";
        3: return "integrity bit extra (read rule)";
        4: return "integrity bit missing (write rule)";
        5: return "confidentiality superset";
        6: return "integrity subset";
        default: return "equal";
      endcase
    endfunction

    task set_partition_label(bit [3:0] pid, bit [31:0] value);
      cfg_write(2'b01, 2'b11, RegLabel + 16'(4 * (int'(pid) + 1)), value);
    endtask

    // Test: label denials of try-acquire and release, partition checks at the
    // home, and notifications delivered or withheld by label
    // Semaphore operations need no HOME_CTRL.enable, and the test leaves it
    // clear so that its labels and partitions can be written directly
    task test_sem_label();
      bring_up(2'b01);
      std_tables(2'b01, 2'b11, 1'b0);
      for (int n = 0; n < NumSems; n++) sem_label_write(0, n, SemLabelBase);
      for (int p = 0; p < 12; p++) set_partition_label(4'(p), SemLabelBase);

      // Each side of each rule, for try-acquire and release, local and remote
      for (int die = 0; die < 2; die++) begin
        for (int home = 0; home < 2; home++) begin
          int n;
          n = 32 * home + 20 + 2 * die;
          for (int variant = 1; variant <= 4; variant++) begin
            string what;
            what = $sformatf("sem %0d from die%0d, %s", n, die, variant_name(variant));
            fault_clear(0);
            set_partition_label(4'd1, label_variant(variant));
            sem_step(0, die, SemAcquire, n, 4'd1, SeenError, {"try-acquire, ", what});
            sem_expect_state(0, n, {"after a denied try-acquire, ", what});
            sem_expect_fault(0, {"denied try-acquire, ", what});
            fault_clear(0);
            set_partition_label(4'd1, SemLabelBase);
            sem_step(0, die, SemAcquire, n, 4'd1, SeenGranted, {"try-acquire with equal labels, ", what});
            set_partition_label(4'd1, label_variant(variant));
            sem_step(0, die, SemRelease, n, 4'd1, SeenError, {"release, ", what});
            sem_expect_state(0, n, {"after a denied release, ", what});
            sem_expect_fault(0, {"denied release, ", what});
            fault_clear(0);
            set_partition_label(4'd1, SemLabelBase);
            sem_step(0, die, SemRelease, n, 4'd1, SeenOkay, {"release with equal labels, ", what});
          end

          // The semaphore's own label, and the partition's label index
          fault_clear(0);
          sem_label_write(0, n, label_variant(3));
          sem_step(0, die, SemAcquire, n, 4'd1, SeenError, "try-acquire after a SEM_LABEL write");
          sem_expect_fault(0, "SEM_LABEL changed");
          fault_clear(0);
          sem_label_write(0, n, SemLabelBase);
          cfg_write(2'b01, 2'b11, RegLabel + 16'(4 * 40), label_variant(2));
          cfg_write(2'b01, 2'b11, RegPartition + 16'(4 * 1), {1'b1, 21'd0, 2'd1, 8'd40});
          sem_step(0, die, SemAcquire, n, 4'd1, SeenError, "try-acquire after a PARTITION write");
          sem_expect_fault(0, "PARTITION label index changed");
          fault_clear(0);
          cfg_write(2'b01, 2'b11, RegPartition + 16'(4 * 1), {1'b1, 21'd0, 2'd1, 8'd2});
          sem_expect_state(0, n, "after the label changes");

          // Label before ownership: a release of a free semaphore with another label
          set_partition_label(4'd1, label_variant(1));
          sem_step(0, die, SemRelease, n, 4'd1, SeenError, "release of a free semaphore, label differs");
          sem_expect_fault(0, "label before ownership");
          fault_clear(0);
          set_partition_label(4'd1, SemLabelBase);
        end
      end

      // Partition entry invalid at the home and valid at the requesting die
      for (int home = 0; home < 2; home++) begin
        int n;
        int die;
        die = 1 - home;
        n = 32 * home + 26;
        cfg_write(2'b01, 2'(1 << home), RegPartition + 16'(4 * 11), 32'h0);
        set_partition_label(4'd11, label_variant(1));
        for (int op = 0; op < 4; op++) begin
          fault_clear(0);
          sem_step(0, die, lc_tb_sem_op_e'(op), n, 4'd11, SeenError,
                   "partition entry invalid at the home");
          sem_expect_state(0, n, "after an operation with an invalid partition at the home");
          sem_expect_fault(0, $sformatf("%s with an invalid partition at the home",
                                        sem_op_name(lc_tb_sem_op_e'(op))));
        end
        fault_clear(0);
        begin
          lc_tb_txn t;
          t = sem_op(0, home, SemAcquire, n, 4'd11);
          envs[0].push(t);
          wait_txns('{t}, 6000, "invalid partition at the requesting die");
          if (t.sem != null || t.resp != RespSlverr)
            tb_error("an invalid partition at the requesting die did not give a classification error");
          expect_field(0, home, RegFaultStatus, 32'h0000_F373, fault_word(4'd11, 3, FaultRegion, 1'b0),
                       "FAULT_STATUS of an invalid partition at the requesting die");
        end
        fault_clear(0);
        cfg_write(2'b01, 2'(1 << home), RegPartition + 16'(4 * 11), {1'b1, 21'd0, 2'd3, 8'd12});
        set_partition_label(4'd11, SemLabelBase);
      end

      // Notifications: subscriber (die e, domain d) uses partition d + 4e,
      // whose label is variant (d + 4e) mod 5 of the flow rule
      for (int home = 0; home < 2; home++) begin
        int n;
        int variants[8];
        n = 32 * home + 9;
        for (int q = 0; q < 8; q++) begin
          int pick[5] = '{0, 5, 6, 1, 3};
          variants[q] = pick[q%5];
          set_partition_label(4'(q), label_variant(variants[q]));
        end
        set_partition_label(4'd8, SemLabelBase);
        for (int e = 0; e < 2; e++)
          for (int d = 0; d < 4; d++) sem_step(0, e, SemSubscribe, n, 4'(d + 4 * e), SeenOkay, "subscribe");
        sem_expect_state(0, n, "with eight subscribers");

        for (int round = 0; round < 3; round++) begin
          if (round == 1) begin
            // Labels change after subscribing, and the release uses the new ones
            set_partition_label(4'd3, SemLabelBase);
            set_partition_label(4'd0, label_variant(1));
            variants[3] = 0;
            variants[0] = 1;
          end
          if (round == 2) begin
            // Partition 5 now names a label that withholds
            cfg_write(2'b01, 2'b11, RegLabel + 16'(4 * 41), label_variant(3));
            cfg_write(2'b01, 2'b11, RegPartition + 16'(4 * 5), {1'b1, 21'd0, 2'd1, 8'd41});
            variants[5] = 3;
          end
          sem_step(0, home, SemAcquire, n, 4'd8, SeenGranted, "owner for the notification");
          sem_step(0, 1 - home, SemRelease, n, 4'd8, SeenError, "release from the wrong die");
          sem_step(0, home, SemRelease, n, 4'd8, SeenOkay, "release that notifies");
          wait_cycles(800);
          for (int e = 0; e < 2; e++) begin
            for (int d = 0; d < 4; d++) begin
              bit intent;
              intent = variants[d+4*e] == 0 || variants[d+4*e] == 5 || variants[d+4*e] == 6;
              if (envs[0].sem_model.pending[e][d][n] != intent)
                tb_error($sformatf("model pending %0d for die%0d d%0d on sem %0d, test intends %0d (%s)",
                                   envs[0].sem_model.pending[e][d][n], e, d, n, intent,
                                   variant_name(variants[d+4*e])));
            end
          end
          sem_expect_pending(0, $sformatf("notifications by label, sem %0d round %0d", n, round));
          for (int e = 0; e < 2; e++) for (int d = 0; d < 4; d++) sem_clear_pending(2'b01, e, d, '1);
        end
        cfg_write(2'b01, 2'b11, RegPartition + 16'(4 * 5), {1'b1, 21'd0, 2'd1, 8'd6});
        for (int e = 0; e < 2; e++)
          for (int d = 0; d < 4; d++) sem_step(0, e, SemUnsubscribe, n, 4'(d), SeenOkay, "unsubscribe");
        sem_expect_state(0, n, "after every subscriber left");
      end

      // A LABEL write racing a local try-acquire: an operation that reaches
      // the unit in or after the cycle the write completes uses the new label.
      // Domain 3's local arrivals share the turn cycle of APB completions.
      begin
        int at_completion;
        string outcomes;
        at_completion = 0;
        outcomes = "";
        set_partition_label(4'd3, SemLabelBase);
        for (int k = -24; k <= -4; k++) begin
          lc_tb_txn t;
          lc_tb_apb_cmd write;
          longint arrive;
          int n;
          n = 4;
          t = sem_op(0, 0, SemAcquire, n, 4'd3, "races a LABEL write");
          t.sem.label_from_port = 1'b1;
          t.not_before = cycle_now + 40;
          t.force_present = 1'b1;
          arrive = sem_arrival(0, 0, 3, n, 1'b0, t.not_before, -1);
          write = apb_cmd(0, 0, 1'b1, RegLabel + 16'(4 * 4), label_variant(2));
          envs[0].push(t);
          wait_until(arrive + longint'(k) - 4);
          envs[0].apb_q[0].push_back(write);
          while (!write.done) @(tick);
          wait_txns('{t}, 6000, "try-acquire racing a LABEL write");
          envs[0].model.cfg[0].write_reg(RegLabel + 16'(4 * 4), label_variant(2));
          arrive = sem_arrival(0, 0, 3, n, 1'b0, t.accept_cycle, -1);
          outcomes = {outcomes, $sformatf(" %0d:%s", arrive - write.end_cycle, sem_seen_name(t.sem.seen))};
          if (arrive == write.end_cycle) at_completion++;
          if (arrive >= write.end_cycle && t.sem.seen != SeenError)
            tb_error($sformatf("try-acquire reaching the unit %0d cycles after a LABEL write completed answered %s",
                               arrive - write.end_cycle, sem_seen_name(t.sem.seen)));
          if (arrive + 1 < write.start_cycle && t.sem.seen != SeenGranted)
            tb_error($sformatf("try-acquire reaching the unit %0d cycles before a LABEL write started answered %s",
                               write.start_cycle - arrive, sem_seen_name(t.sem.seen)));
          set_partition_label(4'd3, SemLabelBase);
          if (t.sem.seen == SeenGranted) sem_step(0, 0, SemRelease, n, 4'd3, SeenOkay, "cleanup");
        end
        figures.push_back($sformatf("try-acquire against a LABEL write, arrival minus APB completion : answer:%s",
                                    outcomes));
        if (at_completion == 0) tb_error("no try-acquire reached the unit in the cycle a LABEL write completed");
      end
      sem_wait_quiet(2'b01, 20000, "label cases");
      sem_expect_pending(0, "at the end");
    endtask

    // Test: subscriptions, pending bits, irq_domain_o, write 1 to clear,
    // the interrupt enable and unsubscribing
    task test_sem_notify();
      lc_tb_sem_timing tm;
      lc_tb_txn rel;
      longint rise;
      longint expect_rise;
      longint decide;
      int local_sem;
      int remote_sem;
      local_sem = 6;
      remote_sem = 38;
      bring_up(2'b01);
      // The home is enabled only for the memory reads near the end, because
      // the enable locks the direct label write before them
      std_tables(2'b01, 2'b11, 1'b0);
      sem_expect_pending(0, "after reset");

      // Subscribers: die0 d1 and die1 d2 on sem 6 (home 0), die0 d3 on sem 38 (home 1)
      sem_step(0, 0, SemSubscribe, local_sem, 4'd1, SeenOkay, "local subscriber");
      sem_step(0, 1, SemSubscribe, local_sem, 4'd2, SeenOkay, "remote subscriber");
      sem_step(0, 0, SemSubscribe, remote_sem, 4'd3, SeenOkay, "subscriber at the peer's semaphore");
      sem_step(0, 0, SemSubscribe, remote_sem, 4'd3, SeenOkay, "subscribing twice");
      sem_expect_state(0, local_sem, "after subscribing");
      sem_expect_state(0, remote_sem, "after subscribing");
      wait_cycles(200);
      sem_expect_pending(0, "subscriptions alone");

      // A local release sets the local subscriber's bit in cycle a + 4
      sem_step(0, 0, SemAcquire, local_sem, 4'd0, SeenGranted, "owner");
      envs[0].irq_rise[0][1].delete();
      envs[0].irq_rise[1][2].delete();
      rel = sem_op(0, 0, SemRelease, local_sem, 4'd0, "release that notifies");
      sem_do(0, rel, SeenOkay);
      tm = sem_timing(0);
      void'(tm.predict(0, 0, 0, 1'b1, rel.accept_cycle, rel.w_cycle, decide));
      expect_rise = decide + 1;
      wait_cycles(600);
      if (envs[0].irq_rise[0][1].size() != 1)
        tb_error($sformatf("die0 irq_domain_o[1] rose %0d times after one release",
                           envs[0].irq_rise[0][1].size()));
      else if (envs[0].irq_rise[0][1][0] != expect_rise)
        tb_error($sformatf("die0 irq_domain_o[1] rose in cycle %0d, expected %0d (release W in %0d, decided in %0d)",
                           envs[0].irq_rise[0][1][0], expect_rise, rel.w_cycle, decide));
      if (envs[0].irq_rise[1][2].size() != 1)
        tb_error($sformatf("die1 irq_domain_o[2] rose %0d times after one release",
                           envs[0].irq_rise[1][2].size()));
      else begin
        rise = envs[0].irq_rise[1][2][0];
        expect_rise = tm.notify_visible(0, 2, decide);
        figures.push_back($sformatf("remote subscriber's pending bit %0d cycles after the release was decided",
                                    rise - decide));
        if (rise != expect_rise)
          tb_error($sformatf("die1 irq_domain_o[2] rose in cycle %0d, expected %0d (release decided in %0d)",
                             rise, expect_rise, decide));
      end
      sem_expect_pending(0, "after a release with a local and a remote subscriber");

      // Write 1 to clear: a wrong bit changes nothing, the right one clears
      sem_clear_pending(2'b01, 0, 1, 64'(1) << (local_sem + 1));
      sem_expect_pending(0, "after clearing a bit that was not set");
      if (!envs[0].irq_domain[0][1]) tb_error("irq_domain_o[1] fell after clearing another bit");
      envs[0].irq_fall[0][1].delete();
      sem_clear_pending(2'b01, 0, 1, 64'(1) << local_sem);
      wait_cycles(4);
      sem_expect_pending(0, "after write 1 to clear");
      if (envs[0].irq_fall[0][1].size() != 1)
        tb_error("die0 irq_domain_o[1] did not fall once after the clear");

      // The enable masks the line and keeps the bit
      sem_irq_enable(2'b01, 1, 4'b1011);
      wait_cycles(4);
      sem_expect_pending(0, "with irq_domain_o[2] masked");
      if (envs[0].irq_domain[1][2]) tb_error("die1 irq_domain_o[2] high while masked");
      sem_irq_enable(2'b01, 1, 4'hF);
      wait_cycles(4);
      sem_expect_pending(0, "unmasked again");
      sem_clear_pending(2'b01, 1, 2, '1);

      // Release of the peer's semaphore notifies die0 d3 through SEM_NOTIFY
      sem_step(0, 1, SemAcquire, remote_sem, 4'd4, SeenGranted, "owner of the peer's semaphore");
      envs[0].irq_rise[0][3].delete();
      rel = sem_op(0, 1, SemRelease, remote_sem, 4'd4, "local release at die 1");
      sem_do(0, rel, SeenOkay);
      tm = sem_timing(0);
      void'(tm.predict(1, 1, 0, 1'b1, rel.accept_cycle, rel.w_cycle, decide));
      wait_cycles(400);
      expect_rise = tm.notify_visible(1, 3, decide);
      if (envs[0].irq_rise[0][3].size() != 1 || envs[0].irq_rise[0][3][0] != expect_rise)
        tb_error($sformatf("die0 irq_domain_o[3] rose %0d times, first in cycle %0d, expected once in %0d",
                           envs[0].irq_rise[0][3].size(),
                           envs[0].irq_rise[0][3].size() > 0 ? envs[0].irq_rise[0][3][0] : -1,
                           expect_rise));
      sem_step(0, 0, SemAcquire, remote_sem, 4'd0, SeenGranted, "remote owner");
      sem_step(0, 0, SemRelease, remote_sem, 4'd0, SeenOkay, "remote release");
      wait_cycles(600);
      sem_expect_pending(0, "two releases of the peer's semaphore");
      if (envs[0].sem_model.notified[0][3][remote_sem] != 2)
        tb_error("test intends two notifications of the peer's semaphore");
      sem_clear_pending(2'b01, 0, 3, '1);

      // Resubscribing replaces the partition: partition 5's label withholds
      cfg_write(2'b01, 2'b11, RegLabel + 16'(4 * 6), 32'h0000_0001);
      sem_step(0, 0, SemSubscribe, local_sem, 4'd5, SeenOkay, "resubscribe with partition 5");
      sem_expect_state(0, local_sem, "after resubscribing");
      sem_step(0, 0, SemAcquire, local_sem, 4'd0, SeenGranted, "owner");
      sem_step(0, 0, SemRelease, local_sem, 4'd0, SeenOkay, "release with a withheld subscriber");
      wait_cycles(600);
      if (envs[0].sem_model.pending[0][1][local_sem])
        tb_error("test intends the resubscribed partition to be withheld");
      sem_expect_pending(0, "after resubscribing with a label that withholds");
      sem_clear_pending(2'b01, 1, 2, '1);

      // Unsubscribe by another partition of the domain, and by a subscribe
      // write whose byte 16 is not selected by WSTRB
      sem_step(0, 0, SemUnsubscribe, local_sem, 4'd9, SeenOkay, "unsubscribe by partition 9");
      begin
        lc_tb_txn t;
        t = make_txn(0, 1, 1'b1, window_addr(0, 1, PageSem + 16'h2, 64 * local_sem + 'h14), 1,
                     3'd2, BurstIncr, 4'd2);
        t.wdata[0] = '1;
        envs[0].push(t);
        wait_txns('{t}, 6000, "subscribe write without byte 16");
        if (t.sem == null || t.sem.op != SemUnsubscribe || t.sem.seen != SeenOkay)
          tb_error("a lane 1 write without byte 16 was not an unsubscribe answered OKAY");
      end
      sem_expect_state(0, local_sem, "after unsubscribing");
      sem_step(0, 0, SemUnsubscribe, local_sem, 4'd1, SeenOkay, "unsubscribe with nothing to remove");
      sem_step(0, 0, SemAcquire, local_sem, 4'd0, SeenGranted, "owner");
      sem_step(0, 0, SemRelease, local_sem, 4'd0, SeenOkay, "release without subscribers");
      wait_cycles(600);
      sem_expect_pending(0, "after a release without subscribers");

      // A release and a clear of its pending bit around the same cycle. The
      // release sets the bit at the end of its decision cycle and the clear
      // acts at the end of its completion cycle, so the bit must be set when
      // the clear completes no later than the decision, and clear otherwise.
      // Plain writes complete in turn cycle 0. The releaser alternates between
      // partition 9 (domain 1), whose local releases are decided in turn cycle
      // 0, and partition 0 (domain 0), decided in turn cycle 3, so that the
      // sweep meets a clear in the decision cycle and one in the cycle after.
      begin
        int same_cycle;
        int next_cycle;
        string outcomes;
        same_cycle = 0;
        next_cycle = 0;
        outcomes = "";
        sem_step(0, 0, SemSubscribe, local_sem, 4'd1, SeenOkay, "subscriber for the clear race");
        for (int k = -6; k <= 6; k++) begin
          lc_tb_apb_cmd clear;
          longint set_cycle;
          bit [31:0] lo;
          bit [3:0] owner;
          owner = (k % 2 == 0) ? 4'd9 : 4'd0;
          sem_step(0, 0, SemAcquire, local_sem, owner, SeenGranted, "owner");
          sem_step(0, 0, SemRelease, local_sem, owner, SeenOkay, "release that sets the bit first");
          sem_step(0, 0, SemAcquire, local_sem, owner, SeenGranted, "owner");
          rel = sem_op(0, 0, SemRelease, local_sem, owner, "release meeting a clear");
          rel.not_before = cycle_now + 60;
          rel.force_present = 1'b1;
          tm = sem_timing(0);
          void'(tm.predict(0, 0, int'(owner[1:0]), 1'b1, rel.not_before, rel.not_before + 1, decide));
          set_cycle = decide + 1;
          clear = apb_cmd(0, 0, 1'b1, RegSemPendingLo + 16'(8 * 1), 32'(1) << local_sem);
          envs[0].sem_irq_touched[0] = longint'(1) << 62;
          envs[0].push(rel);
          wait_until(set_cycle + longint'(k) - 3);
          envs[0].apb_q[0].push_back(clear);
          while (!clear.done) @(tick);
          wait_txns('{rel}, 6000, "release meeting a clear");
          envs[0].sem_irq_touched[0] = cycle_now;
          tm = sem_timing(0);
          void'(tm.predict(0, 0, int'(owner[1:0]), 1'b1, rel.accept_cycle, rel.w_cycle, decide));
          if (decide + 1 != set_cycle) tb_error("the release meeting a clear missed its cycle");
          read_reg(0, 0, RegSemPendingLo + 16'(8 * 1), lo);
          outcomes = {outcomes, $sformatf(" %0d:%0d", clear.end_cycle - decide, lo[local_sem])};
          if (clear.end_cycle == decide) same_cycle++;
          if (clear.end_cycle == decide + 1) next_cycle++;
          if (clear.end_cycle <= decide && !lo[local_sem])
            tb_error($sformatf("pending bit cleared by a write that completed %0d cycles before the release set it",
                               decide - clear.end_cycle));
          if (clear.end_cycle > decide && lo[local_sem])
            tb_error($sformatf("pending bit still set after a clear that completed %0d cycles after the release set it",
                               clear.end_cycle - decide));
          envs[0].sem_model.pending[0][1][local_sem] = lo[local_sem];
          sem_clear_pending(2'b01, 0, 1, '1);
        end
        figures.push_back($sformatf("release against a clear of its bit, APB completion minus decision cycle : bit after:%s",
                                    outcomes));
        if (same_cycle == 0) tb_error("no clear completed in the cycle the release set its bit");
        if (next_cycle == 0) tb_error("no clear completed in the cycle after the release set its bit");
        sem_step(0, 0, SemUnsubscribe, local_sem, 4'd1, SeenOkay, "cleanup");
      end

      // Notifications for a domain whose queue toward the subscriber is full
      // of read data, and two releases before the notification can leave
      begin
        lc_tb_txn reads[$];
        longint released;
        sem_step(0, 1, SemSubscribe, 7, 4'd3, SeenOkay, "die1 d3 subscribes at die 0");
        home_enable(2'b01);
        for (int k = 0; k < 40; k++)
          reads.push_back(make_txn(0, 1, 1'b0, window_addr(0, 1, PagesHome0 + 16'h3300 + 16'(k / 64),
                                                           64 * (k % 64)), 4, 3'd4, BurstIncr, 4'd3));
        foreach (reads[i]) envs[0].push(reads[i]);
        envs[0].irq_rise[1][3].delete();
        wait_cycles(600);
        sem_step(0, 0, SemAcquire, 7, 4'd0, SeenGranted, "owner");
        sem_step(0, 0, SemRelease, 7, 4'd0, SeenOkay, "first release");
        released = cycle_now;
        sem_step(0, 0, SemAcquire, 7, 4'd0, SeenGranted, "owner");
        sem_step(0, 0, SemRelease, 7, 4'd0, SeenOkay, "second release");
        wait_txns(reads, 60000, "domain 3 reads behind the notification");
        wait_cycles(600);
        sem_expect_pending(0, "notifications behind a full queue");
        if (envs[0].irq_rise[1][3].size() != 1)
          tb_error($sformatf("die1 irq_domain_o[3] rose %0d times", envs[0].irq_rise[1][3].size()));
        else
          figures.push_back($sformatf("notification behind domain 3's read data: pending bit %0d cycles after the first release",
                                      envs[0].irq_rise[1][3][0] - released));
        sem_clear_pending(2'b01, 1, 3, '1);
        sem_step(0, 1, SemUnsubscribe, 7, 4'd3, SeenOkay, "cleanup");
      end
      sem_wait_quiet(2'b01, 20000, "notification cases");
    endtask

    // Test: a release that reaches the link while the grant of its
    // try-acquire is being replayed after a CRC error
    task test_sem_replay_release();
      int met[2];
      int trials[2];
      bring_up(2'b01);
      std_tables(2'b01);
      envs[0].log_wire = 1'b1;
      met = '{0, 0};
      trials = '{0, 0};
      for (int die = 0; die < 2; die++) begin
        int home;
        int n;
        int d;
        home = 1 - die;
        n = 32 * home + 12;
        d = 2;
        sem_step(0, die, SemSubscribe, n, 4'd3, SeenOkay, "subscriber on the requesting die");
        for (int delay = 0; delay < 160; delay += 8) begin
          lc_tb_txn acq;
          lc_tb_txn rel;
          lc_tb_err_cmd cmd;
          bit [31:0] crc_before;
          bit [31:0] crc_after;
          bit [31:0] replays_before;
          bit [31:0] replays_after;
          longint grant_first;
          longint grant_again;
          longint release_sent;
          longint start;
          read_reg(0, die, RegCrcErrors + 16'(4 * d), crc_before);
          read_reg(0, home, RegReplays + 16'(4 * d), replays_before);
          envs[0].wire_log.delete();
          start = cycle_now;
          acq = sem_op(0, die, SemAcquire, n, 4'(d), "try-acquire whose grant is replayed");
          acq.not_before = cycle_now + 4;
          cmd = new();
          cmd.dir = home;
          cmd.slot = -1;
          cmd.domain = d;
          cmd.beat = $urandom_range(0, 4);
          cmd.bit_index = $urandom_range(0, 127);
          cmd.nonnull = 1'b1;
          cmd.match_opcode = OpSemRsp;
          cmd.at_cycle = -1;
          cmd.not_before = cycle_now;
          envs[0].err_q.push_back(cmd);
          envs[0].push(acq);
          while (!cmd.done && cycle_now < start + 3000) @(tick);
          if (!cmd.done) begin
            tb_error("no slot carried the grant for the CRC error");
            return;
          end
          rel = sem_op(0, die, SemRelease, n, 4'(d), "release during the replay");
          rel.not_before = cmd.hit_cycle + longint'(delay) - 60;
          if (rel.not_before <= cycle_now) rel.not_before = cycle_now + 1;
          rel.force_present = 1'b1;
          envs[0].push(rel);
          wait_txns('{acq, rel}, 6000, "replayed grant and release");
          if (acq.done_cycle < 0 || rel.done_cycle < 0) return;
          trials[die]++;
          if (acq.sem.seen != SeenGranted || rel.sem.seen != SeenOkay)
            tb_error($sformatf("grant replayed, release sent with delay %0d: try-acquire %s, release %s, expected granted and OKAY",
                               delay, sem_seen_name(acq.sem.seen), sem_seen_name(rel.sem.seen)));
          sem_expect_state(0, n, "after the replayed grant and the release");

          // Where the release met the replay on the wire
          grant_first = -1;
          grant_again = -1;
          release_sent = -1;
          foreach (envs[0].wire_log[i]) begin
            lc_tb_wire_t w;
            w = envs[0].wire_log[i];
            if (w.dir == home && w.opcode == OpSemRsp && w.body[69]) begin
              if (grant_first < 0) grant_first = w.cycle;
              else if (grant_again < 0) grant_again = w.cycle;
            end
            if (w.dir == die && w.opcode == OpSemOp && w.body[71:66] == 6'(n) && w.body[61:60] == 2'd1 &&
                release_sent < 0)
              release_sent = w.cycle;
          end
          if (grant_first < 0 || grant_again < 0 || release_sent < 0)
            tb_error($sformatf("wire log: grant sent in %0d and again in %0d, release sent in %0d",
                               grant_first, grant_again, release_sent));
          else if (release_sent > grant_first && release_sent <= grant_again)
            met[die]++;
          if (verbose)
            tb_info($sformatf("die%0d delay %0d: grant in %0d, replayed in %0d, release on the wire in %0d",
                              die, delay, grant_first, grant_again, release_sent));

          read_reg(0, die, RegCrcErrors + 16'(4 * d), crc_after);
          read_reg(0, home, RegReplays + 16'(4 * d), replays_after);
          if (crc_after != crc_before + 1 || replays_after != replays_before + 1)
            tb_error($sformatf("CRC_ERRORS[%0d] at die%0d %0d to %0d, REPLAYS[%0d] at die%0d %0d to %0d",
                               d, die, crc_before, crc_after, d, home, replays_before, replays_after));
          wait_cycles(400);
          sem_expect_pending(0, "notification of the release");
          sem_clear_pending(2'b01, die, 3, '1);
        end
        figures.push_back($sformatf("die%0d: release on the wire during the grant's replay in %0d of %0d trials",
                                    die, met[die], trials[die]));
        if (met[die] == 0)
          tb_error($sformatf("die%0d: no release reached the link while its grant was replayed", die));
      end
      sem_wait_quiet(2'b01, 20000, "replay cases");
    endtask

    // Test: a peer reset releases the semaphores the reset die held and
    // notifies the survivor's subscribers that the label lets through
    task test_sem_peer_reset();
      longint session_start;
      longint reset_cycle;
      lc_tb_sem_timing tm;
      lc_tb_txn acq;
      lc_tb_txn rel;
      longint acq_decide;
      longint decide;
      bring_up(2'b01);
      std_tables(2'b01, 2'b11, 1'b0);
      cfg_write(2'b01, 2'b11, RegIrqStatus, 32'h3F);

      // Partition 2's label withholds notifications of label 0
      cfg_write(2'b01, 2'b11, RegLabel + 16'(4 * 3), 32'h0000_0001);
      home_enable(2'b01);
      sem_step(0, 1, SemAcquire, 1, 4'd5, SeenGranted, "die1 holds sem 1");
      sem_step(0, 1, SemAcquire, 2, 4'd5, SeenGranted, "die1 holds sem 2");
      sem_step(0, 1, SemAcquire, 33, 4'd6, SeenGranted, "die1 holds its own sem 33");
      sem_step(0, 0, SemAcquire, 3, 4'd4, SeenGranted, "die0 holds sem 3");
      sem_step(0, 0, SemAcquire, 35, 4'd4, SeenGranted, "die0 holds sem 35 at the peer");
      for (int n = 1; n <= 3; n++) sem_step(0, 0, SemSubscribe, n, 4'd0, SeenOkay, "die0 d0 subscribes");
      sem_step(0, 0, SemSubscribe, 1, 4'd2, SeenOkay, "die0 d2 subscribes, withheld by label");
      sem_step(0, 1, SemSubscribe, 1, 4'd1, SeenOkay, "die1 d1 subscribes");
      sem_step(0, 1, SemSubscribe, 35, 4'd1, SeenOkay, "die1 d1 subscribes at home");
      sem_label_write(0, 40, 32'h1234_5678);
      for (int n = 1; n <= 3; n++) sem_expect_state(0, n, "before the reset");
      sem_expect_pending(0, "before the reset");

      // Reset die 1 and bring the link back
      envs[0].rst_n[1] = 1'b0;
      envs[0].init_seen[1] = 1'b0;
      reset_cycle = cycle_now;
      wait_cycles(40);
      envs[0].model.die_reset(1, cycle_now);
      envs[0].rst_n[1] = 1'b1;
      wait_cycles(SweepCycles + 100);
      wait_link_up(2'b01, "peer reset");
      session_start = envs[0].tx_up_cycle[0] - 14;
      std_tables(2'b01, 2'b10);
      wait_cycles(200);

      if (envs[0].irq_rise[0][0].size() == 0) begin
        tb_error("die0 irq_domain_o[0] did not rise after the peer reset");
      end else begin
        longint rise;
        rise = envs[0].irq_rise[0][0][$];
        figures.push_back($sformatf("die0 irq_domain_o[0] rose %0d cycles after the new session started",
                                    rise - session_start));
        if (rise < session_start || rise > session_start + 40)
          tb_error($sformatf("die0 irq_domain_o[0] rose in cycle %0d, session started in %0d (bound 40)",
                             rise, session_start));
      end
      expect_field(0, 0, RegIrqStatus, 32'h10, 32'h10, "IRQ_STATUS.peer_reset");
      for (int n = 1; n <= 3; n++) sem_expect_state(0, n, "on the survivor after the reset");
      for (int n = 33; n <= 35; n++) sem_expect_state(0, n, "on the reset die");
      expect_field(0, 1, RegSemLabel + 16'(4 * 8), '1, 32'h0, "SEM_LABEL[8] on the reset die");
      sem_expect_pending(0, "after the peer reset");
      if (envs[0].sem_model.pending[0][0] != 64'h6 || envs[0].sem_model.pending[0][2] != 0)
        tb_error("test intends notifications of sems 1 and 2 to die0 d0 only");

      // The survivor lost sem 35 with the reset die
      fault_clear(0);
      sem_step(0, 0, SemRelease, 35, 4'd4, SeenError, "release of a semaphore lost in the reset");
      sem_expect_fault(0, "release after the peer reset");
      fault_clear(0);

      // Normal operation afterwards
      sem_step(0, 1, SemAcquire, 1, 4'd5, SeenGranted, "die1 acquires sem 1 again");
      sem_step(0, 1, SemRelease, 1, 4'd5, SeenOkay, "and releases it");
      sem_step(0, 0, SemRelease, 3, 4'd4, SeenOkay, "die0 releases sem 3");
      sem_step(0, 0, SemAcquire, 35, 4'd4, SeenGranted, "die0 acquires sem 35 again");
      sem_step(0, 0, SemRelease, 35, 4'd4, SeenOkay, "and releases it");
      wait_cycles(400);
      sem_expect_pending(0, "at the end");

      // A link-down timeout ends no session. Semaphore operations wait for
      // the link, and the answer and notification decided as it fell arrive
      // after it comes back.
      begin
        bit [31:0] status_before;
        bit [31:0] status_after;
        cfg_write(2'b01, 2'b11, RegLinkdownTimeout, 32'd3000);
        sem_step(0, 1, SemAcquire, 4, 4'd5, SeenGranted, "die1 holds sem 4 across the timeout");
        sem_step(0, 0, SemAcquire, 36, 4'd4, SeenGranted, "die0 holds sem 36 across the timeout");
        sem_step(0, 1, SemSubscribe, 4, 4'd1, SeenOkay, "die1 d1 subscribes to sem 4");
        sem_step(0, 0, SemSubscribe, 36, 4'd0, SeenOkay, "die0 d0 subscribes to sem 36");
        read_reg(0, 0, RegStatus, status_before);

        // The link falls after the home decided a remote try-acquire and a
        // local release, before their answer and notification can leave
        sem_step(0, 1, SemAcquire, 38, 4'd6, SeenGranted, "die1 holds sem 38");
        sem_step(0, 0, SemSubscribe, 38, 4'd0, SeenOkay, "die0 d0 subscribes to sem 38");
        acq = sem_op(0, 0, SemAcquire, 37, 4'd4, "decided as the link falls");
        acq.not_before = cycle_now + 20;
        acq.force_present = 1'b1;
        tm = sem_timing(0);
        void'(tm.predict(0, 1, 0, 1'b0, acq.not_before, -1, acq_decide));
        rel = sem_op(0, 1, SemRelease, 38, 4'd6, "decided as the link falls");
        rel.not_before = accept_for_arrival(0, 1, 2, 38, 1'b1, acq_decide - 3, cycle_now + 20);
        rel.force_present = 1'b1;
        if (rel.not_before < 0) tb_error("no accept cycle brings the release next to the try-acquire");
        envs[0].push(acq);
        envs[0].push(rel);
        wait_until(acq_decide + 1);
        envs[0].phy_up = 1'b0;
        wait_cycles(4500);
        if (acq.done_cycle >= 0)
          tb_error($sformatf("try-acquire answered %s while the link was down past its timeout",
                             resp_name(acq.resp)));
        envs[0].phy_up = 1'b1;
        wait_link_up(2'b01, "link-down timeout");
        wait_txns('{acq, rel}, 6000, "operations decided as the link fell");
        if (acq.resp != RespOkay || acq.sem.seen != SeenGranted || rel.resp != RespOkay)
          tb_error($sformatf("try-acquire across the outage answered %s, local release %s, expected a grant and OKAY",
                             resp_name(acq.resp), resp_name(rel.resp)));
        tm = sem_timing(0);
        void'(tm.predict(0, 1, 0, 1'b0, acq.accept_cycle, -1, decide));
        if (decide != acq_decide) tb_error("the try-acquire missed its cycle before the link fell");

        sem_expect_state(0, 37, "grant decided before the link-down timeout");
        sem_step(0, 0, SemRelease, 37, 4'd4, SeenOkay, "release of the grant that crossed the outage");
        read_reg(0, 0, RegStatus, status_after);
        if (status_after[15:8] != status_before[15:8])
          tb_error($sformatf("session %0d after the timeout, %0d before, expected it resumed",
                             status_after[15:8], status_before[15:8]));
        sem_expect_state(0, 4, "after a link-down timeout");
        sem_expect_state(0, 36, "after a link-down timeout");
        sem_step(0, 1, SemRelease, 4, 4'd5, SeenOkay, "release of sem 4 kept across the timeout");
        sem_step(0, 0, SemRelease, 36, 4'd4, SeenOkay, "release of sem 36 kept across the timeout");
        wait_cycles(400);
        sem_expect_pending(0, "notifications after the timeout");
        if (envs[0].sem_model.pending[1][1] != 64'h10 || !envs[0].sem_model.pending[0][0][36] ||
            !envs[0].sem_model.pending[0][0][38])
          tb_error("test intends notifications of sem 4 to die1 d1, and of sem 36 and sem 38 to die0 d0");
      end
      sem_wait_quiet(2'b01, 20000, "peer reset cases");
    endtask

    function bit owns(string test_name);
      return test_name inside {"sem_basic", "sem_latency", "sem_isolation", "sem_label", "sem_notify",
                               "sem_replay_release", "sem_peer_reset"};
    endfunction

    task run_sem(string test_name);
      case (test_name)
        "sem_basic": test_sem_basic();
        "sem_latency": test_sem_latency();
        "sem_isolation": test_sem_isolation();
        "sem_label": test_sem_label();
        "sem_notify": test_sem_notify();
        "sem_replay_release": test_sem_replay_release();
        "sem_peer_reset": test_sem_peer_reset();
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
      if (alone_checked > 0)
        figures.push_back($sformatf("%0d operations issued alone answered in the cycle of the latency formula",
                                    alone_checked));
    endtask
  endclass

endpackage
