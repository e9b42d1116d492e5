// Snoop filter unit testbench top

module tb_sf;
  import lc_pkg::*;
  import lc_sf_pkg::*;
  import lc_sf_tb_pkg::*;

  localparam lc_tables_t Tables = lc_default_tables();

  logic clk;
  lc_time_t time_now;
  int unsigned seed;
  int unsigned time_rng;
  int hold_rate;
  int hold_left;
  longint cycle;
  longint watchdog;
  int compare_domain;
  int random_cycles;
  int pair_checks;

  lc_sf_tb_bench u_main (
      .clk_i (clk),
      .time_i(time_now)
  );

  // The paired bench gets a clock only in the test that compares the two
  logic pair_clk;
  bit pair_on;
  assign pair_clk = clk & pair_on;

  lc_sf_tb_bench u_pair (
      .clk_i (pair_clk),
      .time_i(time_now)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Calendar with optional holds
  initial begin
    time_now = '0;
    time_now.run = 1'b1;
    hold_left = 0;
  end

  always @(posedge clk) begin
    lc_time_t t;
    t = time_now;
    cycle <= cycle + 1;
    time_rng = time_rng * 1103515245 + 12345;
    if (hold_left > 0) begin
      hold_left <= hold_left - 1;
      t.run = 1'b0;
    end else if (hold_rate > 0 && int'(time_rng[23:14]) < hold_rate) begin
      hold_left <= int'(time_rng[28:26]);
      t.run = 1'b0;
    end else begin
      t.run = 1'b1;
    end
    if (time_now.run) begin
      if (time_now.frame_cycle == FrameCycles - 1) begin
        t.frame_cycle = '0;
        t.epoch = time_now.epoch + 1;
      end else begin
        t.frame_cycle = time_now.frame_cycle + 1;
      end
      t.slot = SlotIndexWidth'(t.frame_cycle / 5);
      t.beat = BeatIndexWidth'(t.frame_cycle % 5);
      t.turn = TurnIndexWidth'(t.frame_cycle / 4);
      t.turn_cycle = TurnCycleWidth'(t.frame_cycle % 4);
    end
    time_now <= t;
  end

  always @(posedge clk) begin
    if (cycle > watchdog) fail($sformatf("watchdog expired at cycle %0d", cycle));
  end

  // The contract leaves the victim fields open without a victim and the new
  // filter value open without a write, and RAM words that were not read are
  // X, so the paired comparison clears them
  function automatic lc_sf_act_t defined_fields(lc_sf_act_t act);
    lc_sf_act_t result;
    result = act;
    if (!act.victim) begin
      result.victim_line = '0;
      result.victim_htn = '0;
      result.victim_snoop = lc_sf_snoop_e'(0);
    end
    if (!act.filter_write) result.filter_new = lc_sf_state_e'(0);
    return result;
  endfunction

  // Paired runs: one domain's outputs in both benches, cycle by cycle
  always @(negedge clk) begin
    if (compare_domain >= 0 && u_main.enabled && u_pair.enabled) begin
      int d;
      string where;
      d = compare_domain;
      where = $sformatf("paired run, domain %0d, cycle %0d", d, u_main.cycle);
      pair_checks++;
      if ((u_main.req_valid && u_main.req.domain == d) != (u_pair.req_valid && u_pair.req.domain == d))
        fail($sformatf("%s: requests differ", where));
      if (u_main.req_valid && u_main.req.domain == d && u_main.start !== u_pair.start)
        fail($sformatf("%s: start_o %p and %p", where, u_main.start, u_pair.start));
      if ((u_main.cancel_valid && u_main.cancel.domain == d) != (u_pair.cancel_valid && u_pair.cancel.domain == d))
        fail($sformatf("%s: cancel_valid differs", where));
      if (u_main.cancel_valid && u_main.cancel.domain == d && u_main.cancel !== u_pair.cancel)
        fail($sformatf("%s: cancel_o differs", where));
      if ((u_main.act_valid && u_main.act.domain == d) != (u_pair.act_valid && u_pair.act.domain == d))
        fail($sformatf("%s: act_valid differs", where));
      if (u_main.act_valid && u_main.act.domain == d && defined_fields(u_main.act) !==
          defined_fields(u_pair.act))
        fail($sformatf("%s: act_o %p and %p", where, u_main.act, u_pair.act));
      if (u_main.entries[d] !== u_pair.entries[d]) fail($sformatf("%s: entry_o differs", where));
      if (u_main.sweep_busy[d] !== u_pair.sweep_busy[d]) fail($sformatf("%s: sweep_busy_o differs", where));
    end
  end

  task automatic require(bit condition, string what);
    if (!condition) fail(what);
  endtask

  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  function automatic line_offset_t line_of(int tag, int set);
    line_offset_t line;
    line[21:10] = 12'(tag);
    line[9:0] = 10'(set);
    return line;
  endfunction

  task automatic wait_init();
    while (u_main.model.init_state() != 2) tick();
  endtask

  task automatic wait_idle(int d, int limit = 20000);
    int n = 0;
    while (!(u_main.home.idle(d) && u_main.model.table_idle(d))) begin
      tick();
      n++;
      if (n > limit) fail($sformatf("domain %0d not idle after %0d cycles", d, limit));
    end
    tick(2);
  endtask

  task automatic wait_all_idle(int limit = 40000);
    for (int d = 0; d < MaxDomains; d++) wait_idle(d, limit);
  endtask

  task automatic run_op(int d, lc_sf_op_e op, lc_sf_src_e source, line_offset_t line, bit allow = 1'b1,
                        bit write_allow = 1'b1);
    require(u_main.home.push(d, op, source, line, allow, write_allow) >= 0, "no hold slot free");
    wait_idle(d);
  endtask

  task automatic wait_started(int count);
    int n = 0;
    while (u_main.home.n_started < count) begin
      tick();
      n++;
      if (n > 20000) fail($sformatf("%0d starts expected, %0d seen", count, u_main.home.n_started));
    end
  endtask

  // Filter value of a line set up through peer reads
  task automatic set_filter(int d, line_offset_t line, lc_sf_state_e x);
    if (x == LC_SF_S) run_op(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_PEER, line);
    if (x == LC_SF_U) run_op(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_PEER, line);
  endtask

  // Waits until the next cycle is turn cycle 0 of a turn of d followed by another turn of d
  task automatic wait_turn_pair(int d, bit pair = 1'b1);
    forever begin
      int next_turn = (int'(time_now.turn) + 1) % MaxTurns;
      int after = (next_turn + 1) % MaxTurns;
      if (time_now.run && time_now.turn_cycle == 3 && Tables.home_owner[next_turn] == d &&
          (!pair || Tables.home_owner[after] == d))
        break;
      tick();
    end
  endtask

  function automatic string act_key(lc_sf_src_e source, lc_sf_op_e op, lc_sf_state_e x, bit denied, bit rec);
    return $sformatf("act %s %s x=%s den=%0d rec=%0d", source.name(), op.name(), x.name(), denied, rec);
  endfunction

  task automatic require_key(string key, int at_least = 1);
    require(u_main.model.count(key) >= at_least, $sformatf("case not reached: %s", key));
  endtask

  // Tests

  task automatic wait_confirm_alone(int d, line_offset_t line);
    int n = 0;
    forever begin
      int e = u_main.model.line_entry(d, line);
      if (e >= 0 && u_main.model.confirm_alone(u_main.model.entry[d][e])) break;
      tick();
      n++;
      if (n > 2000) fail($sformatf("line %h of domain %0d not waiting on its confirmation alone", line, d));
    end
  endtask

  task automatic test_init();
    lc_sf_state_e states[3] = '{LC_SF_I, LC_SF_S, LC_SF_U};
    for (int d = 0; d < MaxDomains; d++) u_main.home.dirty_rate[d] = 0;
    for (int i = 0; i < 12; i++) begin
      void'(u_main.home.push(i % 4, LC_SF_OP_READ_SHARED, i % 2 ? LC_SF_SRC_PEER : LC_SF_SRC_LOCAL,
                             line_of(i + 1, i)));
    end
    void'(u_main.home.push(1, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, line_of(40, 3)));
    void'(u_main.home.push(2, LC_SF_OP_EVICT, LC_SF_SRC_PEER, line_of(41, 3)));
    tick(200);
    u_main.sweep_request[2] = 1'b1;
    tick(1);
    require_key("sweep start ignored before init");
    while (u_main.model.init_state() == 0) tick();
    require_key("refused before init", 20);
    require(u_main.home.n_started == 0, "a start before init_done_o");
    wait_all_idle();
    require(u_main.home.n_started == 14, $sformatf("%0d of 14 operations started after init_done_o", u_main.home.n_started));
    foreach (states[i]) begin
      set_filter(1, line_of(7, 100 + i), states[i]);
      run_op(1, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line_of(7, 100 + i));
    end
  endtask

  task automatic test_decision_local();
    int d = 1;
    int n = 0;
    lc_sf_state_e states[3] = '{LC_SF_I, LC_SF_S, LC_SF_U};
    lc_sf_op_e reads[3] = '{LC_SF_OP_READ_SHARED, LC_SF_OP_READ_UNIQUE, LC_SF_OP_CLEAN_UNIQUE};
    wait_init();
    u_main.home.dirty_rate[d] = 50;
    foreach (reads[o]) begin
      foreach (states[x]) begin
        for (int g = 0; g < 3; g++) begin
          for (int rec = 0; rec < 2; rec++) begin
            line_offset_t line = line_of(200 + n, 16 + n);
            set_filter(d, line, states[x]);
            u_main.home.recovery[d] = rec;
            run_op(d, reads[o], LC_SF_SRC_LOCAL, line, g != 2, g == 0);
            u_main.home.recovery[d] = 1'b0;
            run_op(d, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line);
            require_key(act_key(LC_SF_SRC_LOCAL, reads[o], states[x], g == 2, rec));
            n++;
          end
        end
      end
    end
    foreach (states[x]) begin
      for (int rec = 0; rec < 2; rec++) begin
        line_offset_t line = line_of(200 + n, 16 + n);
        set_filter(d, line, states[x]);
        u_main.home.recovery[d] = rec;
        run_op(d, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line);
        u_main.home.recovery[d] = 1'b0;
        run_op(d, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line);
        require_key(act_key(LC_SF_SRC_LOCAL, LC_SF_OP_RECALL, states[x], 1'b0, rec));
        for (int g = 0; g < 2; g++) begin
          lc_sf_src_e source = g ? LC_SF_SRC_ORPHAN : LC_SF_SRC_LOCAL;
          line = line_of(300 + n, 16 + n);
          set_filter(d, line, states[x]);
          u_main.home.recovery[d] = rec;
          run_op(d, LC_SF_OP_WRITE_BACK, source, line, x != 0);
          u_main.home.recovery[d] = 1'b0;
          run_op(d, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line);
          require_key(act_key(source, LC_SF_OP_WRITE_BACK, LC_SF_I, x == 0, rec));
        end
        n++;
      end
    end
    require_key(act_key(LC_SF_SRC_LOCAL, LC_SF_OP_DIRTY_WRITE, LC_SF_I, 1'b0, 1'b0));
  endtask

  task automatic test_decision_peer();
    int d = 2;
    int n = 0;
    lc_sf_state_e states[3] = '{LC_SF_I, LC_SF_S, LC_SF_U};
    lc_sf_op_e reads[3] = '{LC_SF_OP_READ_SHARED, LC_SF_OP_READ_UNIQUE, LC_SF_OP_CLEAN_UNIQUE};
    wait_init();
    u_main.home.dirty_rate[d] = 50;
    foreach (reads[o]) begin
      foreach (states[x]) begin
        for (int g = 0; g < 3; g++) begin
          for (int rec = 0; rec < 2; rec++) begin
            line_offset_t line = line_of(400 + n, 16 + n);
            set_filter(d, line, states[x]);
            u_main.home.recovery[d] = rec;
            run_op(d, reads[o], LC_SF_SRC_PEER, line, g != 2, g == 0);
            u_main.home.recovery[d] = 1'b0;
            run_op(d, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line);
            require_key(act_key(LC_SF_SRC_PEER, reads[o], states[x], g == 2, rec));
            n++;
          end
        end
      end
    end
    foreach (states[x]) begin
      for (int rec = 0; rec < 2; rec++) begin
        for (int g = 0; g < 3; g++) begin
          line_offset_t line = line_of(400 + n, 16 + n);
          lc_sf_op_e op = g == 2 ? LC_SF_OP_EVICT : LC_SF_OP_WRITE_BACK;
          set_filter(d, line, states[x]);
          u_main.home.recovery[d] = rec;
          run_op(d, op, LC_SF_SRC_PEER, line, g != 1);
          u_main.home.recovery[d] = 1'b0;
          run_op(d, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line);
          require_key(act_key(LC_SF_SRC_PEER, op, states[x], g == 1, rec));
          n++;
        end
      end
    end
  endtask

  task automatic test_busy_full();
    int d = 1;
    int slot;
    line_offset_t a = line_of(500, 40);
    line_offset_t b = line_of(501, 41);
    int base;
    wait_init();
    u_main.home.dirty_rate[d] = 0;

    // Busy on an entry and on a hold
    u_main.home.frozen[d] = 1'b1;
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_LOCAL, a));
    wait_started(1);
    void'(u_main.home.push(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_LOCAL, a));
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, a));
    void'(u_main.home.push(d, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, a));
    slot = u_main.home.free_slot(d, LC_SF_SRC_LOCAL);
    u_main.home.push_hold(d, slot, b);
    tick(4);
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_PEER, b));
    void'(u_main.home.push(d, LC_SF_OP_EVICT, LC_SF_SRC_PEER, a));
    tick(200);
    require(u_main.home.n_started == 1, "a start on a busy line");
    require_key("refused busy", 20);
    u_main.home.frozen[d] = 1'b0;
    u_main.home.push_release(d, slot);
    wait_idle(d);
    require(u_main.home.n_started == 6, "busy operations did not start once free");

    // A hold placed in the start cycle counts as placed after the start
    slot = u_main.home.free_slot(d, LC_SF_SRC_LOCAL);
    u_main.home.sync_slot[d] = slot;
    u_main.home.sync_line[d] = b;
    void'(u_main.home.push(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_LOCAL, b));
    wait_started(7);
    tick(1);
    require_key("hold in the start cycle");
    u_main.home.push_release(d, slot);
    wait_idle(d);

    // Full table, with the extra entry of a peer read and of a peer read in stage 1
    u_main.home.frozen[d] = 1'b1;
    base = u_main.home.n_started;
    for (int i = 0; i < Entries - 2; i++) void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_LOCAL,
                                                                  line_of(600 + i, 100 + i)));
    wait_started(base + Entries - 2);
    require(u_main.model.free_count(d) == 2, "table not at two free entries");
    u_main.home.offer_on[d] = 1'b0;
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_PEER, line_of(700, 300)));
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, line_of(701, 301)));
    tick(4);
    wait_turn_pair(d);
    u_main.home.offer_on[d] = 1'b1;
    tick(8);
    require_key("refused full behind a peer read");
    void'(u_main.home.push(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_PEER, line_of(702, 302)));
    tick(100);
    require_key("refused full peer read");
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_LOCAL, line_of(703, 303)));
    tick(100);
    require_key("refused full");
    require(u_main.model.free_count(d) == 0, "table not full");
    for (int o = 0; o < MaxDomains; o++) begin
      if (o != d) run_op(o, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_PEER, line_of(800 + o, 5));
    end
    u_main.home.frozen[d] = 1'b0;
    wait_idle(d);
  endtask

  task automatic test_victim();
    int d = 0;
    int set = 'h155;
    int slot;
    wait_init();
    for (int k = 1; k <= 3; k++) set_filter(d, line_of(k, set), LC_SF_S);
    run_op(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_PEER, line_of(4, set));
    require_key("victim", 1);
    run_op(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_PEER, line_of(5, set), 1'b0);
    require_key("victim", 2);
    require_key(act_key(LC_SF_SRC_PEER, LC_SF_OP_READ_SHARED, LC_SF_I, 1'b1, 1'b0));

    // Victim held
    slot = u_main.home.free_slot(d, LC_SF_SRC_ORPHAN);
    u_main.home.push_hold(d, slot, line_of(3, set));
    tick(4);
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_PEER, line_of(6, set)));
    while (u_main.home.n_cancelled == 0) tick();
    u_main.home.push_release(d, slot);
    wait_idle(d);

    // Victim line started in stage 0 in the same cycle, by a write-back offered without its hold
    u_main.home.offer_on[d] = 1'b0;
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_PEER, line_of(8, set)));
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, line_of(2, set), 1'b1, 1'b1, 1'b0));
    wait_turn_pair(d, 1'b0);
    u_main.home.offer_on[d] = 1'b1;
    wait_idle(d);
    require_key("victim started in stage 0");
    for (int k = 1; k <= 8; k++) run_op(d, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line_of(k, set));
    require_key("cancel", 2);
  endtask

  // A peer read picks a victim whose line has an open transaction
  task automatic test_victim_busy();
    int d = 0;
    int set = 'h156;
    int cancels;
    wait_init();
    for (int k = 1; k <= 3; k++) set_filter(d, line_of(k, set), LC_SF_S);
    cancels = u_main.home.n_cancelled;
    u_main.home.frozen[d] = 1'b1;
    for (int k = 1; k <= 6; k++) void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_LOCAL, line_of(k, set)));
    tick(400);
    void'(u_main.home.push(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_PEER, line_of(7, set)));
    tick(400);
    require(u_main.home.n_cancelled > cancels, "no cancel on a victim with an open transaction");
    u_main.home.frozen[d] = 1'b0;
    wait_idle(d);
    require_key("victim", 1);
    for (int k = 1; k <= 7; k++) run_op(d, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line_of(k, set));
  endtask

  task automatic test_back_to_back();
    int d = 1;
    int full = 'h2a0;
    int part = 'h2a1;
    wait_init();
    for (int k = 1; k <= 6; k++) set_filter(d, line_of(k, full), LC_SF_U);
    set_filter(d, line_of(1, part), LC_SF_U);
    set_filter(d, line_of(2, part), LC_SF_S);

    // Write-back in turn cycle 1, then a read in the next turn three cycles later
    u_main.home.offer_on[d] = 1'b0;
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, line_of(1, full)));
    tick(8);
    wait_turn_pair(d);
    u_main.home.offer_on[d] = 1'b1;
    tick(2);
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_PEER, line_of(11, full)));
    wait_idle(d);
    require_key("same set three cycles apart");

    // Evict in turn cycle 2, then a read two cycles later
    u_main.home.offer_on[d] = 1'b0;
    void'(u_main.home.push(d, LC_SF_OP_EVICT, LC_SF_SRC_PEER, line_of(2, full)));
    tick(8);
    wait_turn_pair(d);
    u_main.home.offer_on[d] = 1'b1;
    tick(3);
    void'(u_main.home.push(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_PEER, line_of(12, full)));
    wait_idle(d);
    require_key("same set two cycles apart");
    require(u_main.model.count("victim") == 0, "a victim where forwarding frees a way");

    // Read, write-back and evict of one set in one turn
    u_main.home.offer_on[d] = 1'b0;
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, line_of(1, part)));
    void'(u_main.home.push(d, LC_SF_OP_EVICT, LC_SF_SRC_PEER, line_of(2, part)));
    tick(8);
    void'(u_main.home.push(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_PEER, line_of(13, part)));
    wait_turn_pair(d);
    u_main.home.offer_on[d] = 1'b1;
    wait_idle(d);
    require_key("same set one cycle apart");

    // Full set: read with a victim, write-back and evict in one turn
    u_main.home.offer_on[d] = 1'b0;
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, line_of(3, full)));
    void'(u_main.home.push(d, LC_SF_OP_EVICT, LC_SF_SRC_PEER, line_of(4, full)));
    tick(8);
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_PEER, line_of(14, full)));
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_PEER, line_of(15, full)));
    wait_turn_pair(d);
    u_main.home.offer_on[d] = 1'b1;
    wait_idle(d);
    require_key("victim");
    for (int k = 1; k <= 15; k++) run_op(d, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line_of(k, full));
  endtask

  // Offers the queued operations of d from the next turn pair of d
  task automatic release_turn(int d, bit pair = 1'b1);
    tick(8);
    wait_turn_pair(d, pair);
    u_main.home.offer_on[d] = 1'b1;
    wait_idle(d);
  endtask

  // Operations on neighbouring sets that share a bank word, in every
  // pipeline distance, with denials and a cancel
  task automatic test_packed_words();
    int d = 1;
    int base = 'h2a4;
    int set;
    int victim;
    int cancels;
    int slot;
    lc_sf_tb_pkg::way_t held;
    wait_init();

    // Distance 1: read allocates way 3 of one set, write-back clears way 3 of the next
    set_filter(d, line_of(1, base + 1), LC_SF_U);
    u_main.home.offer_on[d] = 1'b0;
    void'(u_main.home.push(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_PEER, line_of(11, base)));
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, line_of(1, base + 1)));
    release_turn(d, 1'b0);
    require_key("same word d=1 written then written");

    // Distance 2: read, then evict in turn cycle 2
    set_filter(d, line_of(2, base + 3), LC_SF_S);
    u_main.home.offer_on[d] = 1'b0;
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_PEER, line_of(12, base + 2)));
    void'(u_main.home.push(d, LC_SF_OP_EVICT, LC_SF_SRC_PEER, line_of(2, base + 3)));
    release_turn(d, 1'b0);
    require_key("same word d=2 written then written");

    // Distance 3: write-back in turn cycle 1, read in turn cycle 0 of the next turn
    u_main.home.offer_on[d] = 1'b0;
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, line_of(11, base)));
    tick(8);
    wait_turn_pair(d);
    u_main.home.offer_on[d] = 1'b1;
    tick(2);
    void'(u_main.home.push(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_PEER, line_of(13, base + 1)));
    wait_idle(d);
    require_key("same word d=3 written then written");

    // Distance 2 across turns: evict in turn cycle 2, read in turn cycle 0 of the next turn
    u_main.home.offer_on[d] = 1'b0;
    void'(u_main.home.push(d, LC_SF_OP_EVICT, LC_SF_SRC_PEER, line_of(12, base + 2)));
    tick(8);
    wait_turn_pair(d);
    u_main.home.offer_on[d] = 1'b1;
    tick(3);
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_PEER, line_of(14, base + 3)));
    wait_idle(d);

    // Denied read, then a write-back one cycle behind it
    set = base + 4;
    set_filter(d, line_of(3, set + 1), LC_SF_U);
    u_main.home.offer_on[d] = 1'b0;
    void'(u_main.home.push(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_PEER, line_of(15, set), 1'b0));
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, line_of(3, set + 1)));
    release_turn(d, 1'b0);
    require_key("same word d=1 denied then written");

    // Read, then a denied write-back one and two cycles behind it
    set_filter(d, line_of(4, set + 2), LC_SF_U);
    u_main.home.offer_on[d] = 1'b0;
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_PEER, line_of(16, set + 3)));
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, line_of(4, set + 2), 1'b0));
    release_turn(d, 1'b0);
    require_key("same word d=1 written then denied");
    u_main.home.offer_on[d] = 1'b0;
    void'(u_main.home.push(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_PEER, line_of(17, set + 1)));
    void'(u_main.home.push(d, LC_SF_OP_EVICT, LC_SF_SRC_PEER, line_of(4, set + 2)));
    release_turn(d, 1'b0);
    require_key("same word d=2 written then written", 2);

    // Cancel: domain 0 fills a set, holds the victim's line and offers a read
    // there, with a write-back in the victim's way of the next set behind it
    d = 0;
    set = base + 8;
    for (int k = 1; k <= 3; k++) set_filter(d, line_of(20 + k, set), LC_SF_S);
    for (int k = 1; k <= 3; k++) set_filter(d, line_of(30 + k, set + 1), LC_SF_U);
    victim = u_main.model.victim_ptr[d];
    while (!u_main.model.allocates(d, victim)) victim = (victim + 1) % int'(lc_sf_tb_pkg::Ways);
    held = u_main.model.way_at(set, victim);
    slot = u_main.home.free_slot(d, LC_SF_SRC_ORPHAN);
    u_main.home.push_hold(d, slot, line_of(int'(held.tag), set));
    tick(4);
    cancels = u_main.home.n_cancelled;
    held = u_main.model.way_at(set + 1, victim);
    u_main.home.offer_on[d] = 1'b0;
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_PEER, line_of(24, set)));
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, line_of(int'(held.tag), set + 1)));
    tick(8);
    wait_turn_pair(d, 1'b0);
    u_main.home.offer_on[d] = 1'b1;
    while (u_main.home.n_cancelled == cancels) tick();
    tick(8);
    require_key("same word d=1 cancelled then written");
    u_main.home.push_release(d, slot);
    wait_idle(d);

    // Every line left is recalled against the model
    for (int k = 11; k <= 17; k++) begin
      for (int i = 0; i < 8; i++) run_op(1, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line_of(k, base + i));
    end
    for (int k = 1; k <= 4; k++) begin
      for (int i = 0; i < 8; i++) run_op(1, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line_of(k, base + i));
    end
    for (int k = 21; k <= 33; k++) begin
      for (int i = 8; i < 10; i++) run_op(0, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line_of(k, base + i));
    end
    require_key(act_key(LC_SF_SRC_LOCAL, LC_SF_OP_RECALL, LC_SF_U, 1'b0, 1'b0));
  endtask

  task automatic test_sweep();
    int d = 1;
    wait_init();
    for (int k = 1; k <= 4; k++) set_filter(d, line_of(k, 10 + k), k % 2 ? LC_SF_U : LC_SF_S);
    set_filter(0, line_of(1, 11), LC_SF_U);

    // Writes in stage 2 and in stage 3 at the sweep start are dropped
    void'(u_main.home.push(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_PEER, line_of(20, 30)));
    wait_started(u_main.home.n_started + 1);
    u_main.sweep_when_tc[d] = 2;
    tick(200);
    require(u_main.model.sweep_state(d) == 2, "sweep not running");
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_LOCAL, line_of(21, 31)));
    wait_idle(d);
    for (int k = 1; k <= 4; k++) run_op(d, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line_of(k, 10 + k));
    run_op(d, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line_of(20, 30));
    void'(u_main.home.push(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_PEER, line_of(22, 32)));
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, line_of(23, 33)));
    void'(u_main.home.push(d, LC_SF_OP_EVICT, LC_SF_SRC_PEER, line_of(24, 34)));
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_ORPHAN, line_of(25, 35)));
    tick(2000);
    require_key("refused in sweep", 3);

    // Restart with a read in stage 3
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_LOCAL, line_of(26, 36)));
    wait_started(u_main.home.n_started + 1);
    u_main.sweep_when_tc[d] = 3;
    tick(100);
    require_key("sweep start", 2);
    require_key("dropped write", 1);
    while (u_main.model.sweep_state(d) != 0) tick();
    wait_idle(d);
    run_op(d, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line_of(22, 32));
    run_op(0, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line_of(1, 11));
    require_key(act_key(LC_SF_SRC_LOCAL, LC_SF_OP_RECALL, LC_SF_U, 1'b0, 1'b0));
  endtask

  // Random operations on a few sets of every domain
  task automatic setup_random(int bench, int d, int unsigned salt, int rate);
    if (bench == 0) begin
      u_main.home.rate[d] = rate;
      u_main.home.deny_rate[d] = 10;
      u_main.home.recovery_rate[d] = 5;
      u_main.home.tag_count[d] = 6;
      u_main.home.set_pool[d].delete();
      for (int i = 0; i < 3; i++) u_main.home.set_pool[d].push_back(int'((salt * 37 + i * 5) % 1024));
      u_main.home.confirm_rate[d] = 50;
      u_main.home.after_peer_rate[d] = 75;
      u_main.home.pair_rate[d] = 50;
    end else begin
      u_pair.home.rate[d] = rate;
      u_pair.home.deny_rate[d] = 10;
      u_pair.home.recovery_rate[d] = 5;
      u_pair.home.tag_count[d] = 6;
      u_pair.home.set_pool[d].delete();
      for (int i = 0; i < 3; i++) u_pair.home.set_pool[d].push_back(int'((salt * 37 + i * 5) % 1024));
      u_pair.home.confirm_rate[d] = 50;
      u_pair.home.after_peer_rate[d] = 75;
      u_pair.home.pair_rate[d] = 50;
    end
  endtask

  // Two answer buffers per domain: a third snoop-shared becomes a snoop-invalidate
  task automatic test_answer_buffers_full();
    int d = 2;
    wait_init();
    for (int k = 0; k < 3; k++) set_filter(d, line_of(30 + k, 60 + k), LC_SF_U);
    u_main.home.frozen[d] = 1'b1;
    for (int k = 0; k < 3; k++) begin
      void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_LOCAL, line_of(30 + k, 60 + k)));
      tick(400);
    end
    require(u_main.model.count("snoop-shared den=0") == 2, "two snoop-shared expected");
    require_key("snoop-invalidate with no answer buffer free");
    u_main.home.frozen[d] = 1'b0;
    wait_idle(d);
    for (int k = 0; k < 3; k++) run_op(d, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line_of(30 + k, 60 + k));
  endtask

  // Every way an answer buffer comes back, and the count after a peer reset
  task automatic test_answer_buffers();
    int d = 1;
    int shared;
    wait_init();
    u_main.home.dirty_rate[d] = 50;
    for (int k = 0; k < 24; k++) begin
      line_offset_t line = line_of(40 + k, 200 + k);
      set_filter(d, line, LC_SF_U);
      run_op(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_LOCAL, line, k % 6 != 5, k % 2 == 0);
      run_op(d, LC_SF_OP_RECALL, LC_SF_SRC_LOCAL, line);
    end
    require_key("snoop-shared den=1");
    require_key("answer buffer back on a clean answer");
    require_key("answer buffer back on a miss");
    require_key("answer buffer back on write done");

    // Peer reset with one buffer held by an open entry and one taken by a read in stage 2
    set_filter(d, line_of(70, 300), LC_SF_U);
    set_filter(d, line_of(71, 301), LC_SF_U);
    u_main.home.frozen[d] = 1'b1;
    run_op_started(d, LC_SF_OP_READ_SHARED, line_of(70, 300));
    tick(20);
    run_op_started(d, LC_SF_OP_READ_SHARED, line_of(71, 301));
    u_main.sweep_when_tc[d] = 2;
    tick(100);
    u_main.home.frozen[d] = 1'b0;
    while (u_main.model.sweep_state(d) != 0) tick();
    wait_idle(d);
    for (int k = 0; k < 3; k++) set_filter(d, line_of(72 + k, 302 + k), LC_SF_U);
    shared = u_main.model.count("snoop-shared den=0");
    u_main.home.frozen[d] = 1'b1;
    for (int k = 0; k < 3; k++) begin
      void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_LOCAL, line_of(72 + k, 302 + k)));
      tick(100);
    end
    require(u_main.model.count("snoop-shared den=0") == shared + 2, "two snoop-shared expected after the reset");
    u_main.home.frozen[d] = 1'b0;
    wait_idle(d);
  endtask

  task automatic run_op_started(int d, lc_sf_op_e op, line_offset_t line);
    int n = u_main.home.n_started;
    void'(u_main.home.push(d, op, LC_SF_SRC_LOCAL, line));
    wait_started(n + 1);
  endtask

  task automatic test_random(int cycles, bit with_sweep, bit crowded = 1'b0);
    wait_init();
    for (int d = 0; d < MaxDomains; d++) begin
      setup_random(0, d, seed, crowded ? 200 : 40);
      if (crowded) begin
        u_main.home.delay_max[d] = 400;
        u_main.home.tag_count[d] = 40;
        for (int i = 0; i < 5; i++) u_main.home.set_pool[d].push_back(int'((seed * 11 + i * 7) % 1024));
      end
    end
    // In the 3,000 cycles before its peer reset a domain holds a fifth of its
    // confirmations back, and the sweep start clears them
    for (int i = 0; i < cycles / 1000; i++) begin
      tick(1000);
      if (with_sweep && i % 12 == 0) u_main.home.confirm_wait[(i / 12) % MaxDomains] = 20;
      if (with_sweep && i % 12 == 3) begin
        u_main.sweep_when_tc[(i / 12) % MaxDomains] = 3;
        u_main.home.confirm_wait[(i / 12) % MaxDomains] = 0;
      end
    end
    for (int d = 0; d < MaxDomains; d++) begin
      u_main.home.rate[d] = 0;
      u_main.home.confirm_release[d] = 1'b1;
    end
    if (with_sweep) begin
      require_key("sweep start", 4);
      require_key("confirm cleared by a sweep start");
    end
    require_key("confirmed_i closes an entry");
    require_key("refused after a peer hold");
    wait_all_idle();
    $display("figure: starts %0d refused %0d cancels %0d actions %0d victims %0d", u_main.home.n_started,
             u_main.home.n_refused, u_main.home.n_cancelled, u_main.home.n_acts, u_main.model.count("victim"));
    foreach (u_main.model.cov[key]) begin
      if (!(key.substr(0, 3) == "act ")) $display("figure: %s: %0d", key, u_main.model.cov[key]);
    end
    require(u_main.home.n_acts > cycles / 40, "too few actions for the random run");
  endtask

  // Waits until the drained ways read mask, at most limit cycles
  task automatic wait_drained(logic [MaxWays-1:0] mask, int limit);
    int n = 0;
    while (u_main.drained !== mask) begin
      tick();
      n++;
      if (n > limit) fail($sformatf("drained_o %b after %0d cycles, %b expected", u_main.drained, limit, mask));
    end
  endtask

  // Domain 1 (ways 3 to 8, ten turns a frame) hands over ways 3 and 4. Six
  // lines sit in them, two in each of three sets, and the first one waits for
  // an open transaction.
  task automatic test_drain();
    int d = 1;
    int set_a = 'h005;
    int set_b = 'h3ff;
    int set_c = 'h200;
    int drained_before;
    wait_init();
    for (int k = 1; k <= 6; k++) set_filter(d, line_of(k, set_a), LC_SF_S);
    set_filter(d, line_of(7, set_b), LC_SF_U);
    set_filter(d, line_of(8, set_b), LC_SF_S);
    set_filter(d, line_of(9, set_c), LC_SF_S);
    set_filter(d, line_of(10, set_c), LC_SF_S);
    set_filter(0, line_of(11, set_a), LC_SF_S);

    // The line of way 3 in set A stays busy until the walk has waited on it
    u_main.home.frozen[d] = 1'b1;
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_LOCAL, line_of(1, set_a)));
    tick(200);
    u_main.drain_set(16'h0018);
    tick(400);
    require(u_main.model.count("drain line busy") > 0, "the walk did not wait on a busy line");
    require(u_main.model.count("drain back-invalidation") == 0, "line taken past a busy one");
    u_main.home.frozen[d] = 1'b0;

    // A peer read into the full set A takes its victim from ways 5 to 8
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_PEER, line_of(12, set_a)));
    wait_drained(16'h0018, 12_000);
    wait_idle(d);
    require(u_main.model.count("victim") > 0, "no victim in set A");
    require(u_main.model.count("drain back-invalidation") == 6, "six lines in ways 3 and 4");
    require_key("drain second line in a set", 3);
    require_key("drain walk done");
    require(u_main.model.way_at(set_a, 3).state == LC_SF_I && u_main.model.way_at(set_a, 4).state == LC_SF_I,
            "lines left in set A");

    // A new draining way restarts the walk, ways already drained stay so
    drained_before = u_main.model.count("drain walk done");
    u_main.drain_set(16'h0038);
    tick(20);
    require(u_main.drained === 16'h0018, "ways 3 and 4 no longer drained");
    wait_drained(16'h0038, 12_000);
    require(u_main.model.count("drain walk done") == drained_before + 1, "second walk not seen");
    require(u_main.model.count("drain back-invalidation") >= 7, "lines of way 5 left");

    // Clearing the drain bits clears the drained ways, and the ways fill again
    u_main.drain_set('0);
    tick(4);
    require(u_main.drained === '0, "drained_o without drain bits");
    for (int k = 20; k <= 23; k++) set_filter(d, line_of(k, set_c), LC_SF_S);
    wait_all_idle();
  endtask

  // Random traffic in every domain while each domain drains and gives back
  // ways in turn
  task automatic test_drain_random();
    wait_init();
    // Low sets, which every restarted walk reaches within a few turns
    for (int d = 0; d < MaxDomains; d++) begin
      setup_random(0, d, seed + 3 * d, 60);
      u_main.home.set_pool[d].delete();
      for (int i = 0; i < 3; i++) u_main.home.set_pool[d].push_back(1 + 5 * i + d);
    end
    for (int i = 0; i < 8; i++) begin
      logic [MaxWays-1:0] bits;
      bits = '0;
      if (i % 4 != 3) begin
        bits[0] = 1'b1;
        bits[3] = i % 2 == 0;
        bits[4] = 1'b1;
        bits[9] = i % 3 != 0;
        bits[13] = 1'b1;
        bits[14] = i % 2 == 1;
      end
      u_main.drain_set(bits);
      tick(12_000);
    end
    for (int d = 0; d < MaxDomains; d++) u_main.home.rate[d] = 0;
    wait_all_idle();
    $display("figure: drain walks %0d, back-invalidations %0d, busy %0d, full %0d, actions %0d",
             u_main.model.count("drain walk done"), u_main.model.count("drain back-invalidation"),
             u_main.model.count("drain line busy"), u_main.model.count("drain table full"), u_main.home.n_acts);
    require_key("drain walk start", 8);
    require_key("drain walk done", 3);
    require_key("drain back-invalidation", 12);
    require_key("drain line busy");
    require(u_main.home.n_acts > 1500, "too few actions for the random run");
  endtask

  // Domain 1 keeps entries open for confirm, and a local write-back with
  // after_peer waits behind a peer hold of its line
  task automatic test_confirm();
    int d = 1;
    int base;
    int refused;
    int slot;
    int orphan_slot;
    int other_slot;
    line_offset_t a = line_of(900, 120);
    line_offset_t b = line_of(901, 121);
    line_offset_t c = line_of(902, 122);
    line_offset_t e = line_of(903, 123);
    wait_init();
    u_main.home.dirty_rate[d] = 100;
    u_main.home.confirm_rate[d] = 100;
    u_main.home.confirm_wait[d] = 100;
    u_main.home.confirm_delay[d] = 40;

    // Dirty peer answer taken as M, then a read and a peer write-back of the line
    set_filter(d, a, LC_SF_U);
    base = u_main.home.n_started;
    refused = u_main.home.n_refused;
    void'(u_main.home.push(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_LOCAL, a));
    wait_confirm_alone(d, a);
    void'(u_main.home.push(d, LC_SF_OP_READ_SHARED, LC_SF_SRC_LOCAL, a));
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, a));
    tick(300);
    require(u_main.model.confirm_alone(u_main.model.entry[d][u_main.model.line_entry(d, a)]),
            "entry of the dirty answer no longer waits on confirm alone");
    require(u_main.home.n_started == base + 1, "a request of a line waiting for its confirmation started");
    require(u_main.home.n_refused >= refused + 4, "requests of a line waiting for its confirmation not offered");
    u_main.home.confirm_release[d] = 1'b1;
    wait_idle(d);
    require(u_main.home.n_started == base + 3, "requests of a confirmed line did not start");
    require_key("confirmed_i closes an entry", 2);
    u_main.home.confirm_release[d] = 1'b0;

    // Local write-back without after_peer beside a peer hold of its line
    slot = u_main.home.free_slot(d, LC_SF_SRC_PEER);
    u_main.home.push_hold(d, slot, c);
    tick(4);
    base = u_main.home.n_started;
    refused = u_main.home.n_refused;
    run_op(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_LOCAL, c);
    require(u_main.home.n_started == base + 1 && u_main.home.n_refused == refused,
            "local write-back without after_peer refused beside a peer hold");
    require_key("local write-back beside a peer hold");

    // With after_peer it waits for the release of the peer hold
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_LOCAL, c, 1'b1, 1'b1, 1'b1, 1'b1));
    tick(300);
    require(u_main.home.n_started == base + 1, "local write-back with after_peer started beside a peer hold");
    require_key("refused after a peer hold", 4);
    u_main.home.push_release(d, slot);
    wait_idle(d);
    require(u_main.home.n_started == base + 2, "local write-back with after_peer did not start after the release");

    // Orphan holds and peer holds of another domain do not count
    orphan_slot = u_main.home.free_slot(d, LC_SF_SRC_ORPHAN);
    other_slot = u_main.home.free_slot(0, LC_SF_SRC_PEER);
    u_main.home.push_hold(d, orphan_slot, e);
    u_main.home.push_hold(0, other_slot, e);
    tick(8);
    refused = u_main.home.n_refused;
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_LOCAL, e, 1'b1, 1'b1, 1'b1, 1'b1));
    wait_idle(d);
    require(u_main.home.n_started == base + 3 && u_main.home.n_refused == refused,
            "local write-back with after_peer refused for an orphan hold or another domain's hold");
    u_main.home.push_release(d, orphan_slot);
    u_main.home.push_release(0, other_slot);
    wait_idle(0);
    wait_idle(d);

    // Peer write-back waiting for its COH_DONE, cleared by a peer reset
    set_filter(d, b, LC_SF_U);
    base = u_main.home.n_started;
    void'(u_main.home.push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, b));
    wait_confirm_alone(d, b);
    void'(u_main.home.push(d, LC_SF_OP_READ_UNIQUE, LC_SF_SRC_LOCAL, b));
    tick(200);
    require(u_main.home.n_started == base + 1, "read of a line waiting for its confirmation started");
    u_main.sweep_when_tc[d] = 3;
    wait_idle(d);
    require(u_main.home.n_started == base + 2, "read did not start after the peer reset");
    require_key("confirm cleared by a sweep start");
    require_key("confirm set", 3);
  endtask

  task automatic test_isolation();
    u_pair.setup("u_pair", seed + 5);
    tick(5);
    for (int d = 0; d < MaxDomains; d++) begin
      u_main.setup("u_main", seed + 10 * d);
      u_pair.setup("u_pair", seed + 10 * d + 5);
      u_main.rst_n = 1'b0;
      u_pair.rst_n = 1'b0;
      u_main.home.shared_ports = 1'b0;
      u_pair.home.shared_ports = 1'b0;
      for (int o = 0; o < MaxDomains; o++) begin
        u_main.home.rng[o] = o == d ? 32'h1234_5677 + d : 32'h2000_0001 + o;
        u_pair.home.rng[o] = o == d ? 32'h1234_5677 + d : 32'h3000_0003 + 7 * o;
        setup_random(0, o, 11, o == d ? 40 : 20);
        setup_random(1, o, 11, o == d ? 40 : 80);
      end
      tick(3);
      pair_checks = 0;
      compare_domain = d;
      while (u_main.model.init_state() != 2) tick();
      tick(3000);
      u_pair.sweep_when_tc[(d + 1) % MaxDomains] = 3;
      tick(3000);
      compare_domain = -1;
      $display("figure: domain %0d starts %0d and %0d", d, u_main.home.n_started, u_pair.home.n_started);
      require(pair_checks > 9000, "paired comparison did not run");
      require(u_main.home.n_acts > 100, "too few actions in the paired run");
    end
  endtask

  initial begin
    string name;
    cycle = 0;
    compare_domain = -1;
    hold_rate = 0;
    watchdog = 150_000;
    if (!$value$plusargs("test=%s", name)) name = "sf_random_1";
    pair_on = name == "sf_isolation";
    // A repeat of a random test from another initial state may run shorter
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test_name = name;
    time_rng = seed;
    u_main.setup("u_main", seed);
    case (name)
      "sf_init": test_init();
      "sf_decision_local": test_decision_local();
      "sf_decision_peer": test_decision_peer();
      "sf_busy_full": test_busy_full();
      "sf_victim": test_victim();
      "coh_victim_busy": test_victim_busy();
      "coh_filter_back_to_back": test_back_to_back();
      "sf_sweep": begin
        watchdog = 100_000;
        test_sweep();
      end
      "sf_isolation": test_isolation();
      "sf_confirm": test_confirm();
      "sf_packed_words": test_packed_words();
      "sf_drain": test_drain();
      "sf_drain_random": begin
        hold_rate = 2;
        watchdog = 200_000;
        test_drain_random();
      end
      "coh_answer_buffers_full": test_answer_buffers_full();
      "sf_answer_buffers": begin
        watchdog = 100_000;
        test_answer_buffers();
      end
      "sf_random_1", "sf_random_2", "sf_random_3", "sf_random_4": begin
        hold_rate = 2;
        test_random(random_cycles > 0 ? random_cycles : 40_000, 1'b0);
      end
      "sf_random_crowded": begin
        hold_rate = 2;
        watchdog = 200_000;
        test_random(random_cycles > 0 ? random_cycles : 60_000, 1'b0, 1'b1);
      end
      "sf_random_sweep": begin
        hold_rate = 2;
        watchdog = 200_000;
        test_random(random_cycles > 0 ? random_cycles : 60_000, 1'b1);
      end
      default: fail($sformatf("unknown test %s", name));
    endcase
    $display("figure: %0d cycles, %0d checked cycles", cycle, u_main.checks);
    require(u_main.checks > 1000, "scoreboard did not run");
    $display("TEST PASSED %s", name);
    $finish;
  end

endmodule
