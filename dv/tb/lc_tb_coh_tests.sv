// Top-level coherence tests

package lc_tb_coh_tests_pkg;
  import lc_pkg::*;
  import lc_tb_pkg::*;
  import lc_tb_tests_pkg::*;
  import lc_tb_port_tests_pkg::*;
  import lc_tb_coh_pkg::*;

  localparam bit [15:0] RegCohRecovery = 16'h218;
  localparam bit [15:0] RegRecallStatus = 16'h210;
  localparam int QuietCycles = 600;
  localparam longint StepTimeout = 20000;

  // coh_perf_dirty
  localparam int DirtyWaiting = 6;
  localparam int DirtyVictimFrames = 8;
  localparam longint DirtySettle = 400;
  localparam longint DirtyWindow = 3200;
  localparam longint DirtyFillTimeout = 40000;
  localparam longint DirtyDrainTimeout = 20000;

  class lc_tb_coh_tests extends lc_tb_port_tests;
    int next_index[4][2];
    int crossings;
    int recalls_started;

    function new(int test_seed);
      super.new(test_seed);
    endfunction

    function bit owns_coh(string test_name);
      return test_name.len() > 4 && test_name.substr(0, 3) == "coh_";
    endfunction

    // Setup
    task coh_regions(bit [1:0] systems, bit [1:0] dies = 2'b11);
      for (int d = 0; d < 4; d++) begin
        for (int home = 0; home < 2; home++) begin
          int r;
          bit [15:0] base;
          r = CohRegionFirst + d * 2 + home;
          base = coh_page(d, home, 0);
          cfg_write(systems, dies, RegRegionBase + 16'(16 * r), {16'd0, base});
          cfg_write(systems, dies, RegRegionBase + 16'(16 * r + 4), {16'd0, base + 16'h00FF});
          cfg_write(systems, dies, RegRegionBase + 16'(16 * r + 8),
                    32'h8000_0001 | (32'(home) << 8) | (32'(1 << d) << 4));
        end
      end
    endtask

    // A caller that writes more tables directly leaves the enable to itself,
    // because the enable locks direct writes
    task coh_start(bit [1:0] systems, bit enable = 1'b1);
      bring_up(systems);
      std_tables(systems, 2'b11, 1'b0);
      coh_regions(systems);
      if (enable) home_enable(systems);
      for (int s = 0; s < 2; s++) begin
        if (!systems[s]) continue;
        coh_env(s).on = 1'b1;
        coh_env(s).reseed(seed);
      end
    endtask

    function lc_tb_coh_entry line_of(int sys, int d, int home, int index);
      return coh_env(sys).model.entry(d, home, index);
    endfunction

    function int fresh_index(int d, int home);
      return next_index[d][home]++;
    endfunction

    function lc_tb_coh_entry fresh(int sys, int d, int home);
      return line_of(sys, d, home, fresh_index(d, home));
    endfunction

    function lc_tb_coh_step issue(int sys, int die, int op, lc_tb_coh_entry e, longint when = 0,
                                  bit skip = 1'b0, bit [3:0] pid = 4'hF);
      lc_tb_coh_step s;
      s = new(op, e, when);
      s.pid = pid == 4'hF ? 4'(e.domain) : pid;
      s.skip_if_illegal = skip;
      coh_env(sys).agents[die][e.domain].add(s);
      return s;
    endfunction

    task wait_steps(lc_tb_coh_step list[$], string what, longint timeout = StepTimeout);
      bit all_done;
      longint deadline;
      deadline = cycle_now + timeout;
      do begin
        @(tick);
        all_done = 1'b1;
        foreach (list[i]) if (!list[i].done) all_done = 1'b0;
      end while (!all_done && cycle_now < deadline);
      if (!all_done) begin
        foreach (list[i])
          if (!list[i].done) begin
            tb_error($sformatf("%s: %s never completed (presented in cycle %0d, accepted in %0d)",
                               what, list[i].describe(), list[i].present_cycle,
                               list[i].accept_cycle));
            break;
          end
      end
    endtask

    task run_op(int sys, int die, int op, lc_tb_coh_entry e, output lc_tb_coh_step s,
                input bit [3:0] pid = 4'hF, input longint timeout = StepTimeout);
      s = issue(sys, die, op, e, cycle_now, 1'b0, pid);
      wait_steps('{s}, $sformatf("sys%0d die%0d %s", sys, die, op_name(op)), timeout);
    endtask

    function void expect_grant(lc_tb_coh_step s, bit [1:0] resp, lc_mesi_e state, int has_data,
                               string what);
      if (!s.done || s.skipped) begin
        tb_error($sformatf("%s: %s did not run", what, s.describe()));
        return;
      end
      if (s.resp != resp || s.state != state || (has_data >= 0 && s.has_data != 1'(has_data)))
        tb_error($sformatf("%s: %s answered %s %s data %0d, expected %s %s data %0d", what,
                           s.describe(), resp_name(s.resp), state_name(s.state), s.has_data,
                           resp_name(resp), state_name(state), has_data));
    endfunction

    function void expect_state(int sys, int die, lc_tb_coh_entry e, lc_mesi_e state, string what);
      if (e.state[die] != state)
        tb_error($sformatf("sys%0d %s: die%0d holds %s, expected %s: %s", sys, what, die,
                           state_name(e.state[die]), state_name(state), e.describe()));
    endfunction

    // Wait until every agent is idle and memory has settled, then compare memory
    task coh_quiet(bit [1:0] systems, string what, longint timeout = 200000);
      longint deadline;
      bit busy;
      deadline = cycle_now + timeout;
      do begin
        wait_cycles(16);
        busy = 1'b0;
        for (int s = 0; s < 2; s++) if (systems[s] && !coh_env(s).idle()) busy = 1'b1;
      end while (busy && cycle_now < deadline);
      if (busy) begin
        for (int s = 0; s < 2; s++)
          for (int die = 0; die < 2; die++)
            for (int d = 0; d < 4; d++)
              if (systems[s] && !coh_env(s).agents[die][d].idle())
                tb_error($sformatf("%s: sys%0d die%0d domain %0d still busy after %0d cycles (%0d queued, %0d outstanding, %0d random left)",
                                   what, s, die, d, timeout, coh_env(s).agents[die][d].steps.size(),
                                   coh_env(s).agents[die][d].outstanding.size(),
                                   coh_env(s).agents[die][d].random_left));
        return;
      end
      wait_cycles(QuietCycles);
      for (int s = 0; s < 2; s++) begin
        if (!systems[s]) continue;
        void'(coh_env(s).model.check_memory());
        coh_env(s).model.settled();
      end
    endtask

    // Bring one die's copy of a line to a stable state through requests
    task make_state(int sys, int die, lc_tb_coh_entry e, lc_mesi_e state,
                    longint timeout = StepTimeout);
      lc_tb_coh_step s;
      string what;
      what = $sformatf("sys%0d die%0d set line %06h to %s", sys, die, e.line, state_name(state));
      if (e.state[die] == state) return;
      if (e.state[die] == LC_MESI_M) run_op(sys, die, OpWriteBack, e, s, 4'hF, timeout);
      else if (e.state[die] != LC_MESI_I) run_op(sys, die, OpEvict, e, s, 4'hF, timeout);
      case (state)
        LC_MESI_S: begin
          run_op(sys, die, OpReadShared, e, s, 4'hF, timeout);
          if (e.state[die] != LC_MESI_S) begin
            run_op(sys, 1 - die, e.state[1-die] == LC_MESI_I ? OpReadShared : OpEvict, e, s, 4'hF,
                   timeout);
            if (e.state[1-die] == LC_MESI_I) run_op(sys, 1 - die, OpReadShared, e, s, 4'hF, timeout);
            run_op(sys, 1 - die, OpEvict, e, s, 4'hF, timeout);
          end
        end
        LC_MESI_E: run_op(sys, die, OpReadUnique, e, s, 4'hF, timeout);
        LC_MESI_M: begin
          run_op(sys, die, OpReadUnique, e, s, 4'hF, timeout);
          run_op(sys, die, OpStore, e, s, 4'hF, timeout);
        end
        default: ;
      endcase
      if (e.state[die] != state) tb_error($sformatf("%s: got %s", what, e.describe()));
    endtask

    // Both dies read the line and let it go again, each read checked by the model
    task read_back(int sys, lc_tb_coh_entry e);
      lc_tb_coh_step s;
      for (int die = 0; die < 2; die++) begin
        if (e.state[die] == LC_MESI_I) run_op(sys, die, OpReadShared, e, s);
        if (e.state[die] == LC_MESI_M) run_op(sys, die, OpWriteBack, e, s);
        else if (e.state[die] != LC_MESI_I) run_op(sys, die, OpEvict, e, s);
      end
    endtask

    // Two operations on one line, the second `delta` cycles after the first
    task race(int sys, int die_a, int op_a, int die_b, int op_b, lc_tb_coh_entry e, int delta,
              output lc_tb_coh_step a, output lc_tb_coh_step b);
      longint start;
      start = cycle_now + 8 + (delta < 0 ? -delta : 0);
      a = issue(sys, die_a, op_a, e, start, 1'b1);
      b = issue(sys, die_b, op_b, e, start + delta, 1'b1);
      wait_steps('{a, b}, $sformatf("race %s against %s at %0d", op_name(op_a), op_name(op_b), delta));
      if (!a.skipped && !b.skipped) crossings++;
    endtask

    function void need(bit happened, string what);
      if (!happened) tb_error($sformatf("cover: %s never happened", what));
      else figures.push_back($sformatf("cover: %s", what));
    endfunction

    // Die reset with the tables written again
    task reset_die(int sys, int victim, int hold = 40, bit read_only = 1'b0);
      int survivor;
      survivor = 1 - victim;
      envs[sys].mem_range_check[victim] = 1'b0;
      envs[sys].rst_n[victim] = 1'b0;
      envs[sys].init_seen[victim] = 1'b0;
      wait_cycles(hold);
      envs[sys].model.die_reset(victim, cycle_now);
      envs[sys].rst_n[victim] = 1'b1;
      std_tables(2'(1 << sys), 2'(1 << victim), 1'b0);
      coh_regions(2'(1 << sys), 2'(1 << victim));
      if (read_only) read_only_label(2'(1 << sys), 2'(1 << victim));
      home_enable(2'(1 << sys), 2'(1 << victim));
      envs[sys].mem_range_check[victim] = 1'b1;
      wait_link_up(2'(1 << sys), "die reset");
    endtask

    // The survivor gives up its copies of the reset die's lines, without recovery done
    task clean_survivor(int sys, int victim);
      lc_tb_coh_step list[$];
      lc_tb_coh_model m;
      int survivor;
      survivor = 1 - victim;
      m = coh_env(sys).model;
      foreach (m.entries[l]) begin
        lc_tb_coh_entry e;
        e = m.entries[l];
        if (e.home != victim || e.busy[survivor]) continue;
        if (e.state[survivor] == LC_MESI_M) list.push_back(issue(sys, survivor, OpWriteBack, e, 0, 1'b1));
        else if (e.state[survivor] != LC_MESI_I) list.push_back(issue(sys, survivor, OpEvict, e, 0, 1'b1));
      end
      wait_steps(list, "survivor clean-up after the peer reset", 100000);
    endtask

    // The survivor's recovery: clean its copies of the reset die's lines, then recovery done
    task recover(int sys, int victim);
      clean_survivor(sys, victim);
      cfg_write(2'(1 << sys), 2'(1 << (1 - victim)), RegCohRecovery, 32'hF);
    endtask

    function void start_random(int sys, int die, int d, int count, lc_tb_coh_entry pool[$],
                               int gap_min = 0, int gap_max = 20);
      lc_tb_coh_agent a;
      a = coh_env(sys).agents[die][d];
      a.pool = pool;
      a.random_left = count;
      a.gap_min = gap_min;
      a.gap_max = gap_max;
      a.next_random = cycle_now;
    endfunction

    function void coh_figures(int sys);
      lc_tb_coh_model m;
      m = coh_env(sys).model;
      figures.push_back($sformatf(
                        "sys%0d coherence: %0d responses checked, %0d stores, snoops die0 %0d die1 %0d (%0d shared, %0d invalidate), snoops on a pending read-shared %0d, read-unique %0d, clean-unique %0d, write-back %0d, evict %0d",
                        sys, m.grants_checked, m.store_count, m.snoops_seen[0], m.snoops_seen[1],
                        m.snoop_kind[0], m.snoop_kind[1], m.snoop_on_busy[0], m.snoop_on_busy[1],
                        m.snoop_on_busy[2], m.snoop_on_busy[3], m.snoop_on_busy[4]));
    endfunction

    // Responses the port gives itself (local evicts and write-backs) leave in the
    // first response turn of their domain at least four or eight cycles after
    // acceptance, in acceptance order and one per turn
    function void check_port_answers(int die, int offset);
      int checked;
      checked = 0;
      for (int d = 0; d < 4; d++) begin
        lc_tb_coh_step answers[$];
        longint last_turn;
        lc_tb_coh_agent agent;
        agent = coh_env(0).agents[die][d];
        foreach (agent.log[i]) begin
          lc_tb_coh_step s;
          s = agent.log[i];
          if (s.issued && !s.skipped && s.entry.home == die && s.op inside {OpWriteBack, OpEvict})
            answers.push_back(s);
        end
        answers.sort() with (item.accept_cycle);
        last_turn = -1;
        foreach (answers[i]) begin
          longint c;
          int position;
          c = answers[i].accept_cycle + (answers[i].op == OpWriteBack ? 8 : 4);
          if (c <= last_turn) c = last_turn + 1;
          forever begin
            position = int'((c + 80 - offset) % 80);
            if (position % 4 == 0 && envs[0].model.cfg[die].rsp_owner[position/4] == 2'(d)) break;
            c++;
          end
          last_turn = c;
          checked++;
          if (answers[i].done_cycle != c)
            tb_error($sformatf("die%0d d%0d: %s accepted in cycle %0d answered in cycle %0d, expected %0d",
                               die, d, answers[i].describe(), answers[i].accept_cycle,
                               answers[i].done_cycle, c));
        end
      end
      figures.push_back($sformatf("die%0d: %0d port answers of local evicts and write-backs in their turns", die, checked));
    endfunction

    function void check_response_turns();
      int offset;
      offset = -1;
      for (int k = 0; k < 80 && offset < 0; k++)
        if (envs[0].calendar_fits(0, 1'b0, k) && envs[0].calendar_fits(1, 1'b0, (k + PhyDelay) % 80)) offset = k;
      if (offset < 0) begin
        tb_error("coherent responses fit no common response calendar offset");
        return;
      end
      figures.push_back($sformatf("coherent responses follow RSP_CAL at frame offset %0d on die0", offset));
      check_port_answers(0, offset);
      check_port_answers(1, (offset + PhyDelay) % 80);
    endfunction

    // Random traffic must have granted, stored and snooped
    function void need_traffic(int sys, int grants);
      lc_tb_coh_model m;
      m = coh_env(sys).model;
      need(m.granted >= grants, $sformatf("sys%0d: at least %0d read or upgrade grants (%0d)", sys, grants, m.granted));
      need(m.store_count > 0, $sformatf("sys%0d: stores on owned lines", sys));
      need(m.snoop_kind[0] > 0, $sformatf("sys%0d: snoop-shared", sys));
      need(m.snoop_kind[1] > 0, $sformatf("sys%0d: snoop-invalidate", sys));
      need(m.snoops_seen[0] > 0 && m.snoops_seen[1] > 0, $sformatf("sys%0d: snoops on both dies", sys));
    endfunction

    // Random ready stalls of both coherent channels on both dies of system 0
    task stall_start(int salt, output bit [31:0] count_before[2][2]);
      lc_tb_coh_env ce;
      ce = coh_env(0);
      cfg_write(2'b01, 2'b11, RegFaultStatus, 32'h1);
      read_regs(2'b01, 2'b11, RegFaultCount, count_before);
      ce.stall_seed = stream_seed(0, 0, salt);
      ce.long_stall_percent = 8;
      ce.stall_percent = 3;
    endtask

    // Stalls end. FAULT_COUNT must have risen by one for every run of stall
    // cycles that the cluster counted on either channel, and by nothing else.
    task stall_finish(bit [31:0] count_before[2][2]);
      lc_tb_coh_env ce;
      bit [31:0] count_after[2][2];
      ce = coh_env(0);
      ce.stall_percent = 0;
      wait_cycles(8);
      read_regs(2'b01, 2'b11, RegFaultCount, count_after);
      for (int die = 0; die < 2; die++) begin
        int expected;
        expected = ce.stall_runs[die][0] + ce.stall_runs[die][1];
        figures.push_back($sformatf(
                          "die%0d: FAULT_COUNT rose by %0d for %0d response and %0d snoop stall runs",
                          die, count_after[0][die] - count_before[0][die], ce.stall_runs[die][0],
                          ce.stall_runs[die][1]));
        figures.push_back($sformatf(
                          "die%0d: responses held %0d cycles (%0d taken late), snoops held %0d cycles (%0d taken late), %0d and %0d long stalls",
                          die, ce.held_cycles[die][0], ce.taken_late[die][0], ce.held_cycles[die][1],
                          ce.taken_late[die][1], ce.stalls_long[die][0], ce.stalls_long[die][1]));
        if (count_after[0][die] - count_before[0][die] != 32'(expected))
          tb_error($sformatf("die%0d: FAULT_COUNT rose by %0d, expected %0d", die,
                             count_after[0][die] - count_before[0][die], expected));
        need(ce.taken_late[die][0] > 0, $sformatf("die%0d: a coherent response taken after a stall", die));
        need(ce.taken_late[die][1] > 0, $sformatf("die%0d: a snoop taken after a stall", die));
      end
    endtask

    // Directed stalls: the entry logged after a clear names the held response
    // or snoop. A held snoop comes from the local home when the line is homed
    // on the stalling die and from the link otherwise.
    task stall_log_check(int trial);
      lc_tb_coh_env ce;
      lc_tb_coh_entry e;
      lc_tb_coh_step s;
      int die;
      int channel;
      int d;
      int home;
      int held_before;
      longint first;
      longint deadline;
      bit [31:0] status;
      bit [31:0] line;
      bit [31:0] expected;
      ce = coh_env(0);
      die = trial % 2;
      channel = (trial / 2) % 2;
      home = (trial / 4) % 2;
      d = (trial * 3 + 1) % 4;
      e = fresh(0, d, home);
      if (channel == 1) make_state(0, die, e, LC_MESI_M);
      cfg_write(2'b01, 2'(1 << die), RegFaultStatus, 32'h1);
      held_before = ce.held_cycles[die][channel];
      ce.hold_ready[die][channel] = 1'b1;
      s = issue(0, channel == 1 ? 1 - die : die, channel == 1 ? OpReadUnique : OpReadShared, e,
                cycle_now);
      deadline = cycle_now + StepTimeout;
      while (ce.held_cycles[die][channel] == held_before && cycle_now < deadline) @(tick);
      first = cycle_now;
      wait_until(first + 4);
      read_reg(0, die, RegFaultStatus, status);
      read_reg(0, die, RegFaultLine, line);
      wait_cycles(3 * trial);
      ce.hold_ready[die][channel] = 1'b0;
      wait_steps('{s}, $sformatf("trial %0d: %s under a held %s", trial, s.describe(),
                                 channel == 0 ? "response" : "snoop"));
      if (ce.held_cycles[die][channel] == held_before) begin
        tb_error($sformatf("trial %0d: die%0d %s never offered while held", trial, die,
                           channel == 0 ? "response" : "snoop"));
        return;
      end
      expected = fault_word(channel == 0 ? s.pid : 4'd0, d, 6, 1'b0);
      if ((status & 32'h0000_F373) != expected || line[21:0] != e.line)
        tb_error($sformatf(
                 "trial %0d: die%0d held %s logged FAULT_STATUS %08h FAULT_LINE %06h, expected %08h and %06h",
                 trial, die, channel == 0 ? "response" : "snoop", status, line, expected, e.line));
      // The late snoop answer is the one used: the requester gets the dirty line
      if (channel == 1)
        expect_grant(s, RespOkay, home == 1 - die ? LC_MESI_M : LC_MESI_E, 1,
                     $sformatf("trial %0d", trial));
      else expect_grant(s, RespOkay, home == die ? LC_MESI_E : LC_MESI_S, 1, $sformatf("trial %0d", trial));
    endtask

    // Basic requests, local and remote home, with and without a copy on the other die
    task test_basic(int op, bit stall = 1'b0);
      lc_tb_coh_step s;
      lc_tb_coh_entry e;
      bit [31:0] count_before[2][2];
      coh_start(2'b01);
      envs[0].cal_record = 1'b1;
      if (stall) stall_start(60 + op, count_before);
      for (int d = 0; d < 4; d++) begin
        for (int die = 0; die < 2; die++) begin
          for (int home = 0; home < 2; home++) begin
            bit local_home;
            string what;
            local_home = home == die;
            for (int other = 0; other < 4; other++) begin
              lc_mesi_e other_state;
              other_state = lc_mesi_e'(other);
              what = $sformatf("d%0d die%0d %s, home die%0d, other die %s", d, die, op_name(op),
                               home, state_name(other_state));
              e = fresh(0, d, home);
              case (op)
                OpReadShared: begin
                  make_state(0, 1 - die, e, other_state);
                  run_op(0, die, OpReadShared, e, s);
                  if (!local_home || other_state != LC_MESI_I)
                    expect_grant(s, RespOkay, LC_MESI_S, 1, what);
                  else expect_grant(s, RespOkay, LC_MESI_E, 1, what);
                  expect_state(0, 1 - die, e, other_state == LC_MESI_I ? LC_MESI_I : LC_MESI_S, what);
                end
                OpReadUnique: begin
                  make_state(0, 1 - die, e, other_state);
                  run_op(0, die, OpReadUnique, e, s);
                  expect_grant(s, RespOkay,
                               local_home && other_state == LC_MESI_M ? LC_MESI_M : LC_MESI_E, 1,
                               what);
                  expect_state(0, 1 - die, e, LC_MESI_I, what);
                end
                OpCleanUnique: begin
                  if (other_state inside {LC_MESI_E, LC_MESI_M}) continue;
                  make_state(0, die, e, LC_MESI_S);
                  if (other_state == LC_MESI_S) run_op(0, 1 - die, OpReadShared, e, s);
                  run_op(0, die, OpCleanUnique, e, s);
                  expect_grant(s, RespOkay, LC_MESI_E, local_home ? 1 : 0, what);
                  expect_state(0, 1 - die, e, LC_MESI_I, what);
                end
                OpWriteBack: begin
                  if (other != 0) continue;
                  make_state(0, die, e, LC_MESI_M);
                  run_op(0, die, OpWriteBack, e, s);
                  expect_grant(s, RespOkay, LC_MESI_I, 0, what);
                  run_op(0, 1 - die, OpReadShared, e, s);
                  run_op(0, die, OpReadShared, e, s);
                end
                default: begin
                  if (other_state inside {LC_MESI_E, LC_MESI_M}) continue;
                  make_state(0, die, e, other_state == LC_MESI_S ? LC_MESI_S : LC_MESI_E);
                  if (other_state == LC_MESI_S) run_op(0, 1 - die, OpReadShared, e, s);
                  run_op(0, die, OpEvict, e, s);
                  expect_grant(s, RespOkay, LC_MESI_I, 0, what);
                  make_state(0, die, e, LC_MESI_M);
                end
              endcase
            end
          end
        end
      end
      if (stall) begin
        stall_finish(count_before);
        for (int trial = 0; trial < 8; trial++) stall_log_check(trial);
      end
      coh_quiet(2'b01, "basic requests");
      coh_figures(0);
      // Stalls move the port's own answers out of their turns
      if (error_count == 0 && !stall) check_response_turns();
    endtask

    // Sweep of two operations on fresh lines over a range of offsets
    task sweep(int d, int home, int die_a, lc_mesi_e state_a, int op_a, int die_b,
               lc_mesi_e state_b, int op_b, int from, int to, int step_size, string what);
      lc_tb_coh_step a;
      lc_tb_coh_step b;
      lc_tb_coh_entry e;
      for (int delta = from; delta <= to; delta += step_size) begin
        e = fresh(0, d, home);
        make_state(0, die_b, e, state_b);
        make_state(0, die_a, e, state_a);
        race(0, die_a, op_a, die_b, op_b, e, delta, a, b);
        if (op_a == OpStore || op_b == OpStore) ;
        read_back(0, e);
      end
    endtask

    // A home snoop meets the peer's write-back or evict of the line
    task snoop_meets_peer_wb_sweeps(int d);
      sweep(d, 0, 1, LC_MESI_M, OpWriteBack, 0, LC_MESI_I, OpReadUnique, -60, 60, 3,
            "peer write-back against local read-unique");
      sweep(d, 0, 1, LC_MESI_M, OpWriteBack, 0, LC_MESI_I, OpReadShared, -60, 60, 3,
            "peer write-back against local read-shared");
      sweep(d, 0, 1, LC_MESI_E, OpEvict, 0, LC_MESI_I, OpReadUnique, -60, 60, 3,
            "peer evict against local read-unique");
    endtask

    // Domains are time-isolated, so the sweeps of two domains run side by
    // side. The cluster port and its snoop answers still take one domain a
    // cycle, which moves an offset by a cycle at most.
    task test_snoop_meets_peer_wb();
      int prior;
      coh_start(2'b01);
      prior = coh_env(0).model.snoop_on_busy[OpWriteBack];
      fork
        snoop_meets_peer_wb_sweeps(0);
        snoop_meets_peer_wb_sweeps(3);
      join
      coh_quiet(2'b01, "snoop against write-back");
      need(coh_env(0).model.snoop_on_busy[OpWriteBack] > prior, "home snoop reached a line with its write-back outstanding");
      need(coh_env(0).model.snoop_on_busy[OpEvict] > 0, "home snoop reached a line with its evict outstanding");
      coh_figures(0);
    endtask

    task local_wb_vs_peer_snoop_sweeps(int d);
      sweep(d, 0, 0, LC_MESI_M, OpWriteBack, 1, LC_MESI_I, OpReadShared, -40, 60, 2, "local write-back against peer read-shared");
      sweep(d, 1, 1, LC_MESI_M, OpWriteBack, 0, LC_MESI_I, OpReadUnique, -40, 60, 2, "local write-back against peer read-unique");
    endtask

    // Every domain's sweep at once
    task test_local_wb_vs_peer_snoop();
      coh_start(2'b01);
      fork
        local_wb_vs_peer_snoop_sweeps(0);
        local_wb_vs_peer_snoop_sweeps(1);
        local_wb_vs_peer_snoop_sweeps(2);
        local_wb_vs_peer_snoop_sweeps(3);
      join
      coh_quiet(2'b01, "local write-back against peer snoop");
      need(coh_env(0).model.snoop_after_release > 0,
           $sformatf("snoop missing a line within 150 cycles of its write-back (%0d)", coh_env(0).model.snoop_after_release));
      coh_figures(0);
    endtask

    task local_grant_vs_peer_snoop_sweeps(int d);
      sweep(d, 0, 0, LC_MESI_I, OpReadUnique, 1, LC_MESI_I, OpReadUnique, -30, 90, 2, "local and peer read-unique");
      sweep(d, 1, 1, LC_MESI_I, OpReadUnique, 0, LC_MESI_I, OpReadShared, -30, 90, 2, "local read-unique and peer read-shared");
    endtask

    task test_local_grant_vs_peer_snoop();
      coh_start(2'b01);
      fork
        local_grant_vs_peer_snoop_sweeps(0);
        local_grant_vs_peer_snoop_sweeps(2);
      join
      coh_quiet(2'b01, "local grant against peer snoop");
      need(coh_env(0).model.snoop_behind_grant > 0,
           $sformatf("snoop of a line at most 40 cycles after its grant (closest %0d cycles)",
                     coh_env(0).model.grant_to_snoop));
      coh_figures(0);
    endtask

    // Every fourth cycle, as a snoop within 40 cycles of the grant counts
    task snoop_overtakes_response_sweeps(int d);
      sweep(d, 0, 1, LC_MESI_I, OpReadShared, 0, LC_MESI_I, OpReadUnique, 0, 160, 4, "peer read-shared then local read-unique");
      sweep(d, 0, 1, LC_MESI_I, OpReadUnique, 0, LC_MESI_I, OpReadUnique, 0, 160, 4, "peer read-unique then local read-unique");
    endtask

    task test_snoop_overtakes_response();
      coh_start(2'b01);
      fork
        snoop_overtakes_response_sweeps(0);
        snoop_overtakes_response_sweeps(3);
      join
      coh_quiet(2'b01, "snoop behind a response");
      need(coh_env(0).model.snoop_behind_grant > 0,
           $sformatf("snoop of a line at most 40 cycles after its grant (%0d, closest %0d cycles)",
                     coh_env(0).model.snoop_behind_grant, coh_env(0).model.grant_to_snoop));
      coh_figures(0);
    endtask

    task clean_unique_after_copy_lost_sweep(int d);
      lc_tb_coh_step a;
      lc_tb_coh_step b;
      lc_tb_coh_entry e;
      for (int delta = -20; delta <= 120; delta += 2) begin
        e = fresh(0, d, 0);
        make_state(0, 0, e, LC_MESI_S);
        run_op(0, 1, OpReadShared, e, a);
        race(0, 1, OpCleanUnique, 0, OpReadUnique, e, delta, a, b);
        read_back(0, e);
      end
    endtask

    task test_clean_unique_after_copy_lost();
      coh_start(2'b01);
      fork
        begin
          clean_unique_after_copy_lost_sweep(0);
          // Back-invalidations: the peer fills one filter set while holding a clean-unique
          for (int k = 0; k < 8; k++) filter_upgrade_collision(0, 1, 0, k);
        end
        clean_unique_after_copy_lost_sweep(3);
      join
      coh_quiet(2'b01, "clean-unique after the copy was lost");
      need(coh_env(0).model.snoop_on_busy[OpCleanUnique] > 0, "snoop-invalidate of a line with a clean-unique outstanding");
      coh_figures(0);
    endtask

    // Lines of one filter set: line offsets that agree in bits 9:0. Sets 600
    // to 1023 keep clear of the fresh lines, which count up from 0.
    function int set_index(int set, int k);
      return 600 + set % 424 + 1024 * k;
    endfunction

    function lc_tb_coh_entry set_line(int sys, int d, int home, int set, int k);
      return line_of(sys, d, home, set_index(set, k));
    endfunction

    // The peer holds S of a set's first line, starts a clean-unique on it, and
    // at once fills the set with read-shared of the set's other lines
    task filter_upgrade_collision(int d, int peer, int home, int set);
      lc_tb_coh_step list[$];
      lc_tb_coh_step s;
      lc_tb_coh_entry first;
      first = set_line(0, d, home, set, 0);
      make_state(0, peer, first, LC_MESI_S);
      for (int k = 1; k < 16; k++) begin
        lc_tb_coh_entry e;
        e = set_line(0, d, home, set, k);
        if (e.state[peer] != LC_MESI_I) continue;
        list.push_back(issue(0, peer, OpReadShared, e, cycle_now + 1 + k, 1'b1));
        if (k == 1 + set % 8) list.push_back(issue(0, peer, OpCleanUnique, first, cycle_now + 1 + k, 1'b1));
      end
      wait_steps(list, "filter set fill against a clean-unique");
      read_back(0, first);
    endtask

    task test_filter_evict_vs_upgrade();
      coh_start(2'b01);
      for (int d = 0; d < 4; d++)
        for (int set = 0; set < 6; set++) filter_upgrade_collision(d, 1, 0, set + 16 * d);
      for (int set = 0; set < 6; set++) filter_upgrade_collision(0, 0, 1, 200 + set);
      coh_quiet(2'b01, "filter eviction against a pending upgrade");
      need(coh_env(0).model.snoop_on_busy[OpCleanUnique] > 0,
           "back-invalidation of a line with a clean-unique outstanding");
      coh_figures(0);
    endtask

    task test_victim_busy();
      lc_tb_coh_step list[$];
      coh_start(2'b01);
      for (int set = 0; set < 24; set++) begin
        list.delete();
        for (int k = 0; k < 16; k++) begin
          lc_tb_coh_entry e;
          e = set_line(0, set % 4, 0, 300 + set, k);
          list.push_back(issue(0, 1, OpReadShared, e, cycle_now + 2 * k, 1'b1));
          // The home's own cluster keeps the early lines busy while the set fills
          if (k < 6) list.push_back(issue(0, 0, OpReadUnique, e, cycle_now + 2 * k + 40 + set, 1'b1));
        end
        wait_steps(list, "victim with an open transaction");
      end
      coh_quiet(2'b01, "busy victims");
      need(coh_env(0).model.snoops_seen[1] > 0, "back-invalidation of the peer's lines");
      coh_figures(0);
    endtask

    task test_filter_back_to_back();
      lc_tb_coh_entry pool[$];
      coh_start(2'b01);
      for (int d = 0; d < 4; d++) begin
        pool.delete();
        for (int k = 0; k < 6; k++) begin
          pool.push_back(set_line(0, d, 0, 500 + d, k));
          pool.push_back(set_line(0, d, 1, 500 + d, k));
        end
        for (int die = 0; die < 2; die++) start_random(0, die, d, 300, pool, 0, 2);
      end
      coh_quiet(2'b01, "back-to-back operations on one filter set");
      need_traffic(0, 500);
      coh_figures(0);
    endtask

    task test_shared_snoop_meets_evict(bit then_clean_unique);
      lc_tb_coh_step a;
      lc_tb_coh_step b;
      lc_tb_coh_step s;
      lc_tb_coh_entry e;
      coh_start(2'b01);
      for (int d = 0; d < 4; d += 3) begin
        for (int delta = -40; delta <= 60; delta += 2) begin
          e = fresh(0, d, 0);
          make_state(0, 1, e, LC_MESI_E);
          race(0, 1, OpEvict, 0, OpReadShared, e, delta, a, b);
          if (then_clean_unique) begin
            if (e.state[0] == LC_MESI_S) run_op(0, 0, OpCleanUnique, e, s);
            if (e.state[0] == LC_MESI_S) tb_error("clean-unique left the line in S");
          end else begin
            if (e.state[1] == LC_MESI_I) run_op(0, 1, OpReadShared, e, s);
            if (s.resp == RespOkay && s.state != LC_MESI_S)
              tb_error($sformatf("peer read-shared after the crossing granted %s", state_name(s.state)));
          end
          read_back(0, e);
        end
      end
      coh_quiet(2'b01, "snoop-shared against evict");
      need(coh_env(0).model.snoop_on_busy[OpEvict] > 0, "snoop-shared of a line with an evict outstanding");
      coh_figures(0);
    endtask

    // Two more dirty peer lines than answer buffers, read-shared locally within
    // a few home turns, long before the first answer written can return
    task test_answer_buffers_full();
      localparam int Lines = AnswerBuffers + 2;
      lc_tb_coh_entry e[Lines];
      lc_tb_coh_step list[$];
      int downgraded;
      int invalidated;
      coh_start(2'b01);
      invalidated = 0;
      for (int d = 0; d < 4; d++) begin
        for (int k = 0; k < Lines; k++) begin
          e[k] = fresh(0, d, 0);
          make_state(0, 1, e[k], LC_MESI_M);
        end
        list.delete();
        for (int k = 0; k < Lines; k++) list.push_back(issue(0, 0, OpReadShared, e[k], cycle_now + 1));
        wait_steps(list, "local read-shared of dirty peer lines");
        downgraded = 0;
        for (int k = 0; k < Lines; k++) begin
          if (e[k].state[1] == LC_MESI_S) downgraded++;
          else invalidated++;
          if (list[k].state == LC_MESI_S && e[k].state[1] != LC_MESI_S)
            tb_error($sformatf("d%0d line %0d: granted S after the peer was invalidated", d, k));
          if (list[k].state == LC_MESI_M && e[k].state[1] != LC_MESI_I)
            tb_error($sformatf("d%0d line %0d: granted M while the peer keeps a copy", d, k));
        end
        if (downgraded > AnswerBuffers || downgraded == 0)
          tb_error($sformatf("d%0d: %0d peer copies downgraded by snoop-shared at once, %0d answer buffers",
                             d, downgraded, AnswerBuffers));
        figures.push_back($sformatf("d%0d: %0d of %0d dirty peer lines downgraded, the rest invalidated", d,
                                    downgraded, Lines));
        for (int k = 0; k < Lines; k++) read_back(0, e[k]);
      end
      need(invalidated > 0, "snoop-invalidate for a local read-shared with every answer buffer taken");
      coh_quiet(2'b01, "answer buffers full");
      coh_figures(0);
    endtask

    task test_shared_answer_write_after_delivery();
      lc_tb_coh_step s;
      lc_tb_coh_step list[$];
      lc_tb_coh_entry e;
      coh_start(2'b01);
      for (int d = 0; d < 4; d++) begin
        for (int gap = 0; gap < 160; gap += 8) begin
          e = fresh(0, d, 0);
          make_state(0, 1, e, LC_MESI_M);
          run_op(0, 0, OpReadShared, e, s);
          expect_grant(s, RespOkay, LC_MESI_S, 1, "local read-shared of a dirty peer line");
          list.delete();
          list.push_back(issue(0, 0, OpEvict, e, cycle_now, 1'b1));
          list.push_back(issue(0, 1, OpEvict, e, cycle_now + gap / 2, 1'b1));
          list.push_back(issue(0, 0, OpReadShared, e, cycle_now + gap, 1'b1));
          wait_steps(list, "read again after the shared answer");
          read_back(0, e);
        end
      end
      coh_quiet(2'b01, "shared answer write after delivery");
      coh_figures(0);
    endtask

    task test_wb_tracker_reuse();
      lc_tb_coh_entry pool[$];
      coh_start(2'b01);
      for (int d = 0; d < 4; d++) begin
        pool.delete();
        for (int k = 0; k < 8; k++) pool.push_back(fresh(0, d, 0));
        coh_env(0).agents[1][d].weight = '{10, 40, 10, 40, 10};
        coh_env(0).agents[1][d].store_percent = 90;
        start_random(0, 1, d, 400, pool, 0, 1);
      end
      coh_quiet(2'b01, "write-back tracker reuse");
      need(coh_env(0).model.store_count > 100, "stores and write-backs");
      coh_figures(0);
    endtask

    task test_snoop_answer_replay_full();
      lc_tb_coh_entry owned[8];
      lc_tb_coh_step list[$];
      coh_start(2'b01);
      for (int d = 0; d < 4; d++) begin
        for (int k = 0; k < 8; k++) begin
          owned[k] = fresh(0, d, 0);
          make_state(0, 1, owned[k], LC_MESI_M);
        end
        list.delete();
        // Peer requests fill the domain's stream, home snoops follow at once
        for (int k = 0; k < 40; k++) list.push_back(issue(0, 1, OpReadShared, fresh(0, d, 0), cycle_now));
        for (int k = 0; k < 8; k++) list.push_back(issue(0, 0, OpReadUnique, owned[k], cycle_now + 2 * k));
        wait_steps(list, "snoop answers behind a full stream", 60000);
        for (int k = 0; k < 8; k++) expect_grant(list[40+k], RespOkay, LC_MESI_M, 1, "local read-unique of a dirty peer line");
      end
      coh_quiet(2'b01, "snoop answers with the stream full");
      coh_figures(0);
    endtask

    // A CRC error in a slot that carries a snoop answer
    task test_corrupt_snoop_answer();
      lc_tb_coh_step s;
      lc_tb_coh_entry e;
      int hits;
      coh_start(2'b01);
      hits = 0;
      for (int d = 0; d < 4; d++) begin
        for (int trial = 0; trial < 6; trial++) begin
          lc_tb_err_cmd cmd;
          e = fresh(0, d, 0);
          make_state(0, 1, e, trial % 2 ? LC_MESI_M : LC_MESI_E);
          cmd = new();
          cmd.dir = 1;
          cmd.slot = -1;
          cmd.domain = d;
          cmd.beat = trial % 5;
          cmd.bit_index = 7 + 13 * trial;
          cmd.nonnull = 1'b1;
          cmd.match_opcode = trial % 2 ? OpSnpRspDat : OpSnpRsp;
          cmd.at_cycle = -1;
          cmd.not_before = cycle_now;
          envs[0].err_q.push_back(cmd);
          run_op(0, 0, trial % 3 == 2 ? OpReadShared : OpReadUnique, e, s);
          if (cmd.done) hits++;
          cmd.done = 1'b1;
          read_back(0, e);
        end
      end
      coh_quiet(2'b01, "corrupted snoop answers");
      need(hits > 0, $sformatf("CRC error in a slot carrying a snoop answer (%0d of 24)", hits));
      coh_figures(0);
    endtask

    // A tag write during a tag recall is refused, so wait for RECALL_STATUS.tag to clear
    task wait_recall_idle(int sys, int home);
      bit [31:0] status;
      longint deadline;
      deadline = cycle_now + 40000;
      do read_reg(sys, home, RegRecallStatus, status); while (status[0] && cycle_now < deadline);
      if (status[0]) tb_error($sformatf("sys%0d die%0d: RECALL_STATUS.tag still set after 40000 cycles", sys, home));
    endtask

    // Page tag writes while coherent accesses to the page are in flight
    task set_page_tag(int sys, int home, bit [15:0] page, bit [7:0] tag);
      bit [63:0] data;
      bit [12:0] word;
      bit [31:0] status;
      word = page[15:3];
      wait_recall_idle(sys, home);
      for (int k = 0; k < 8; k++) data[8*k+:8] = envs[sys].model.cfg[home].page_tag({word, 3'(k)});
      data[8*page[2:0]+:8] = tag;
      cfg_write(2'(1 << sys), 2'(1 << home), RegTagIndex, {19'd0, word});
      cfg_write(2'(1 << sys), 2'(1 << home), RegTagDataLo, data[31:0]);
      cfg_write(2'(1 << sys), 2'(1 << home), RegTagDataHi, data[63:32]);
      cfg_write(2'(1 << sys), 2'(1 << home), RegTagCmd, 32'd1);
      read_reg(sys, home, RegRecallStatus, status);
      if (status[0]) recalls_started++;
    endtask

    // Page labels for requesters of label 0: 200 can be read and not written,
    // 202 neither read nor written
    task read_only_label(bit [1:0] systems, bit [1:0] dies = 2'b11);
      cfg_write(systems, dies, RegLabel + 16'd4 * 16'd200, 32'h0000_0001);
      cfg_write(systems, dies, RegLabel + 16'd4 * 16'd202, 32'hFFFF_0001);
    endtask

    task test_tag_change_in_flight(bit recall_wb);
      lc_tb_coh_entry pool[$];
      lc_tb_coh_entry page_lines[$];
      lc_tb_coh_step list[$];
      lc_tb_coh_step s;
      coh_start(2'b01, 1'b0);
      read_only_label(2'b01);
      home_enable(2'b01);
      for (int trial = 0; trial < 8; trial++) begin
        int d;
        int home;
        bit [15:0] page;
        d = trial % 4;
        home = trial / 4;
        page_lines.delete();
        for (int k = 0; k < 8; k++) page_lines.push_back(line_of(0, d, home, 2000 + 64 * trial + k));
        page = page_lines[0].line[21:6];
        list.delete();
        for (int k = 0; k < 8; k++) begin
          make_state(0, k % 2, page_lines[k], k < 4 ? LC_MESI_M : LC_MESI_E);
          if (recall_wb) list.push_back(issue(0, 1 - home, OpReadUnique, line_of(0, d, home, 2000 + 64 * trial + 8 + k), cycle_now + 4 * k));
          else list.push_back(issue(0, (k + 1) % 2, k % 3 == 0 ? OpReadShared : OpReadUnique, page_lines[k], cycle_now + 6 * k));
        end
        wait_cycles(10 + 7 * trial);
        set_page_tag(0, home, page, trial % 2 ? 8'd200 : 8'd202);
        wait_steps(list, "accesses across the tag write");
        // Owners write back under the new tag; a dirty line granted prior the recall must not be lost
        for (int k = 0; k < 16; k++) begin
          lc_tb_coh_entry e;
          e = line_of(0, d, home, 2000 + 64 * trial + k);
          for (int die = 0; die < 2; die++) begin
            if (e.state[die] == LC_MESI_E) run_op(0, die, OpStore, e, s);
            if (e.state[die] == LC_MESI_M) run_op(0, die, OpWriteBack, e, s);
            if (e.state[die] == LC_MESI_S) run_op(0, die, OpEvict, e, s);
          end
        end
        set_page_tag(0, home, page, 8'd0);
        for (int k = 0; k < 16; k++) read_back(0, line_of(0, d, home, 2000 + 64 * trial + k));
      end
      coh_quiet(2'b01, "page tag change in flight");
      need(recalls_started > 0, $sformatf("RECALL_STATUS.tag set after a tag write of a held page (%0d)", recalls_started));
      coh_figures(0);
    endtask

    // Random coherent traffic of every domain on both dies
    task random_traffic(int sys, int count, int lines_per_home, int gap_max);
      lc_tb_coh_entry pool[$];
      for (int d = 0; d < 4; d++) begin
        pool.delete();
        for (int k = 0; k < lines_per_home; k++) begin
          pool.push_back(line_of(sys, d, 0, 4000 + k));
          pool.push_back(line_of(sys, d, 1, 4000 + k));
        end
        for (int die = 0; die < 2; die++) start_random(sys, die, d, count, pool, 0, gap_max);
      end
    endtask

    task test_random(bit errors, bit stall = 1'b0);
      bit [31:0] count_before[2][2];
      coh_start(2'b01);
      envs[0].mem_jitter = 1'b1;
      if (stall) stall_start(70, count_before);
      random_traffic(0, 500, 24, 30);
      if (errors) plan_link_errors(0, 24, cycle_now + 200, 20000);
      coh_quiet(2'b01, "random coherent traffic", 400000);
      need_traffic(0, 1000);
      if (stall) begin
        stall_finish(count_before);
        for (int trial = 0; trial < 8; trial++) stall_log_check(trial);
        coh_quiet(2'b01, "directed stalls");
      end
      if (errors) begin
        int hits = 0;
        int failed = 0;
        bit [31:0] value;
        foreach (envs[0].err_q[i]) if (envs[0].err_q[i].done) hits++;
        for (int die = 0; die < 2; die++)
          for (int d = 0; d < 4; d++) begin
            read_reg(0, die, RegCrcErrors + 16'(4 * d), value);
            failed += int'(value);
          end
        figures.push_back($sformatf("%0d link errors injected, %0d slots failed their CRC", hits, failed));
        need(failed > 0, "slots failing their CRC during coherent traffic");
      end
      coh_figures(0);
    endtask

    task plan_link_errors(int sys, int count, longint from, longint span);
      for (int k = 0; k < count; k++) begin
        lc_tb_err_cmd cmd;
        cmd = new();
        cmd.dir = $urandom_range(0, 1);
        cmd.at_cycle = from + longint'($urandom_range(0, 32'(span)));
        cmd.bit_index = $urandom_range(0, 127);
        envs[sys].err_q.push_back(cmd);
      end
    endtask

    // Die reset in mid-traffic, with requests waiting for the first cycle after it
    task test_random_reset(int victim);
      lc_tb_coh_step first[2];
      lc_tb_coh_entry early[2];
      int survivor;
      survivor = 1 - victim;
      coh_start(2'b01);
      random_traffic(0, 4000, 24, 20);
      wait_cycles(4000);
      for (int d = 0; d < 4; d++) begin
        coh_env(0).agents[victim][d].random_left = 0;
        coh_env(0).agents[survivor][d].random_left = 0;
      end

      // Lines named while the tables are still in force
      early[0] = line_of(0, 1, survivor, 9000);
      early[1] = line_of(0, 1, victim, 9001);

      envs[0].mem_range_check[victim] = 1'b0;
      envs[0].rst_n[victim] = 1'b0;
      envs[0].init_seen[victim] = 1'b0;
      wait_cycles(40);
      envs[0].model.die_reset(victim, cycle_now);
      envs[0].rst_n[victim] = 1'b1;
      // Accesses presented from the first cycle after the reset, under their flags
      first[0] = issue(0, survivor, OpReadUnique, early[0], cycle_now + 1);
      first[1] = issue(0, victim, OpReadShared, early[1], cycle_now + 1);
      std_tables(2'b01, 2'(1 << victim), 1'b0);
      coh_regions(2'b01, 2'(1 << victim));
      home_enable(2'b01, 2'(1 << victim));
      envs[0].mem_range_check[victim] = 1'b1;
      wait_link_up(2'b01, "die reset");
      wait_steps('{first[0], first[1]}, "accesses in the first cycle after the reset", 40000);
      if (first[0].resp != RespOkay)
        tb_error($sformatf("survivor's %s answered %s", first[0].describe(), resp_name(first[0].resp)));
      if (first[1].accept_cycle - envs[0].reset_release[victim] < SweepCycles)
        tb_error($sformatf("request on the reset die accepted %0d cycles after reset, inside the sweep",
                           first[1].accept_cycle - envs[0].reset_release[victim]));
      coh_quiet(2'b01, "requests in flight at the reset");
      recover(0, victim);
      coh_quiet(2'b01, "survivor clean-up");
      random_traffic(0, 300, 24, 20);
      coh_quiet(2'b01, "traffic after the reset", 400000);
      need_traffic(0, 500);
      coh_figures(0);
    endtask

    // Home die reset around a dirty answer: snoop-shared (kept) or snoop-invalidate
    task home_reset_dirty(int op, int reset_after, bit read_in_recovery);
      lc_tb_coh_step s;
      lc_tb_coh_step list[$];
      lc_tb_coh_entry e;
      lc_tb_coh_entry probe;
      e = fresh(0, 1, 0);
      make_state(0, 1, e, LC_MESI_M);
      s = issue(0, 0, op, e, cycle_now + 1);
      wait_cycles(reset_after);
      reset_die(0, 0);
      if (read_in_recovery) begin
        // A local read of the line in recovery, racing the orphaned write-back
        run_op(0, 0, OpReadShared, e, s);
      end
      recover(0, 0);
      coh_quiet(2'b01, "recovery after the home reset");
      read_back(0, e);
    endtask

    task test_home_reset_after_shared_snoop();
      coh_start(2'b01);
      for (int k = 0; k < 6; k++) home_reset_dirty(OpReadShared, 20 + 20 * k, 1'b0);
      coh_quiet(2'b01, "home reset after snoop-shared");
      coh_figures(0);
    endtask

    task test_orphan_meets_clean_answer();
      coh_start(2'b01);
      for (int k = 0; k < 6; k++) home_reset_dirty(OpReadShared, 30 + 16 * k, 1'b1);
      coh_quiet(2'b01, "orphaned write-back against a clean answer");
      coh_figures(0);
    endtask

    task test_home_reset_dirty_answer();
      coh_start(2'b01);
      for (int k = 0; k < 6; k++) home_reset_dirty(OpReadUnique, 24 + 12 * k, 1'b0);
      coh_quiet(2'b01, "home reset with a dirty answer in flight");
      coh_figures(0);
    endtask

    task test_recovery_done_crosses_snoop();
      lc_tb_coh_step s;
      lc_tb_coh_entry e;
      coh_start(2'b01);
      for (int k = 0; k < 6; k++) begin
        e = fresh(0, 1, 0);
        make_state(0, 1, e, LC_MESI_E);
        reset_die(0, 0);
        // The peer gives the line up, then recovery done and the home's read cross
        run_op(0, 1, OpEvict, e, s);
        s = issue(0, 0, OpReadShared, e, cycle_now + 8 * k);
        cfg_write(2'b01, 2'b10, RegCohRecovery, 32'hF);
        wait_steps('{s}, "local read across recovery done");
        expect_grant(s, RespOkay, LC_MESI_E, 1, "local read after the peer gave the line up");
        read_back(0, e);
      end
      coh_quiet(2'b01, "recovery done against a snoop");
      coh_figures(0);
    endtask

    task test_recall_in_recovery();
      lc_tb_coh_step s;
      lc_tb_coh_entry e;
      coh_start(2'b01, 1'b0);
      read_only_label(2'b01);
      home_enable(2'b01);
      for (int k = 0; k < 4; k++) begin
        e = line_of(0, 1, 0, 3000 + 64 * k);
        make_state(0, 1, e, LC_MESI_M);
        reset_die(0, 0, 40, 1'b1);
        // The tag write recalls the page in recovery; the peer's M must reach memory
        set_page_tag(0, 0, e.line[21:6], 8'd200);
        if (e.state[1] == LC_MESI_M) run_op(0, 1, OpWriteBack, e, s);
        recover(0, 0);
        coh_quiet(2'b01, "recall in recovery");
        set_page_tag(0, 0, e.line[21:6], 8'd0);
        read_back(0, e);
      end
      coh_quiet(2'b01, "recall in recovery");
      need(coh_env(0).model.snoops_seen[1] > 0, "recall snoops of the peer in recovery");
      coh_figures(0);
    endtask

    task test_peer_reset_answer_written(bit stale_filter);
      lc_tb_coh_step a;
      lc_tb_coh_step b;
      lc_tb_coh_entry e;
      coh_start(2'b01);
      for (int k = 0; k < 6; k++) begin
        e = fresh(0, 2, 0);
        if (stale_filter) begin
          make_state(0, 1, e, LC_MESI_S);
          a = issue(0, 0, OpReadShared, e, cycle_now + 1);
        end else begin
          make_state(0, 1, e, LC_MESI_M);
          a = issue(0, 1, OpWriteBack, e, cycle_now + 1 + k);
          b = issue(0, 0, OpReadShared, e, cycle_now + 4);
        end
        wait_cycles(2 + 6 * k);
        reset_die(0, 1);
        coh_quiet(2'b01, "local read across the peer reset");
        read_back(0, e);
        make_state(0, 1, e, LC_MESI_M);
        read_back(0, e);
      end
      coh_quiet(2'b01, "peer reset");
      coh_figures(0);
    endtask

    task test_session_timeout_dirty_answer();
      lc_tb_coh_step s;
      lc_tb_coh_entry e;
      coh_start(2'b01);
      cfg_write(2'b01, 2'b11, RegLinkdownTimeout, 32'd3000);
      for (int k = 0; k < 4; k++) begin
        e = fresh(0, 1, 0);
        make_state(0, 1, e, LC_MESI_M);
        s = issue(0, 0, OpReadUnique, e, cycle_now + 1);
        wait_cycles(30 + 10 * k);
        envs[0].phy_up = 1'b0;
        wait_cycles(4000);
        envs[0].phy_up = 1'b1;
        wait_link_up(2'b01, "link timeout");
        wait_steps('{s}, "local read-unique across the timeout", 40000);
        expect_grant(s, RespOkay, LC_MESI_M, 1, "read-unique whose dirty answer crossed a new session");
        read_back(0, e);
      end
      coh_quiet(2'b01, "session timeout");
      coh_figures(0);
    endtask

    // Paired runs: denied against allowed, one request at a time. The
    // requester uses partition 4 (label 5), and system 1 changes only that
    // label, so no page tag write recalls the other die's copy.
    task test_deny_timing();
      bit [31:0] deny_label[3];
      deny_label = '{32'h0000_0001, 32'h0001_0000, 32'h0001_0001};
      // Partitions 12 to 14 of domain 0 name labels 40 to 42, which deny in
      // the second system only. They are written before the enable, which
      // locks direct table writes.
      coh_start(2'b11, 1'b0);
      for (int op = 0; op < 3; op++) begin
        cfg_write(2'b11, 2'b11, RegPartition + 16'(4 * (12 + op)), {1'b1, 21'd0, 2'd0, 8'(40 + op)});
        cfg_write(2'b10, 2'b11, RegLabel + 16'(4 * (40 + op)), deny_label[op]);
      end
      home_enable(2'b11);
      compare_on = 1'b0;
      for (int op = 0; op < 3; op++) begin
        for (int home = 0; home < 2; home++) begin
          for (int die = 0; die < 2; die++) begin
            for (int copy = 0; copy < 2; copy++) begin
              lc_tb_coh_step s[2];
              lc_tb_coh_entry e[2];
              int index;
              int snoops_before;
              lc_mesi_e other_state;
              index = 5000 + 64 * (op * 8 + home * 4 + die * 2 + copy);
              other_state = op == OpCleanUnique ? LC_MESI_S : LC_MESI_M;
              for (int sys = 0; sys < 2; sys++) begin
                e[sys] = line_of(sys, 0, home, index);
                if (op == OpCleanUnique) make_state(sys, die, e[sys], LC_MESI_S);
                if (copy) make_state(sys, 1 - die, e[sys], other_state);
              end
              wait_cycles(40);
              snoops_before = e[1].snoops[1-die];
              for (int sys = 0; sys < 2; sys++)
                s[sys] = issue(sys, die, op, e[sys], cycle_now + 3, 1'b0, 4'(12 + op));
              wait_steps('{s[0], s[1]}, "allowed and denied request");
              if (s[0].resp != RespOkay)
                tb_error($sformatf("allowed %s answered %s", s[0].describe(), resp_name(s[0].resp)));
              if (s[1].resp != RespSlverr || s[1].state != LC_MESI_I || s[1].has_data)
                tb_error($sformatf("denied %s answered %s %s data %0d", s[1].describe(), resp_name(s[1].resp),
                                   state_name(s[1].state), s[1].has_data));
              if (s[0].accept_cycle != s[1].accept_cycle || s[0].done_cycle != s[1].done_cycle)
                tb_error($sformatf("%s home die%0d from die%0d, copy %0d: allowed answered in cycle %0d, denied in %0d (accepted %0d and %0d)",
                                   op_name(op), home, die, copy, s[0].done_cycle, s[1].done_cycle,
                                   s[0].accept_cycle, s[1].accept_cycle));
              if (copy && e[1].state[1-die] != other_state)
                tb_error($sformatf("denied %s changed the other die's copy: %s", s[1].describe(), e[1].describe()));
              if (e[1].snoops[1-die] != snoops_before)
                tb_error($sformatf("denied %s snooped the other die's cluster", s[1].describe()));
              for (int sys = 0; sys < 2; sys++) read_back(sys, e[sys]);
            end
          end
        end
      end
      coh_quiet(2'b11, "denial timing");
      coh_figures(1);
    endtask

    // Paired runs: one domain's traffic identical, the others different
    task test_isolation(int domain);
      lc_tb_gen g;
      bring_up(2'b11);
      std_tables(2'b11, 2'b11, 1'b0);
      coh_regions(2'b11);
      home_enable(2'b11);
      compare_mask = '0;
      compare_mask[0][domain] = 1'b1;
      compare_mask[1][domain] = 1'b1;
      for (int s = 0; s < 2; s++) begin
        envs[s].windowed = 1'b1;
        envs[s].window_len = 72;
        coh_env(s).on = 1'b1;
        coh_env(s).windowed = 1'b1;
        for (int die = 0; die < 2; die++)
          for (int d = 0; d < 4; d++)
            coh_env(s).agents[die][d].rng = new(d == domain ? stream_seed(die, d, perturb && s == 1 ? 99 : 60) :
                                                stream_seed(die, d, 61 + s));
      end
      for (int s = 0; s < 2; s++) begin
        lc_tb_coh_entry pool[$];
        for (int d = 0; d < 4; d++) begin
          pool.delete();
          for (int k = 0; k < 12; k++) begin
            pool.push_back(line_of(s, d, 0, 4000 + k));
            pool.push_back(line_of(s, d, 1, 4000 + k));
          end
          for (int die = 0; die < 2; die++) begin
            start_random(s, die, d, d == domain ? 150 : (s == 0 ? 150 : 40 * ((d + die) % 3)), pool, 0,
                         d == domain ? 40 : (s == 0 ? 10 : 60));
            g = make_gen(s, die, d, d == domain ? stream_seed(die, d, 62) : stream_seed(die, d, 63 + s));
            g.count = d == domain ? 40 : (s == 0 ? 40 : 10);
            g.max_beats = 32;
            g.gap_max = 120;
            g.pool_lines = 128;
            g.start = cycle_now;
            g.run();
          end
        end
      end
      coh_quiet(2'b11, "coherent isolation traffic", 400000);
      wait_idle(2'b11, 100000, "non-coherent isolation traffic");
      need_traffic(1, 100);
      coh_figures(0);
      coh_figures(1);
    endtask

    // Slot counts of one direction of a domain, as printed by the throughput tests
    function string tally_text(int count[TallyKinds]);
      return $sformatf("%0d null, %0d data with a rider (%0d snoops), %0d data alone, %0d header (%0d packets, %0d with one, %0d with a snoop, %0d snoops, %0d led by a snoop after data alone)",
                       count[TallyNull], count[TallyDataRider], count[TallySnoopRider],
                       count[TallyDataAlone], count[TallyHeader], count[TallyHeaderPackets],
                       count[TallyHeaderSingle], count[TallyHeaderSnoop], count[TallySnoopHeader],
                       count[TallyAloneThenSnoop]);
    endfunction

    // Ways of a home's filter that a domain owns
    function int home_ways_of(int d, int home = 1);
      bit [31:0] ways;
      int count;
      ways = envs[0].model.cfg[home].rw_value[RegSfWays];
      count = 0;
      for (int w = 0; w < 16; w++) if (ways[2*w+:2] == 2'(d)) count++;
      return count;
    endfunction

    // Sustained read-shared of lines homed on the peer. Lines in distinct sets
    // first, for comparison, then lines of sets whose ways of the domain were
    // filled beforehand, so that every grant back-invalidates one of the
    // domain's own lines; only the second run has a target.
    task test_perf_throughput();
      localparam longint Warmup = 1600;
      localparam longint Window = 4800;
      string evict_name[2];
      evict_name[0] = "no evictions";
      evict_name[1] = "with filter evictions";
      keep_going = 1'b1;
      coh_start(2'b01);
      for (int d = 0; d < 4; d++) begin
        for (int evict = 0; evict < 2; evict++) begin
          lc_tb_coh_agent a;
          int slots;
          int lines;
          longint t0;
          real rate;
          real target;
          int snoops_before;
          int ways;
          int per_set;
          int reads;
          int issued;
          int tally_start[2][4][TallyKinds];
          a = coh_env(0).agents[0][d];
          slots = envs[0].model.cfg[0].slots_of(d);
          ways = home_ways_of(d);
          per_set = 16 - ways;
          reads = slots * 100 + 64;
          if (evict) begin
            for (int set = 0; set < (reads + per_set - 1) / per_set; set++)
              for (int tag = 0; tag < ways; tag++)
                void'(issue(0, 0, OpReadShared, line_of(0, d, 1, tag * 1024 + 900 + set), cycle_now));
            coh_quiet(2'b01, "throughput fill");
          end
          a.log.delete();
          snoops_before = coh_env(0).model.snoops_seen[0];
          t0 = cycle_now + Warmup;
          for (int k = 0; k < reads; k++)
            void'(issue(0, 0, OpReadShared,
                        line_of(0, d, 1, evict ? (ways + k % per_set) * 1024 + 900 + k / per_set :
                                                 2048 + k), cycle_now));
          wait_until(t0);
          tally_start = envs[0].slot_tally;
          wait_until(t0 + Window);
          lines = 0;
          foreach (a.log[i])
            if (a.log[i].op == OpReadShared && a.log[i].done_cycle >= t0 && a.log[i].done_cycle < t0 + Window)
              lines++;
          for (int dir = 0; dir < 2; dir++) begin
            int count[TallyKinds];
            foreach (count[k]) count[k] = envs[0].slot_tally[dir][d][k] - tally_start[dir][d][k];
            tb_info($sformatf("domain %0d %s, die%0d sends: %s", d, evict_name[evict], dir,
                              tally_text(count)));
          end
          rate = real'(lines) / real'(Window);
          target = 0.95 * real'(slots) / 80.0;
          figures.push_back($sformatf("domain %0d coherent read-shared from the peer, %s: %0.4f lines per cycle, %0.0f%% of k/80 (%0d slots), %0d back-invalidations",
                                      d, evict_name[evict], rate,
                                      100.0 * rate * 80.0 / real'(slots), slots,
                                      coh_env(0).model.snoops_seen[0] - snoops_before));
          tb_info(figures[$]);
          if (evict && rate < target)
            tb_error($sformatf("domain %0d coherent read-shared: %0.4f lines per cycle, below %0.4f", d, rate, target));
          if (evict && coh_env(0).model.snoops_seen[0] == snoops_before)
            tb_error($sformatf("domain %0d: no filter eviction during the throughput run", d));
          a.steps.delete();
          coh_quiet(2'b01, "throughput drain");
          issued = 0;
          foreach (a.log[i]) if (a.log[i].op == OpReadShared) issued++;
          if (evict && coh_env(0).model.snoops_seen[0] - snoops_before != issued)
            tb_error($sformatf("domain %0d: %0d back-invalidations for %0d reads", d,
                               coh_env(0).model.snoops_seen[0] - snoops_before, issued));
        end
      end
      coh_figures(0);
    endtask

    // Dirty back-invalidation throughput, per domain
    int dirty_sets[4];
    int dirty_issued[4];
    longint dirty_from[4];
    int dirty_tally[4][2][TallyKinds];

    function int gcd(int a, int b);
      while (b != 0) begin
        int r;
        r = a % b;
        a = b;
        b = r;
      end
      return a;
    endfunction

    function string packet_name(bit [4:0] opcode);
      case (opcode)
        OpRdUnique: return "RD_UNIQUE";
        OpSnpInv: return "SNP_INV";
        OpSnpRsp: return "SNP_RSP";
        OpSnpRspDat: return "SNP_RSP_DAT";
        OpCohRsp: return "COH_RSP";
        OpCohRspDat: return "COH_RSP_DAT";
        OpCohDone: return "COH_DONE";
        OpAnswerTaken: return "ANSWER_TAKEN";
        default: return $sformatf("opcode %0d", opcode);
      endcase
    endfunction

    function bit step_queued(lc_tb_coh_agent a, lc_tb_coh_entry e);
      foreach (a.steps[i]) if (a.steps[i].entry == e) return 1'b1;
      return 1'b0;
    endfunction

    // The die that does not home domain d keeps DirtyWaiting read-uniques
    // waiting at its port, taking the sets in turn and in each set the next
    // line it does not hold. We keep the number of sets coprime with the
    // domain's ways, because the victim pointer is per domain and not per
    // set. Each set then loses its lines oldest first, and every victim was
    // read about DirtyVictimFrames frames earlier.
    task dirty_stream(int d);
      lc_tb_coh_agent a;
      lc_tb_coh_step fill[$];
      int home;
      int die;
      int ways;
      int slots;
      int sets;
      int set;
      int cursor[];
      bit measuring;
      longint start;
      int tally_start[2][4][TallyKinds];

      home = d % 2;
      die = 1 - home;
      a = coh_env(0).agents[die][d];
      a.store_on_grant = 1'b1;
      ways = home_ways_of(d, home);
      slots = envs[0].model.cfg[home].slots_of(d);
      sets = (DirtyVictimFrames * slots + ways - 1) / ways;
      while (gcd(sets, ways) != 1) sets++;
      dirty_sets[d] = sets;
      cursor = new[sets];
      foreach (cursor[i]) cursor[i] = 0;
      set = 0;
      measuring = 1'b0;
      dirty_from[d] = -1;
      start = cycle_now;

      while (dirty_from[d] < 0 || cycle_now < dirty_from[d] + DirtyWindow) begin
        if (dirty_from[d] < 0 && cycle_now > start + DirtyFillTimeout) begin
          tb_error($sformatf("domain %0d: the %0d fill reads did not complete within %0d cycles", d,
                             sets * ways, DirtyFillTimeout));
          return;
        end

        for (int tries = 0; tries < sets && a.steps.size() < DirtyWaiting; tries++) begin
          lc_tb_coh_entry e;
          lc_tb_coh_step s;
          e = null;
          for (int k = 0; k < 16 && e == null; k++) begin
            lc_tb_coh_entry c;
            c = set_line(0, d, home, set, cursor[set]);
            cursor[set] = (cursor[set] + 1) % 16;
            if (c.state[die] == LC_MESI_I && !c.busy[die] && !step_queued(a, c)) e = c;
          end
          if (e != null) begin
            s = issue(0, die, OpReadUnique, e, cycle_now);
            if (dirty_issued[d] < sets * ways) fill.push_back(s);
            dirty_issued[d]++;
          end
          set = (set + 1) % sets;
        end

        // The ways are full once every fill read has its grant
        if (dirty_from[d] < 0 && fill.size() == sets * ways) begin
          longint full;
          full = 0;
          foreach (fill[i]) begin
            if (!fill[i].done) begin
              full = -1;
              break;
            end
            if (fill[i].done_cycle > full) full = fill[i].done_cycle;
          end
          if (full >= 0) dirty_from[d] = full + DirtySettle;
        end
        if (!measuring && dirty_from[d] >= 0 && cycle_now >= dirty_from[d]) begin
          tally_start = envs[0].slot_tally;
          measuring = 1'b1;
        end
        @(tick);
      end

      for (int dir = 0; dir < 2; dir++)
        foreach (dirty_tally[d][dir][k])
          dirty_tally[d][dir][k] = envs[0].slot_tally[dir][d][k] - tally_start[dir][d][k];
    endtask

    // Packets of a domain in the window per direction, by opcode, and how
    // many of them rode in a data slot
    function void dirty_packets(int d);
      bit data_slot[longint];
      longint from;
      from = dirty_from[d];
      foreach (envs[0].wire_log[i]) begin
        lc_tb_wire_t w;
        w = envs[0].wire_log[i];
        if (data_opcode(w.opcode)) data_slot[w.cycle * 2 + longint'(w.dir)] = 1'b1;
      end
      for (int dir = 0; dir < 2; dir++) begin
        int count[32];
        int riding[32];
        string text;
        count = '{default: 0};
        riding = '{default: 0};
        foreach (envs[0].wire_log[i]) begin
          lc_tb_wire_t w;
          w = envs[0].wire_log[i];
          if (w.dir != dir || w.cycle < from || w.cycle >= from + DirtyWindow) continue;
          if (int'(envs[0].model.cfg[dir].slot_owner[w.slot]) != d) continue;
          count[w.opcode]++;
          if (header_opcode(w.opcode) && data_slot.exists(w.cycle * 2 + longint'(dir))) riding[w.opcode]++;
        end
        text = "";
        for (int op = 1; op < 32; op++)
          if (count[op] > 0)
            text = {text, text == "" ? "" : ", ",
                    $sformatf("%s %0d (%0d riding)", packet_name(5'(op)), count[op], riding[op])};
        tb_info($sformatf("domain %0d dirty back-invalidations, die%0d sends packets: %s", d, dir,
                          text == "" ? "none" : text));
      end
    endfunction

    // A home queues ANSWER_TAKEN only after a frame in which it built no new
    // slot of the domain, so the slot that carries it leaves at least a frame
    // after the domain's previous slot from that die. No slot is sent again
    // in this test, so every logged slot is a new one.
    function void dirty_answer_taken(int d);
      for (int dir = 0; dir < 2; dir++) begin
        longint previous;
        longint current;
        longint first_early;
        int count;
        int early;
        previous = -1;
        current = -1;
        first_early = -1;
        count = 0;
        early = 0;
        foreach (envs[0].wire_log[i]) begin
          lc_tb_wire_t w;
          w = envs[0].wire_log[i];
          if (w.dir != dir || int'(envs[0].model.cfg[dir].slot_owner[w.slot]) != d) continue;
          if (w.cycle != current) begin
            previous = current;
            current = w.cycle;
          end
          if (w.opcode != OpAnswerTaken) continue;
          count++;
          if (previous >= 0 && w.cycle - previous < FrameCycles) begin
            early++;
            if (first_early < 0) first_early = w.cycle;
          end
        end
        if (count > 0)
          figures.push_back($sformatf("domain %0d: die%0d sent %0d ANSWER_TAKEN in the whole run", d, dir, count));
        if (early > 0)
          tb_error($sformatf("domain %0d: die%0d sent %0d ANSWER_TAKEN less than a frame after the domain's previous slot, the first in cycle %0d",
                             d, dir, early, first_early));
      end
    endfunction

    // Lines of the domain's sets that the model has seen
    function void dirty_lines(int d, output lc_tb_coh_entry lines[$]);
      lines.delete();
      for (int set = 0; set < dirty_sets[d]; set++)
        for (int tag = 0; tag < 16; tag++) begin
          lc_tb_coh_entry e;
          e = coh_env(0).model.find(coh_line(d, d % 2, set_index(set, tag)));
          if (e != null) lines.push_back(e);
        end
    endfunction

    // Back-invalidations of the requesting die and those it answered with data
    function void dirty_counts(int d, output int snoops, output int dirty);
      lc_tb_coh_entry lines[$];
      dirty_lines(d, lines);
      snoops = 0;
      dirty = 0;
      foreach (lines[i]) begin
        snoops += lines[i].snoops[1 - d % 2];
        dirty += lines[i].snoops_dirty[1 - d % 2];
      end
    endfunction

    // Domain 3 sends one dirty answer a frame, so its last answers can reach
    // memory long after the quiet period of coh_quiet. We first wait until
    // every read after the fill has had its back-invalidation and memory
    // holds every line that no die holds modified. A timeout is left to the
    // checks that follow.
    task dirty_drain();
      longint deadline;
      bit done;
      deadline = cycle_now + DirtyDrainTimeout;
      do begin
        wait_cycles(16);
        done = coh_env(0).idle();
        for (int d = 0; d < 4 && done; d++) begin
          lc_tb_coh_entry lines[$];
          int snoops;
          int dirty;
          dirty_counts(d, snoops, dirty);
          if (snoops != dirty_issued[d] - dirty_sets[d] * home_ways_of(d, d % 2)) done = 1'b0;
          dirty_lines(d, lines);
          foreach (lines[i])
            if (lines[i].state[0] != LC_MESI_M && lines[i].state[1] != LC_MESI_M &&
                coh_env(0).model.memory_line(d % 2, lines[i].line) != lines[i].data_of(lines[i].latest))
              done = 1'b0;
        end
      end while (!done && cycle_now < deadline);
    endtask

    // Read-uniques of lines homed on the peer through full filter sets,
    // every domain at once, with the victims held modified by the requester.
    // Domains 0 and 2 are homed on die 0, domains 1 and 3 on die 1.
    // The plusarg domains (a hex mask, all four by default) selects the
    // domains that run.
    task test_perf_dirty();
      bit [3:0] run;
      if (!$value$plusargs("domains=%h", run)) run = 4'hf;
      keep_going = 1'b1;
      coh_start(2'b01);
      envs[0].log_wire_all = 1'b1;
      fork
        if (run[0]) dirty_stream(0);
        if (run[1]) dirty_stream(1);
        if (run[2]) dirty_stream(2);
        if (run[3]) dirty_stream(3);
      join
      dirty_drain();
      coh_quiet(2'b01, "dirty throughput drain");

      for (int d = 0; d < 4; d++) begin
        lc_tb_coh_agent a;
        int home;
        int die;
        int slots;
        int ways;
        int fill;
        int lines;
        int answers;
        int snoops;
        int dirty;
        int failed;
        real rate;
        real answer_rate;
        real target;
        if (!run[d]) continue;
        home = d % 2;
        die = 1 - home;
        a = coh_env(0).agents[die][d];
        slots = envs[0].model.cfg[home].slots_of(d);
        ways = home_ways_of(d, home);
        fill = dirty_sets[d] * ways;

        lines = 0;
        failed = 0;
        foreach (a.log[i]) begin
          if (a.log[i].op != OpReadUnique) continue;
          if (a.log[i].resp != RespOkay) failed++;
          if (a.log[i].done_cycle >= dirty_from[d] && a.log[i].done_cycle < dirty_from[d] + DirtyWindow)
            lines++;
        end

        // A home can run ahead of its back-invalidations for a while, so the
        // dirty answers that leave the requester in the window must keep pace
        answers = 0;
        foreach (envs[0].wire_log[i]) begin
          lc_tb_wire_t w;
          w = envs[0].wire_log[i];
          if (w.dir == die && w.opcode == OpSnpRspDat && w.cycle >= dirty_from[d] &&
              w.cycle < dirty_from[d] + DirtyWindow &&
              int'(envs[0].model.cfg[die].slot_owner[w.slot]) == d)
            answers++;
        end

        dirty_counts(d, snoops, dirty);

        for (int dir = 0; dir < 2; dir++)
          tb_info($sformatf("domain %0d dirty back-invalidations, die%0d sends: %s", d, dir,
                            tally_text(dirty_tally[d][dir])));
        dirty_packets(d);

        rate = real'(lines) / real'(DirtyWindow);
        answer_rate = real'(answers) / real'(DirtyWindow);
        target = 0.95 * real'(slots) / 80.0;
        figures.push_back($sformatf("domain %0d coherent read-unique from die%0d with dirty back-invalidations: %0.4f lines per cycle, %0.1f%% of k/80 (%0d slots), dirty answers %0.1f%% of k/80, %0d sets of %0d ways, %0d reads, %0d back-invalidations, %0d answered with data",
                                    d, die, rate, 100.0 * rate * 80.0 / real'(slots), slots,
                                    100.0 * answer_rate * 80.0 / real'(slots), dirty_sets[d], ways,
                                    dirty_issued[d], snoops, dirty));
        tb_info(figures[$]);
        if (rate < target)
          tb_error($sformatf("domain %0d coherent read-unique with dirty back-invalidations: %0.4f lines per cycle, below %0.4f",
                             d, rate, target));
        if (answer_rate < target)
          tb_error($sformatf("domain %0d: %0d dirty answers from die%0d in the window, %0.4f per cycle, below %0.4f",
                             d, answers, die, answer_rate, target));
        // The fill reads take free ways and every later read takes one victim
        if (dirty != dirty_issued[d] - fill || snoops != dirty)
          tb_error($sformatf("domain %0d: %0d reads after a fill of %0d, %0d back-invalidations of die%0d, %0d answered with data",
                             d, dirty_issued[d] - fill, fill, snoops, die, dirty));
        if (failed > 0)
          tb_error($sformatf("domain %0d: %0d read-uniques not answered OKAY", d, failed));
        dirty_answer_taken(d);
      end
      if (coh_env(0).model.errors != 0)
        tb_error($sformatf("%0d data or ownership errors in the coherence model", coh_env(0).model.errors));
      coh_figures(0);
    endtask

    // Domain 0 read latency over every arrival phase
    task test_perf_latency();
      int lat_max[3];
      int lat_min[3];
      string names[3];
      names = '{"remote home, filter miss", "local home, filter miss", "local home, peer holds M"};
      keep_going = 1'b1;
      coh_start(2'b01);
      for (int kind = 0; kind < 3; kind++) begin
        lat_max[kind] = 0;
        lat_min[kind] = 1 << 30;
        for (int phase = 0; phase < 80; phase++) begin
          lc_tb_coh_step s;
          lc_tb_coh_entry e;
          longint when;
          e = fresh(0, 0, kind == 0 ? 1 : 0);
          if (kind == 2) make_state(0, 1, e, LC_MESI_M);
          wait_cycles(40);
          when = cycle_now + 4 + longint'((phase - (envs[0].tx_pos[0] + 4) % 80 + 160) % 80);
          s = issue(0, 0, OpReadShared, e, when);
          wait_steps('{s}, "latency read");
          if (!s.done) break;
          if (s.resp != RespOkay) tb_error($sformatf("latency read %s answered %s", s.describe(), resp_name(s.resp)));
          begin
            int latency;
            latency = int'(s.done_cycle - s.accept_cycle);
            if (latency > lat_max[kind]) lat_max[kind] = latency;
            if (latency < lat_min[kind]) lat_min[kind] = latency;
          end
        end
        figures.push_back($sformatf("domain 0 coherent read-shared from die0, %s: %0d to %0d cycles over 80 phases, spread %0d",
                                    names[kind], lat_min[kind], lat_max[kind], lat_max[kind] - lat_min[kind]));
      end
      coh_quiet(2'b01, "latency reads");
    endtask

    // Test: bring-up, then from each die a non-coherent write and read and a
    // coherent read-shared and write-back to the other die's memory. It is
    // short enough to run on the synthesized netlist.
    task test_netlist_smoke();
      lc_tb_txn list[$];
      lc_tb_coh_step s;
      lc_tb_coh_entry e;
      coh_start(2'b01);
      for (int die = 0; die < 2; die++) begin
        bit [15:0] page;
        string what;
        page = (die == 0 ? PagesHome1 : PagesHome0) + 16'h30;

        // Non-coherent write, then a read of the same line
        for (int write = 1; write >= 0; write--) begin
          list.delete();
          list.push_back(make_txn(0, die, 1'(write), window_addr(0, die, page, 0), 4, 3'd4,
                                  BurstIncr, 4'd0));
          foreach (list[i]) envs[0].push(list[i]);
          wait_txns(list, 20000, $sformatf("die%0d non-coherent %s", die, write ? "write" : "read"));
          foreach (list[i])
            if (list[i].resp != RespOkay)
              tb_error($sformatf("%s answered %s", list[i].describe(), resp_name(list[i].resp)));
        end

        // Coherent read-shared of a line homed on the other die, then a
        // write-back of a modified line, read back from both dies
        what = $sformatf("die%0d read-shared from home die%0d", die, 1 - die);
        e = fresh(0, 0, 1 - die);
        run_op(0, die, OpReadShared, e, s);
        expect_grant(s, RespOkay, LC_MESI_S, 1, what);
        expect_state(0, 1 - die, e, LC_MESI_I, what);
        what = $sformatf("die%0d write-back to home die%0d", die, 1 - die);
        e = fresh(0, 0, 1 - die);
        make_state(0, die, e, LC_MESI_M);
        run_op(0, die, OpWriteBack, e, s);
        expect_grant(s, RespOkay, LC_MESI_I, 0, what);
        run_op(0, 1 - die, OpReadShared, e, s);
        run_op(0, die, OpReadShared, e, s);
      end
      coh_quiet(2'b01, "netlist smoke");
    endtask

    task run_coh(string test_name);
      case (test_name)
        "coh_netlist_smoke": test_netlist_smoke();
        "coh_basic_read_shared": test_basic(OpReadShared);
        "coh_basic_read_unique": test_basic(OpReadUnique);
        "coh_basic_clean_unique": test_basic(OpCleanUnique);
        "coh_basic_write_back": test_basic(OpWriteBack);
        "coh_basic_evict": test_basic(OpEvict);
        "coh_basic_read_shared_stall": test_basic(OpReadShared, 1'b1);
        "coh_basic_read_unique_stall": test_basic(OpReadUnique, 1'b1);
        "coh_basic_clean_unique_stall": test_basic(OpCleanUnique, 1'b1);
        "coh_basic_write_back_stall": test_basic(OpWriteBack, 1'b1);
        "coh_basic_evict_stall": test_basic(OpEvict, 1'b1);
        "coh_snoop_answer_replay_full": test_snoop_answer_replay_full();
        "coh_recovery_done_crosses_snoop": test_recovery_done_crosses_snoop();
        "coh_home_reset_after_shared_snoop": test_home_reset_after_shared_snoop();
        "coh_orphan_meets_clean_answer": test_orphan_meets_clean_answer();
        "coh_peer_reset_answer_written": test_peer_reset_answer_written(1'b0);
        "coh_peer_reset_stale_filter_write": test_peer_reset_answer_written(1'b1);
        "coh_answer_buffers_full": test_answer_buffers_full();
        "coh_shared_snoop_meets_evict": test_shared_snoop_meets_evict(1'b0);
        "coh_stale_shared_entry_miss": test_shared_snoop_meets_evict(1'b1);
        "coh_recall_in_recovery": test_recall_in_recovery();
        "coh_wb_tracker_reuse": test_wb_tracker_reuse();
        "coh_local_grant_vs_peer_snoop": test_local_grant_vs_peer_snoop();
        "coh_local_wb_vs_peer_snoop": test_local_wb_vs_peer_snoop();
        "coh_snoop_overtakes_response": test_snoop_overtakes_response();
        "coh_clean_unique_after_copy_lost": test_clean_unique_after_copy_lost();
        "coh_snoop_meets_peer_wb": test_snoop_meets_peer_wb();
        "coh_recall_read_unique_wb": test_tag_change_in_flight(1'b1);
        "coh_home_reset_dirty_answer": test_home_reset_dirty_answer();
        "coh_shared_answer_write_after_delivery": test_shared_answer_write_after_delivery();
        "coh_filter_back_to_back": test_filter_back_to_back();
        "coh_victim_busy": test_victim_busy();
        "coh_session_timeout_dirty_answer": test_session_timeout_dirty_answer();
        "coh_corrupt_snoop_answer": test_corrupt_snoop_answer();
        "coh_filter_evict_vs_upgrade": test_filter_evict_vs_upgrade();
        "coh_tag_change_in_flight": test_tag_change_in_flight(1'b0);
        "coh_random": test_random(1'b0);
        "coh_random_errors": test_random(1'b1);
        "coh_random_stall": test_random(1'b0, 1'b1);
        "coh_reset_die0": test_random_reset(0);
        "coh_reset_die1": test_random_reset(1);
        "coh_isolation_d0": test_isolation(0);
        "coh_isolation_d1": test_isolation(1);
        "coh_isolation_d2": test_isolation(2);
        "coh_isolation_d3": test_isolation(3);
        "coh_deny_timing": test_deny_timing();
        "coh_perf_throughput": test_perf_throughput();
        "coh_perf_dirty": test_perf_dirty();
        "coh_perf_latency": test_perf_latency();
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
    endtask
  endclass

endpackage
