// Top-level tests of peer reads retried behind a busy snoop filter victim

package lc_tb_retry_tests_pkg;
  import lc_pkg::*;
  import lc_tb_pkg::*;
  import lc_tb_tests_pkg::*;
  import lc_tb_port_tests_pkg::*;
  import lc_tb_coh_pkg::*;
  import lc_tb_coh_tests_pkg::*;
  import lc_tb_reconf_tests_pkg::*;
  import lc_tb_reconf2_tests_pkg::*;
  import lc_tb_resume_tests_pkg::*;

  localparam bit [31:0] SfWaysDefault = 32'hFEA9_5540;
  localparam bit [39:0] HomeCalDefault = 40'h85_6178_5617;
  localparam int FilterSets = 1024;
  localparam int TurnCycles = 4;
  localparam int SetLines = 16;
  localparam int IdleTrials = 4;
  localparam int ReadTrials = 8;
  localparam int ReadSet = 40;
  localparam int DirtySet = 41;
  localparam int WriteBackSet = 42;
  localparam longint TrialTimeout = 6000;
  localparam longint VictimWait = 1000;
  localparam int PairsPerDomain = 16;
  localparam int LocalReach = 12;
  localparam int SessionSet = 60;
  localparam int SessionTrials = 1;
  localparam int ResetLow = 40;
  localparam int FrameCycles = 80;
  localparam int CancelsSeen = 3;
  localparam longint CancelWait = 2000;
  localparam int ClearTraffic = 1000;
  localparam longint ClearTrafficCycles = 2000;
  localparam longint ClearArrival = 4 * FrameCycles;
  localparam int ClearRounds = 3;
  localparam int LocalMargin = 64;

  // Two local writes of a line and a remote write of it in flight together
  typedef struct {
    lc_tb_txn  first_local;
    lc_tb_txn  second_local;
    lc_tb_txn  remote;
    lc_tb_txn  reads[2];
    longint    delivery;
    int        gap;
    bit [47:0] mem_addr;
  } write_trio_t;

  typedef enum int {
    BusyLocalRead,
    BusyHeldResponse,
    BusyDirtyRead,
    BusyWriteBack
  } busy_e;

  // Memory reads of system 0 by line, counted from the port trace
  int mem_reads[2][bit [47:0]];

  function automatic void note_mem_read(int die, bit [47:0] addr);
    bit [47:0] line;
    line = {addr[47:6], 6'd0};
    if (mem_reads[die].exists(line)) mem_reads[die][line]++;
    else mem_reads[die][line] = 1;
  endfunction

  function automatic int mem_reads_of(int die, bit [47:0] addr);
    bit [47:0] line;
    line = {addr[47:6], 6'd0};
    return mem_reads[die].exists(line) ? mem_reads[die][line] : 0;
  endfunction

  // New session at die 0's home of system 0, with the peer reads then
  // waiting in a retry queue
  typedef struct {
    longint cycle;
    bit     fresh;
    int     waiting;
    bit     cancel;
  } session_meet_t;

  // Snoop filter cancels and session starts of die 0's home, from the probe in tb_top
  bit home_probe_on;
  longint cancel_log[4][$];
  longint retry_waiting[4][int];
  session_meet_t session_log[$];

  // A started read leaves the retry queue, and a cancel puts it back. A cancel
  // in the cycle of a session start still counts as waiting.
  function automatic void note_home(bit start, int start_domain, int start_source, int start_id, bit cancel,
                                    int cancel_domain, int cancel_source, int cancel_id, bit session,
                                    bit fresh);
    session_meet_t meet;
    if (start && start_source == int'(lc_sf_pkg::LC_SF_SRC_PEER)) retry_waiting[start_domain].delete(start_id);
    if (cancel && cancel_source == int'(lc_sf_pkg::LC_SF_SRC_PEER)) begin
      retry_waiting[cancel_domain][cancel_id] = cycle_now;
      cancel_log[cancel_domain].push_back(cycle_now);
    end
    if (!session) return;
    meet.cycle = cycle_now;
    meet.fresh = fresh;
    meet.cancel = cancel && cancel_source == int'(lc_sf_pkg::LC_SF_SRC_PEER);
    meet.waiting = 0;
    for (int d = 0; d < 4; d++) meet.waiting += retry_waiting[d].num();
    session_log.push_back(meet);
    for (int d = 0; d < 4; d++) retry_waiting[d].delete();
  endfunction

  class lc_tb_retry_tests extends lc_tb_coh_tests;
    lc_tb_rng timing[4];
    int requests;
    int holds;
    int idle_latency_max[4];
    int trials[4];
    int measured[4];
    int held[4];
    int held_twice[4];
    int latency_max[4];
    lc_tb_coh_entry peer_lines[4][$];
    int next_member[4];
    int session_meets;
    int session_exact;

    function new(int test_seed);
      super.new(test_seed);
      for (int d = 0; d < 4; d++) timing[d] = new(mix64(64'(test_seed) * 64'd31 + 64'(d) ^ 64'h5E7));
    endfunction

    function bit owns_retry(string test_name);
      return test_name inside {"coh_peer_read_cancel_retry", "write_order_remote_after_local",
                               "coh_session_meets_retry", "coh_clear_local_reads"};
    endfunction

    function int max_int(int a, int b);
      return a > b ? a : b;
    endfunction

    function int ways_of(int d);
      int ways;
      ways = 0;
      for (int w = 0; w < 16; w++) if (SfWaysDefault[2*w+:2] == 2'(d)) ways++;
      return ways;
    endfunction

    // Longest wait in cycles from one home turn of domain d to its next
    function int turn_gap(int d);
      int gap;
      int last;
      int first;
      gap = 0;
      last = -1;
      first = -1;
      for (int t = 0; t < 20; t++) begin
        if (HomeCalDefault[2*t+:2] != 2'(d)) continue;
        if (first < 0) first = t;
        if (last >= 0) gap = max_int(gap, t - last);
        last = t;
      end
      gap = max_int(gap, first + 20 - last);
      return gap * TurnCycles;
    endfunction

    // Line k of a filter set in domain d's region homed on die 0
    function lc_tb_coh_entry set_member(int d, int set, int k);
      return line_of(0, d, 0, set + FilterSets * k);
    endfunction

    function string kind_name(busy_e kind);
      case (kind)
        BusyLocalRead: return "home read";
        BusyHeldResponse: return "home read, response held";
        BusyDirtyRead: return "home read of dirty peer lines";
        default: return "peer write-back";
      endcase
    endfunction

    function lc_tb_coh_step request(int die, int op, lc_tb_coh_entry e, longint when);
      if (op != OpStore) requests++;
      return issue(0, die, op, e, when);
    endfunction

    // The peer takes every way that domain d owns in the set
    task fill_set(int d, int set, bit dirty);
      lc_tb_coh_step list[$];
      peer_lines[d].delete();
      for (int k = 0; k < ways_of(d); k++) begin
        peer_lines[d].push_back(set_member(d, set, k));
        list.push_back(request(1, dirty ? OpReadUnique : OpReadShared, set_member(d, set, k),
                               cycle_now + 2 * k));
      end
      wait_steps(list, $sformatf("d%0d set %0d fill", d, set), TrialTimeout);

      // Stores go only after the grants, because the cluster model spins on a
      // store at the head of its queue whose line is still busy
      if (dirty) begin
        list.delete();
        for (int k = 0; k < ways_of(d); k++)
          list.push_back(request(1, OpStore, set_member(d, set, k), cycle_now));
        wait_steps(list, $sformatf("d%0d set %0d stores", d, set), TrialTimeout);
      end
      foreach (peer_lines[d][i])
        expect_state(0, 1, peer_lines[d][i], dirty ? LC_MESI_M : LC_MESI_S, "set fill");
      next_member[d] = ways_of(d);
    endtask

    // The peer's read of one more line of a full set must back-invalidate
    // exactly one of the lines it held there. The new line takes its place.
    // The snoop may reach the peer after the grant, so we wait for it.
    task check_victim(int d, lc_tb_coh_entry e, string what);
      int lost;
      longint deadline;
      lc_tb_coh_entry kept[$];
      deadline = cycle_now + VictimWait;
      forever begin
        lost = 0;
        foreach (peer_lines[d][i]) if (peer_lines[d][i].state[1] == LC_MESI_I) lost++;
        if (lost > 0 || cycle_now >= deadline) break;
        @(tick);
      end
      if (lost != 1)
        tb_error($sformatf("%s: the peer lost %0d lines of the full set, expected one victim", what,
                           lost));
      foreach (peer_lines[d][i]) if (peer_lines[d][i].state[1] != LC_MESI_I) kept.push_back(peer_lines[d][i]);
      kept.push_back(e);
      peer_lines[d] = kept;
    endtask

    // A read that is never cancelled reads memory once, and a cancelled one
    // reads it again at each retry
    function void check_memory_reads(lc_tb_coh_entry e, bit may_retry, string what);
      int count;
      count = mem_reads_of(0, coh_env(0).model.mem_addr(0, e.line));
      if (may_retry ? count < 1 : count != 1)
        tb_error($sformatf("%s: %0d memory reads of line %06h, expected %s", what, count, e.line,
                           may_retry ? "one or more" : "one"));
    endfunction

    // The home cluster's responses are held while any trial asks for it
    task hold_responses(longint start, int cycles);
      wait_until(start);
      holds++;
      coh_env(0).hold_ready[0][0] = 1'b1;
      wait_cycles(cycles);
      holds--;
      if (holds == 0) coh_env(0).hold_ready[0][0] = 1'b0;
    endtask

    // Peer read of one more line of the full set while its victim is idle
    task idle_trial(int d, int set, int phase);
      lc_tb_coh_step s;
      lc_tb_coh_entry e;
      string what;
      what = $sformatf("d%0d set %0d idle victim, phase %0d", d, set, phase);
      wait_cycles(phase);
      e = set_member(d, set, next_member[d]++);
      s = request(1, OpReadShared, e, cycle_now);
      wait_steps('{s}, what, TrialTimeout);
      expect_grant(s, RespOkay, LC_MESI_S, 1, what);
      check_victim(d, e, what);
      check_memory_reads(e, 1'b0, what);
      if (s.done) idle_latency_max[d] = max_int(idle_latency_max[d], int'(s.done_cycle - s.accept_cycle));
    endtask

    // Peer read of one more line of the full set while the lines it holds
    // there are busy. The peer read goes `delta` cycles after the first busy
    // request.
    task busy_trial(int d, int set, busy_e kind, int delta, int hold);
      lc_tb_coh_step list[$];
      lc_tb_coh_step evicts[$];
      lc_tb_coh_step read;
      lc_tb_coh_entry e;
      longint start;
      int ways;
      int latency;
      string what;
      ways = ways_of(d);
      what = $sformatf("d%0d set %0d %s, read at %0d", d, set, kind_name(kind), delta);
      e = set_member(d, set, next_member[d]++);
      start = cycle_now + 8 + (delta < 0 ? -delta : 0);

      // One agent presents the peer's write-backs and read, so they go in time order
      if (kind == BusyWriteBack) begin
        bit read_added;
        read_added = 1'b0;
        foreach (peer_lines[d][k]) begin
          if (!read_added && delta < 2 * k) begin
            read = request(1, OpReadShared, e, start + delta);
            read_added = 1'b1;
          end
          list.push_back(request(1, OpWriteBack, peer_lines[d][k], start + 2 * k));
        end
        if (!read_added) read = request(1, OpReadShared, e, start + delta);
      end else begin
        foreach (peer_lines[d][k]) list.push_back(request(0, OpReadShared, peer_lines[d][k], start + k));
        read = request(1, OpReadShared, e, start + delta);
      end
      list.push_back(read);

      // The home keeps a local read's entry open until its response is delivered
      if (kind == BusyHeldResponse)
        fork
          hold_responses(start, hold);
        join_none

      wait_steps(list, what, TrialTimeout);
      expect_grant(read, RespOkay, LC_MESI_S, 1, what);
      check_memory_reads(e, 1'b1, what);
      if (kind == BusyWriteBack)
        for (int k = 0; k < ways; k++) expect_grant(list[k], RespOkay, LC_MESI_I, 0, what);
      if (kind inside {BusyLocalRead, BusyHeldResponse}) begin
        // A home read that starts after the victim's back-invalidation finds
        // no peer copy of that line and is granted E
        for (int k = 0; k < ways; k++)
          if (list[k].resp != RespOkay || !list[k].has_data ||
              !(list[k].state inside {LC_MESI_S, LC_MESI_E}))
            tb_error($sformatf("%s: home read of line %06h answered %s %s data %0d, expected S or E with data",
                               what, list[k].entry.line, resp_name(list[k].resp),
                               state_name(list[k].state), list[k].has_data));
        check_victim(d, e, what);
      end

      // The home cluster lets its copies go, so the set can take the next trial
      for (int k = 0; k < ways; k++)
        if (list[k].entry.state[0] != LC_MESI_I)
          evicts.push_back(request(0, list[k].entry.state[0] == LC_MESI_M ? OpWriteBack : OpEvict,
                                   list[k].entry, 0));
      wait_steps(evicts, {what, ", home cluster clean-up"}, TrialTimeout);
      if (!read.done) return;

      latency = int'(read.done_cycle - read.accept_cycle);
      trials[kind]++;
      latency_max[kind] = max_int(latency_max[kind], latency);

      // Only a read sent after every home read could start counts, because a
      // read waiting behind them for the read cycle is late without a cancel.
      // A late read still need not have been cancelled: its own snoop of the
      // home cluster can wait behind the held responses as well.
      if (kind inside {BusyLocalRead, BusyHeldResponse} && delta >= ways * turn_gap(d)) begin
        measured[kind]++;
        if (latency > idle_latency_max[d] + turn_gap(d)) held[kind]++;
        if (latency > idle_latency_max[d] + 2 * turn_gap(d)) held_twice[kind]++;
      end
    endtask

    // One set takes the idle and home read trials line after line, and two
    // more sets with dirty peer lines take one trial each
    task domain_trials(int d);
      fill_set(d, ReadSet, 1'b0);
      for (int i = 0; i < IdleTrials; i++)
        idle_trial(d, ReadSet, i * 80 / IdleTrials + int'(timing[d].range(0, 80 / IdleTrials - 1)));
      for (int i = 0; i < ReadTrials && next_member[d] < SetLines; i++)
        busy_trial(d, ReadSet, i % 2 ? BusyHeldResponse : BusyLocalRead,
                   int'(timing[d].range(0, ways_of(d) * turn_gap(d) + 100)) - 16,
                   int'(timing[d].range(200, 500)));
      fill_set(d, DirtySet, 1'b1);
      busy_trial(d, DirtySet, BusyDirtyRead, int'(timing[d].range(0, 100)) - 16, 0);
      fill_set(d, WriteBackSet, 1'b1);
      busy_trial(d, WriteBackSet, BusyWriteBack, int'(timing[d].range(0, 3 * turn_gap(d))) - 8, 0);
    endtask

    // Domains 0, 1 and 2 run side by side. Domain 3 has one link slot per
    // frame and would take longer than the three together.
    task test_peer_read_cancel_retry();
      int grants_before;
      coh_start(2'b01);
      figures.push_back($sformatf("coherent traffic from cycle %0d", cycle_now));
      grants_before = coh_env(0).model.grants_checked;
      requests = 0;
      holds = 0;
      fork
        domain_trials(0);
        domain_trials(1);
        domain_trials(2);
      join

      coh_quiet(2'b01, "peer reads behind busy victims");
      if (coh_env(0).model.grants_checked - grants_before != requests)
        tb_error($sformatf("%0d coherent responses for %0d requests",
                           coh_env(0).model.grants_checked - grants_before, requests));

      figures.push_back($sformatf(
                        "peer read with an idle victim: at most %0d, %0d and %0d cycles in domains 0, 1 and 2",
                        idle_latency_max[0], idle_latency_max[1], idle_latency_max[2]));
      for (int kind = 0; kind < 4; kind++)
        figures.push_back($sformatf("%s: %0d peer reads, at most %0d cycles",
                                    kind_name(busy_e'(kind)), trials[kind], latency_max[kind]));
      for (int kind = 0; kind < 2; kind++)
        figures.push_back($sformatf(
                          "%s: %0d of %0d measured reads later than the idle-victim maximum by more than one home turn gap, %0d by more than two",
                          kind_name(busy_e'(kind)), held[kind], measured[kind], held_twice[kind]));
      need(held[BusyHeldResponse] > 0, "a peer read late while its set's lines were busy");
      need(held_twice[BusyHeldResponse] > 0,
           "a peer read late by two home turn gaps while its set's lines were busy");
      coh_figures(0);
    endtask

    function int cancels_since(int d, longint from);
      int count;
      count = 0;
      foreach (cancel_log[d][i]) if (cancel_log[d][i] >= from) count++;
      return count;
    endfunction

    // Cycles after c, modulo the turn length, in which cancels fell
    function string cancel_offsets(longint c);
      bit [TurnCycles-1:0] seen;
      string list;
      seen = '0;
      for (int d = 0; d < 4; d++)
        foreach (cancel_log[d][i]) seen[((cancel_log[d][i] - c) % TurnCycles + TurnCycles) % TurnCycles] = 1'b1;
      list = "";
      for (int k = 0; k < TurnCycles; k++)
        if (seen[k]) list = {list, list == "" ? "" : " and ", $sformatf("%0d", k)};
      return list;
    endfunction

    function longint magnitude(longint x);
      return x < 0 ? -x : x;
    endfunction

    // Nearest cancel to cycle c, as a signed distance
    function longint cancel_distance(longint c);
      longint best;
      best = longint'(1) << 40;
      for (int d = 0; d < 4; d++)
        foreach (cancel_log[d][i])
          if (magnitude(cancel_log[d][i] - c) < magnitude(best)) best = cancel_log[d][i] - c;
      return best;
    endfunction

    // Cycles of the filter's clearing sweep after a peer reset, one set in
    // each home turn of domain d
    function longint clear_cycles(int d);
      int turns;
      turns = 0;
      for (int t = 0; t < 20; t++) if (HomeCalDefault[2*t+:2] == 2'(d)) turns++;
      return longint'(FilterSets) * FrameCycles / turns;
    endfunction

    // Both dies write and read every line of the set again in the new session.
    // The home refuses the domain's peer requests until its clearing sweep
    // has ended, 40,960 cycles after the session start in domain 3, so die
    // 1's first read gets the rest of the sweep on top of the usual timeout.
    task session_lines(int d, lc_tb_coh_entry extra, longint session);
      lc_tb_coh_entry lines[$];
      longint sweep_end;
      lines = peer_lines[d];
      lines.push_back(extra);
      sweep_end = session + clear_cycles(d);
      foreach (lines[i]) begin
        make_state(0, 1, lines[i], LC_MESI_M,
                   StepTimeout + (sweep_end > cycle_now ? sweep_end - cycle_now : 0));
        read_back(0, lines[i]);
      end
    endtask

    // Die 0's cluster reads every line the peer holds in one set of each
    // domain and its responses are held, so every victim stays busy. The
    // peer's read of one more line of each set is then cancelled turn after
    // turn until die 1 resets at a random frame phase.
    task session_trial(int trial);
      lc_tb_coh_step locals[$];
      lc_tb_coh_entry extra[4];
      session_meet_t meet;
      longint from;
      longint released;
      longint deadline;
      bit found;
      bit cancelled;
      int set;
      string what;
      set = SessionSet + trial;
      what = $sformatf("trial %0d", trial);

      fork
        fill_set(0, set, 1'b0);
        fill_set(1, set, 1'b0);
        fill_set(2, set, 1'b0);
        fill_set(3, set, 1'b0);
      join

      // Busy victims
      coh_env(0).hold_ready[0][0] = 1'b1;
      for (int d = 0; d < 4; d++)
        foreach (peer_lines[d][k]) locals.push_back(request(0, OpReadShared, peer_lines[d][k], cycle_now));
      deadline = cycle_now + TrialTimeout;
      foreach (locals[i]) while (locals[i].accept_cycle < 0 && cycle_now < deadline) @(tick);
      wait_cycles(4 * FrameCycles);

      // One more peer read per set, cancelled until the reset
      from = cycle_now;
      for (int d = 0; d < 4; d++) begin
        extra[d] = set_member(d, set, next_member[d]++);
        void'(request(1, OpReadShared, extra[d], cycle_now));
      end
      deadline = cycle_now + CancelWait;
      do begin
        @(tick);
        cancelled = 1'b1;
        for (int d = 0; d < 4; d++) if (cancels_since(d, from) < CancelsSeen) cancelled = 1'b0;
      end while (!cancelled && cycle_now < deadline);
      for (int d = 0; d < 4; d++)
        if (cancels_since(d, from) < CancelsSeen)
          tb_error($sformatf("%s: %0d cancels of the peer read of line %06h in domain %0d, expected %0d or more",
                             what, cancels_since(d, from), extra[d].line, d, CancelsSeen));

      // Die 1 resets
      released = cycle_now + ResetLow + longint'(timing[0].range(0, FrameCycles - 1));
      envs[0].mem_range_check[1] = 1'b0;
      envs[0].rst_n[1] = 1'b0;
      envs[0].init_seen[1] = 1'b0;
      wait_until(released);
      envs[0].model.die_reset(1, cycle_now);
      envs[0].rst_n[1] = 1'b1;
      std_tables(2'b01, 2'b10, 1'b0);
      coh_regions(2'b01, 2'b10);
      home_enable(2'b01, 2'b10);
      envs[0].mem_range_check[1] = 1'b1;
      wait_link_up(2'b01, {what, ", die 1 reset"});

      // The new session at the home
      found = 1'b0;
      foreach (session_log[i])
        if (!found && session_log[i].cycle > envs[0].reset_release[1]) begin
          meet = session_log[i];
          found = 1'b1;
        end
      if (!found) tb_error($sformatf("%s: no new session at die 0's home", what));
      else begin
        if (meet.waiting > 0) session_meets++;
        if (meet.cancel) session_exact++;
        figures.push_back($sformatf(
                          "%s: reset released in cycle %0d, new session %0d cycles later in frame cycle %0d of die 0 (peer fresh %0d), %0d peer reads waiting for a retry, nearest cancel %0d cycles away, cancels %s cycles after the session modulo %0d",
                          what, envs[0].reset_release[1], meet.cycle - envs[0].reset_release[1],
                          ((meet.cycle - envs[0].tx_base[0]) % FrameCycles + FrameCycles) % FrameCycles,
                          meet.fresh, meet.waiting, cancel_distance(meet.cycle), cancel_offsets(meet.cycle),
                          TurnCycles));
      end

      // Held responses go, and both dies use every line of the sets again
      coh_env(0).hold_ready[0][0] = 1'b0;
      wait_steps(locals, {what, ", home cluster reads"}, TrialTimeout);
      foreach (locals[i])
        if (locals[i].resp != RespOkay || !locals[i].has_data ||
            !(locals[i].state inside {LC_MESI_S, LC_MESI_E}))
          tb_error($sformatf("%s: home read of line %06h answered %s %s data %0d, expected S or E with data",
                             what, locals[i].entry.line, resp_name(locals[i].resp),
                             state_name(locals[i].state), locals[i].has_data));
      recover(0, 1);
      wait_cycles(2 * FrameCycles);
      fork
        session_lines(0, extra[0], meet.cycle);
        session_lines(1, extra[1], meet.cycle);
        session_lines(2, extra[2], meet.cycle);
        session_lines(3, extra[3], meet.cycle);
      join
      coh_quiet(2'b01, what);
    endtask

    // Test: a new session after a reset of die 1 meets peer reads that wait
    // in a retry queue of die 0's home after a cancel. Afterwards both dies
    // use the lines again. A new session starts in frame cycle 0, the first
    // cycle of a home turn, and a cancel falls in the second, so the count of
    // sessions in a cancel cycle is only printed; the home_coh step covers it.
    task test_session_meets_retry();
      int trials;
      if (!$value$plusargs("trials=%d", trials)) trials = SessionTrials;
      coh_start(2'b01);
      home_probe_on = 1'b1;
      session_meets = 0;
      session_exact = 0;
      for (int trial = 0; trial < trials && error_count == 0; trial++) session_trial(trial);
      home_probe_on = 1'b0;
      figures.push_back($sformatf("new sessions with a cancelled peer read waiting for its retry: %0d of %0d",
                                  session_meets, trials));
      figures.push_back($sformatf("new sessions in the cycle of a cancel: %0d of %0d", session_exact, trials));
      if (session_meets < trials)
        tb_error($sformatf("%0d of %0d new sessions met a cancelled peer read waiting for its retry",
                           session_meets, trials));
      coh_figures(0);
    endtask

    // Latest answer of a local coherent read of a line that neither die
    // holds, counted from acceptance: a wait for the domain's home turn, the
    // memory's first beat and three more, a wait for a response turn, and
    // one more home turn for each read of the domain accepted ahead of it.
    // RSP_CAL has the same default table as HOME_CAL, so one gap serves both
    // waits. LocalMargin (64 cycles) covers the hand-overs between the port,
    // the trackers and the home, which have no fixed figure.
    function int local_read_bound(int d, int ahead);
      return turn_gap(d) * (2 + ahead) + envs[0].mem_latency[0] + 3 + LocalMargin;
    endfunction

    // Die 1's reads of domain d wait at die 0's home through the clearing,
    // and die 0's own reads of the domain go meanwhile, one or two at a time.
    // Fresh lines count up from index 0, so every read has a set of its own.
    task clear_domain(int d, longint session, output int latency_max);
      lc_tb_coh_step peer[$];
      longint sweep_end;
      longint earliest;
      longint deadline;
      int ops[2];
      string what;
      ops = '{OpReadShared, OpReadUnique};
      latency_max = 0;
      sweep_end = session + clear_cycles(d);

      // The domain's 1,024th home turn starts at least one turn gap before
      // the sweep's end. A peer read starts after it, reads memory and
      // crosses the PHY with its grant.
      earliest = sweep_end - turn_gap(d) + envs[0].mem_latency[0] + PhyDelay;

      // Peer reads
      foreach (ops[i]) peer.push_back(issue(0, 1, ops[i], fresh(0, d, 0), cycle_now));
      deadline = cycle_now + StepTimeout;
      foreach (peer[i]) while (peer[i].accept_cycle < 0 && cycle_now < deadline) @(tick);
      foreach (peer[i])
        if (peer[i].accept_cycle < 0) begin
          tb_error($sformatf("d%0d: die1 %s never accepted", d, peer[i].describe()));
          return;
        end
      wait_cycles(ClearArrival);

      // Local reads, checked one by one
      for (int round = 0; round < ClearRounds; round++) begin
        lc_tb_coh_step batch[$];
        for (int k = 0; k < (round < 2 ? 1 : 2); k++)
          batch.push_back(issue(0, 0, (round + k) % 2 ? OpReadUnique : OpReadShared, fresh(0, d, 0),
                                cycle_now));
        what = $sformatf("d%0d round %0d, %0d cycles into the clearing", d, round,
                         cycle_now - session);
        wait_steps(batch, what, sweep_end - cycle_now + StepTimeout);
        batch.sort() with (item.accept_cycle);
        foreach (batch[k]) begin
          int latency;
          int bound;
          if (!batch[k].done) return;
          latency = int'(batch[k].done_cycle - batch[k].accept_cycle);
          bound = local_read_bound(d, k);
          latency_max = max_int(latency_max, latency);
          if (latency > bound)
            tb_error($sformatf("%s: die0 %s answered %0d cycles after acceptance (cycle %0d), bound %0d, while die1's reads wait for the clearing to end in cycle %0d",
                               what, batch[k].describe(), latency, batch[k].accept_cycle, bound,
                               sweep_end));
          expect_grant(batch[k], RespOkay, LC_MESI_E, 1, what);
        end
      end

      // The peer reads complete only after the sweep
      what = $sformatf("d%0d peer reads", d);
      wait_steps(peer, what, sweep_end - cycle_now + StepTimeout);
      foreach (peer[i]) begin
        if (!peer[i].done) return;
        if (peer[i].done_cycle < earliest)
          tb_error($sformatf("%s: die1 %s answered in cycle %0d, %0d cycles after the new session, before the clearing can end (cycle %0d at the earliest)",
                             what, peer[i].describe(), peer[i].done_cycle,
                             peer[i].done_cycle - session, earliest));
        expect_grant(peer[i], RespOkay, ops[i] == OpReadShared ? LC_MESI_S : LC_MESI_E, 1, what);
      end
      figures.push_back($sformatf("d%0d: die1 reads answered %0d and %0d cycles after the new session, clearing %0d cycles",
                                  d, peer[0].done_cycle - session, peer[1].done_cycle - session,
                                  clear_cycles(d)));
    endtask

    // Test: both dies run coherent traffic and die 1 resets. In the new
    // session die 1's reads of domains 2 and 3 for lines homed on die 0 wait
    // at the home until the filter's clearing sweep of their domain ends,
    // while die 0's own reads of those domains keep their usual latency.
    task test_clear_local_reads();
      longint session;
      int latency_max[4];
      coh_start(2'b01);
      random_traffic(0, ClearTraffic, 24, 20);
      wait_cycles(ClearTrafficCycles);

      // Reset with the last requests still in flight
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++) coh_env(0).agents[die][d].random_left = 0;
      reset_die(0, 1);

      // Die 0 enters UP at the start of its frame, and the link monitor
      // marks it at the last beat of slot 2, the first normal slot
      if (envs[0].tx_up_cycle[0] <= envs[0].reset_release[1]) begin
        tb_error("no new session after the reset of die 1");
        return;
      end
      session = envs[0].tx_up_cycle[0] - 14;
      figures.push_back($sformatf("die1 reset released in cycle %0d, new session in cycle %0d, die1 configured in cycle %0d",
                                  envs[0].reset_release[1], session, cycle_now));

      fork
        clear_domain(2, session, latency_max[2]);
        clear_domain(3, session, latency_max[3]);
      join
      coh_quiet(2'b01, "reads through the clearing");
      for (int d = 2; d < 4; d++)
        figures.push_back($sformatf("d%0d: die0 reads during the clearing at most %0d cycles, bound %0d for a read alone",
                                    d, latency_max[d], local_read_bound(d, 0)));
      coh_figures(0);
    endtask

    // Line after the writes in the order given, from the model's memory
    function bit [511:0] apply_in_order(bit [47:0] mem_addr, lc_tb_txn order[$]);
      bit [511:0] line;
      line = envs[0].model.read_line(0, mem_addr);
      foreach (order[i])
        for (int k = 0; k < 64; k++)
          if (order[i].lines[0].mask[k]) line[8*k+:8] = order[i].lines[0].data[8*k+:8];
      return line;
    endfunction

    // Test: two local writes of a line from die 0 wait at the home behind a
    // burst of their domain's local writes, and a remote write of the same
    // domain and line from die 1 leaves 0 to 40 cycles after the first local
    // AW is accepted. When a local write reaches the home does not show at
    // the ports, so the remote write may be performed before, between or
    // after the local ones, but the local ones keep their AW order and each
    // write is performed whole. Both dies read the line after the last B and
    // must see the same one of the three outcomes. Byte 0 of every beat is
    // left out of the remote strobes, so it always shows the local order.
    task test_write_order_remote_after_local();
      lc_tb_rng rng;
      write_trio_t trios[$];
      lc_tb_txn reads[$];
      int contested;
      int scanned;
      int outcome_count[3];
      scanned = 0;
      outcome_count = '{0, 0, 0};
      rng = new(stream_seed(0, 0, 81));
      bring_up(2'b01);
      std_tables(2'b01);
      envs[0].log_wire = 1'b1;
      envs[0].log_mem_aw = 1'b1;

      for (int d = 0; d < 4; d++) begin
        for (int k = 0; k < PairsPerDomain; k++) begin
          write_trio_t trio;
          bit [47:0] target;
          bit [21:0] line;
          longint deadline;
          int flood_lines;

          // Local writes of other lines keep the domain's write turns busy,
          // except in one trio of four
          flood_lines = k % 4 == 0 ? 0 : int'(rng.range(2, 12));
          if (flood_lines > 0)
            envs[0].push(make_txn(0, 0, 1'b1,
                                  window_addr(0, 0, PagesHome0 + 16'h1600 + 16'(d * 16 + k % 16)),
                                  4 * flood_lines, 3'd4, BurstIncr, 4'(d)));

          // Two local writes of the line from die 0
          target = window_addr(0, 0, PagesHome0 + 16'h1500 + 16'(d), 64 * k);
          trio.first_local = make_txn(0, 0, 1'b1, target, 4, 3'd4, BurstIncr, 4'(d));
          trio.second_local = make_txn(0, 0, 1'b1, target, 4, 3'd4, BurstIncr, 4'(d));
          for (int b = 0; b < 4; b++) begin
            trio.first_local.wstrb[b] = 16'(rng.next64()) | 16'h0101;
            trio.second_local.wstrb[b] = 16'(rng.next64()) | 16'h0101;
            trio.second_local.wdata[b][7:0] = ~trio.first_local.wdata[b][7:0];
          end
          trio.first_local.overlap_ok = 1'b1;
          trio.first_local.defer_commit = 1'b1;
          trio.second_local.overlap_ok = 1'b1;
          trio.second_local.defer_commit = 1'b1;
          envs[0].push(trio.first_local);
          envs[0].push(trio.second_local);
          deadline = cycle_now + 20000;
          while (trio.first_local.accept_cycle < 0 && cycle_now < deadline) @(tick);
          if (trio.first_local.accept_cycle < 0) begin
            tb_error($sformatf("%s never accepted", trio.first_local.describe()));
            return;
          end

          // Remote write of the same line from die 1
          trio.gap = int'(rng.range(0, 40));
          line = 22'((target - envs[0].model.cfg[0].window_base) >> 6);
          trio.remote = make_txn(0, 1, 1'b1, target - envs[0].model.cfg[0].window_base +
                                 envs[0].model.cfg[1].window_base, 4, 3'd4, BurstIncr, 4'(d));
          for (int b = 0; b < 4; b++)
            trio.remote.wstrb[b] = (16'(rng.next64()) | 16'h8080) & 16'hFFFE;
          trio.remote.overlap_ok = 1'b1;
          trio.remote.defer_commit = 1'b1;
          trio.remote.not_before = trio.first_local.accept_cycle + longint'(trio.gap);
          envs[0].push(trio.remote);

          wire_delivery(trio.remote, line, scanned, trio.delivery);
          if (trio.delivery < 0) return;
          trio.mem_addr = envs[0].model.cfg[0].mem_base + 48'(target - envs[0].model.cfg[0].window_base);
          trios.push_back(trio);
        end
        wait_idle(2'b01, 100000, $sformatf("domain %0d write trios", d));
      end

      // Every B is in, so both dies read each line. The model cannot know
      // the order, so it leaves the line out of its own read check.
      contested = 0;
      foreach (trios[i]) begin
        longint first_write;
        if (trios[i].second_local.accept_cycle <= trios[i].first_local.accept_cycle)
          tb_error($sformatf("%s accepted in cycle %0d, not after the first local write in cycle %0d",
                             trios[i].second_local.describe(), trios[i].second_local.accept_cycle,
                             trios[i].first_local.accept_cycle));
        if (trios[i].delivery <= trios[i].first_local.accept_cycle + LocalReach)
          tb_error($sformatf("%s delivered in cycle %0d, not after the local write accepted in cycle %0d",
                             trios[i].remote.describe(), trios[i].delivery,
                             trios[i].first_local.accept_cycle));
        first_write = first_memory_write(trios[i].mem_addr, trios[i].first_local.accept_cycle);
        if (first_write >= trios[i].delivery) contested++;
        envs[0].model.unknown[0][trios[i].mem_addr[47:6]] = 1'b1;
        for (int die = 0; die < 2; die++) begin
          lc_tb_txn t;
          t = make_txn(0, die, 1'b0, trios[i].first_local.addr - envs[0].model.cfg[0].window_base +
                       envs[0].model.cfg[die].window_base, 4, 3'd4, BurstIncr,
                       4'(trios[i].first_local.domain));
          trios[i].reads[die] = t;
          reads.push_back(t);
          envs[0].push(t);
        end
      end
      wait_txns(reads, 100000, "read-back of the write trios");

      // Each read against the three outcomes that keep the local order
      foreach (trios[i]) begin
        lc_tb_txn orders[3][$];
        bit [511:0] outcome[3];
        int matched;
        orders[0] = '{trios[i].remote, trios[i].first_local, trios[i].second_local};
        orders[1] = '{trios[i].first_local, trios[i].remote, trios[i].second_local};
        orders[2] = '{trios[i].first_local, trios[i].second_local, trios[i].remote};
        for (int o = 0; o < 3; o++) outcome[o] = apply_in_order(trios[i].mem_addr, orders[o]);
        matched = -1;
        for (int die = 0; die < 2; die++) begin
          bit [511:0] seen;
          int found;
          if (trios[i].reads[die].rdata.size() != 4 || trios[i].reads[die].resp != RespOkay) begin
            tb_error($sformatf("%s: no full OKAY read-back", trios[i].reads[die].describe()));
            continue;
          end
          for (int b = 0; b < 4; b++) seen[128*b+:128] = trios[i].reads[die].rdata[b];
          found = -1;
          for (int o = 2; o >= 0; o--) if (seen == outcome[o]) found = o;
          if (found < 0)
            tb_error($sformatf("%s: line %012h matches no order of the three writes that keeps die 0's AW order",
                               trios[i].reads[die].describe(), trios[i].mem_addr));
          else if (matched >= 0 && found != matched && outcome[found] != outcome[matched])
            tb_error($sformatf("line %012h: die 1 reads a different write order than die 0",
                               trios[i].mem_addr));
          else if (matched < 0) matched = found;
        end

        // The model takes the order the dies saw, so the final memory
        // comparison still covers the line
        if (matched >= 0) begin
          outcome_count[matched]++;
          for (int j = 0; j < 3; j++) envs[0].model.commit_write(orders[matched][j], 1'b0);
          envs[0].model.unknown[0].delete(trios[i].mem_addr[47:6]);
        end
      end
      figures.push_back($sformatf(
                        "%0d write trios, %0d with the first local write still at the home when the remote write arrived",
                        trios.size(), contested));
      figures.push_back($sformatf("remote write performed first %0d, between %0d, last %0d times",
                                  outcome_count[0], outcome_count[1], outcome_count[2]));
      if (contested < trios.size() / 8)
        tb_error($sformatf("only %0d of %0d trios held the local write at the home past the remote write's arrival",
                           contested, trios.size()));
    endtask

    task run_retry(string test_name);
      case (test_name)
        "coh_peer_read_cancel_retry": test_peer_read_cancel_retry();
        "write_order_remote_after_local": test_write_order_remote_after_local();
        "coh_session_meets_retry": test_session_meets_retry();
        "coh_clear_local_reads": test_clear_local_reads();
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
    endtask
  endclass

  // Revoke checks of page label entries
  class lc_tb_retry_switch_tests extends lc_tb_resume_tests;

    function new(int test_seed);
      super.new(test_seed);
    endfunction

    function bit owns_retry_switch(string test_name);
      return test_name inside {"switch_revoke_label_entry", "switch_tag_after_grant"};
    endfunction

    // Partition 1 of domain 1 has label 2 (every confidentiality bit, no
    // integrity bit). Label `page_label` holds `value` and tags one page of
    // domain 1's region on each home.
    task page_label_setup(bit [7:0] page_label, bit [31:0] value, int index);
      coh_start(2'b01, 1'b0);
      cfg_write(2'b01, 2'b11, RegLabel + 16'd4 * 16'd2, 32'hFFFF_0000);
      cfg_write(2'b01, 2'b11, RegLabel + 16'd4 * 16'(page_label), value);
      home_enable(2'b01);
      sw.clear_log(2'b01, 2'b11);
      for (int home = 0; home < 2; home++) set_page_tag(0, home, coh_page(Loser, home, index), page_label);
      for (int home = 0; home < 2; home++) wait_recall_idle(0, home);
    endtask

    // Test: a shadow change of a page label entry that takes partition 1's
    // write on the page is refused without a region recall, once by a lost
    // confidentiality bit and once by a gained integrity bit. Putting the
    // shadow back lets the next arm through.
    task test_switch_revoke_label_entry();
      bit [31:0] revoking[2];
      int switches;
      revoking = '{32'hFFFE_0000, 32'hFFFF_0001};
      page_label_setup(8'd60, 32'hFFFF_0000, 7000);
      switches = 0;
      foreach (revoking[i]) begin
        string what;
        what = $sformatf("page label 60 from FFFF0000 to %08h", revoking[i]);
        wait_not_busy(2'b01);
        sw.shadow_write(2'b01, 2'b11, RegLabel + 16'd4 * 16'd60, revoking[i]);
        arm_expect(1'b1, switches, {what, " without a region recall"});
        wait_not_busy(2'b01);
        sw.shadow_write(2'b01, 2'b11, RegLabel + 16'd4 * 16'd60, 32'hFFFF_0000);
        switches++;
        arm_expect(1'b0, switches, {what, ", shadow put back"});
      end
      coh_quiet(2'b01, "page label revokes");
    endtask

    // Test: after a shadow change of label 50 that only grants, a tag write
    // that names label 50 again is not a first naming, so the next switch is
    // taken without a region recall
    task test_switch_tag_after_grant();
      int switches;
      page_label_setup(8'd50, 32'h0001_0000, 7600);
      switches = 0;
      wait_not_busy(2'b01);
      sw.shadow_write(2'b01, 2'b11, RegLabel + 16'd4 * 16'd50, 32'h0);
      for (int home = 0; home < 2; home++) set_page_tag(0, home, coh_page(Loser, home, 7664), 8'd50);
      for (int home = 0; home < 2; home++) wait_recall_idle(0, home);
      switches++;
      arm_expect(1'b0, switches, "grant-only label switch after a tag write naming the label again");
      coh_quiet(2'b01, "tag write after a grant-only shadow write");
    endtask

    task run_retry_switch(string test_name);
      case (test_name)
        "switch_revoke_label_entry": test_switch_revoke_label_entry();
        "switch_tag_after_grant": test_switch_tag_after_grant();
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
    endtask
  endclass

endpackage
