// Link layer testbench top

`define LC_SYS(sys, member) ((sys) == 0 ? u_main.member : u_pair.member)

module tb_link;
  import lc_pkg::*;
  import lc_link_tb_pkg::*;

  localparam int unsigned Delay = 16;
  localparam int unsigned DrainLimit = 8000;

  logic clk;
  logic main_rst_n;
  logic pair_rst_n;
  string test_name;
  int unsigned seed;
  longint unsigned cycle;
  longint unsigned watchdog;
  bit ended;

  // Cycles from reset release to UP, per die
  longint unsigned up_at[2];

  // Paired comparison of one domain, -1 when off
  int compare_domain;

  lc_link_tb_system #(
      .Delay(Delay)
  ) u_main (
      .clk_i (clk),
      .rst_ni(main_rst_n)
  );

  lc_link_tb_system #(
      .Delay(Delay)
  ) u_pair (
      .clk_i (clk),
      .rst_ni(pair_rst_n)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Result line
  task automatic end_test();
    if (ended) return;
    ended = 1'b1;
    if (failures != 0) begin
      $display("TEST FAILED %s: %s", test_name, failure);
      $fatal(1, "%s failed", test_name);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  endtask

  always @(negedge clk) begin
    if (failures != 0) end_test();
    if (cycle > watchdog && !ended) begin
      fail($sformatf("watchdog expired at cycle %0d", cycle));
      end_test();
    end
  end

  function automatic void check(bit condition, string text);
    if (!condition) fail(text);
  endfunction

  task automatic step(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Slots owned by one domain in the default schedule
  function automatic bit [15:0] slots_of(int unsigned domain);
    lc_tables_t t;
    bit [15:0] mask;
    t = lc_default_tables();
    for (int s = 0; s < 16; s++) mask[s] = t.slot_owner[s] == domain;
    return mask;
  endfunction

  function automatic int unsigned slot_count(int unsigned domain);
    return $countones(slots_of(domain));
  endfunction

  function automatic bit both_up(int sys);
    return `LC_SYS(sys, link_state[0]) == LC_LINK_UP && `LC_SYS(sys, link_state[1]) == LC_LINK_UP;
  endfunction

  // Control of one system
  task automatic set_rates(int sys, int unsigned die, int unsigned domain,
                           int unsigned request_rate, int unsigned response_rate);
    if (sys == 0) u_main.set_rates(die, domain, request_rate, response_rate);
    else u_pair.set_rates(die, domain, request_rate, response_rate);
  endtask

  // Half of each domain's slot capacity, or every rotation cycle at full load
  task automatic load(int sys, bit full);
    for (int die = 0; die < 2; die++)
      for (int d = 0; d < MaxDomains; d++)
        if (full) set_rates(sys, die, d, 256, 256);
        else set_rates(sys, die, d, 5 * slot_count(d), 5 * slot_count(d));
  endtask

  task automatic stop_traffic(int sys);
    for (int die = 0; die < 2; die++)
      for (int d = 0; d < MaxDomains; d++) set_rates(sys, die, d, 0, 0);
  endtask

  // Reset, then wait for both dies to reach UP
  task automatic power_up(bit pair, int unsigned limit);
    main_rst_n = 1'b0;
    u_main.die_rst_n = 2'b11;
    if (pair) begin
      pair_rst_n = 1'b0;
      u_pair.die_rst_n = 2'b11;
    end
    step(4);
    main_rst_n = 1'b1;
    if (pair) pair_rst_n = 1'b1;
    up_at = '{0, 0};
    for (int unsigned i = 1; i <= limit; i++) begin
      step(1);
      for (int die = 0; die < 2; die++)
      if (up_at[die] == 0 && u_main.link_state[die] == LC_LINK_UP) up_at[die] = i;
      if (both_up(0) && (!pair || both_up(1))) begin
        step(4);
        return;
      end
    end
    fail($sformatf(
         "link not UP %0d cycles after reset (states %0d and %0d)",
         limit,
         u_main.link_state[0],
         u_main.link_state[1]
         ));
    step(1);
  endtask

  task automatic wait_up(int sys, int unsigned limit, string what);
    for (int unsigned i = 0; i < limit; i++) begin
      if (both_up(sys)) return;
      step(1);
    end
    fail($sformatf("link not back UP within %0d cycles %s", limit, what));
    step(1);
  endtask

  // Stop the producers and wait until every accepted packet is delivered
  task automatic drain(bit pair);
    stop_traffic(0);
    if (pair) stop_traffic(1);
    for (int unsigned i = 0; i < DrainLimit; i++) begin
      if (u_main.outstanding() == 0 && u_main.offers_pending() == 0 &&
          (!pair || (u_pair.outstanding() == 0 && u_pair.offers_pending() == 0)))
        return;
      step(1);
    end
    for (int sys = 0; sys < (pair ? 2 : 1); sys++)
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < MaxDomains; d++) begin
          lc_link_tb_board b;
          b = `LC_SYS(sys, board[die][d]);
          if (b.queue.size() != 0) begin
            string run;
            run = "";
            if (sys != 0) run = "paired run: ";
            fail($sformatf(
                 "%s%0d packets of die %0d domain %0d never delivered (first id %0d, accepted at %0d)",
                 run,
                 b.queue.size(),
                 die,
                 d,
                 packet_id(
                     b.queue[0].item.pkt
                 ),
                 b.queue[0].cycle
                 ));
          end
        end
    if (failures == 0) fail("offers still pending after the drain");
    step(1);
  endtask

  // Packets delivered in both directions
  function automatic int unsigned delivered_total(int sys);
    int unsigned total;
    total = 0;
    for (int die = 0; die < 2; die++)
    for (int d = 0; d < MaxDomains; d++) total += `LC_SYS(sys, board[die][d].delivered);
    return total;
  endfunction

  // Every slot the PHY corrupted while both dies were UP is counted once for its owner
  task automatic check_crc_counts(int sys);
    int unsigned expected[2][MaxDomains];
    lc_link_tb_hit_t hits[$];
    hits = `LC_SYS(sys, u_phy.hits);
    foreach (expected[die, d]) expected[die][d] = 0;
    foreach (hits[i]) if (hits[i].up) expected[1-hits[i].dir][hits[i].owner]++;
    for (int die = 0; die < 2; die++)
      for (int d = 0; d < MaxDomains; d++)
        check(`LC_SYS(sys, crc_errors[die][d]) == expected[die][d], $sformatf(
              "die %0d counted %0d CRC errors in domain %0d, %0d slots were corrupted",
              die,
              `LC_SYS(sys, crc_errors[die][d]),
              d,
              expected[die][d]
              ));
  endtask

  // Die 1 holds its calendar at most once, for at most 79 cycles, per bring-up
  task automatic check_hold(int unsigned periods, int unsigned cycles, string what);
    check(
        u_main.hold_periods[1] - periods <= 1 && u_main.hold_cycles[1] - cycles <= FrameCycles - 1,
        $sformatf(
        "die 1 held its calendar %0d times for %0d cycles %s",
        u_main.hold_periods[1] - periods,
        u_main.hold_cycles[1] - cycles,
        what
        ));
  endtask

  function automatic string per_domain(int unsigned values[MaxDomains]);
    return $sformatf("%0d %0d %0d %0d", values[0], values[1], values[2], values[3]);
  endfunction

  // Phase and epoch of the two transmit frames whenever both dies are UP
  always @(negedge clk) begin
    if (main_rst_n && u_main.die_rst_n == 2'b11 && both_up(0)) begin
      int unsigned f0;
      int unsigned f1;
      f0 = u_main.time_now[0].frame_cycle;
      f1 = u_main.time_now[1].frame_cycle;
      if ((f0 + FrameCycles - f1) % FrameCycles != Delay)
        fail($sformatf(
             "frame phase %0d, expected %0d (die 0 at %0d, die 1 at %0d)",
             (f0 + FrameCycles - f1) % FrameCycles,
             Delay,
             f0,
             f1
             ));
      else if (u_main.time_now[1].epoch != u_main.time_now[0].epoch - (f0 < Delay ? 1 : 0))
        fail($sformatf(
             "epochs disagree: die 0 %0d at frame cycle %0d, die 1 %0d",
             u_main.time_now[0].epoch,
             f0,
             u_main.time_now[1].epoch
             ));
    end
  end

  // Paired runs: the compared domain's trace is the same cycle for cycle
  always @(negedge clk) begin
    if (compare_domain >= 0 && main_rst_n && pair_rst_n) begin
      int unsigned d;
      d = compare_domain;
      for (int die = 0; die < 2; die++) begin
        bit a_rx;
        bit b_rx;
        a_rx = u_main.rx_valid[die] && u_main.rx_pkt[die].domain == d;
        b_rx = u_pair.rx_valid[die] && u_pair.rx_pkt[die].domain == d;
        // Line data is part of the delivery only for data packets
        if (a_rx != b_rx || (a_rx && (u_main.rx_pkt[die].pkt != u_pair.rx_pkt[die].pkt ||
            (is_data_opcode(
                u_main.rx_pkt[die].pkt.opcode
            ) && u_main.rx_pkt[die].data != u_pair.rx_pkt[die].data))))
          fail($sformatf(
               "domain %0d delivery at die %0d differs at cycle %0d (%0d id %0d against %0d id %0d)",
               d,
               die,
               cycle,
               a_rx,
               packet_id(
                   u_main.rx_pkt[die].pkt
               ),
               b_rx,
               packet_id(
                   u_pair.rx_pkt[die].pkt
               )
               ));
        for (int p = 0; p < 2; p++)
        if (u_main.prod_ready[die][p][d] != u_pair.prod_ready[die][p][d])
          fail($sformatf(
               "domain %0d producer %0d ready at die %0d differs at cycle %0d", d, p, die, cycle));
        if (u_main.time_now[die] != u_pair.time_now[die] ||
            u_main.link_state[die] != u_pair.link_state[die])
          fail($sformatf("die %0d time or link state differs at cycle %0d", die, cycle));
        else if (u_main.link_state[die] == LC_LINK_UP && u_main.time_now[die].run &&
                 u_main.tables[die].slot_owner[u_main.time_now[die].slot] == d &&
                 u_main.phy_tx[die] != u_pair.phy_tx[die])
          fail($sformatf(
               "domain %0d slot %0d beat %0d from die %0d differs at cycle %0d",
               d,
               u_main.time_now[die].slot,
               u_main.time_now[die].beat,
               die,
               cycle
               ));
        if (u_main.crc_error[die][d] != u_pair.crc_error[die][d])
          fail($sformatf(
               "domain %0d CRC error report at die %0d differs at cycle %0d", d, die, cycle));
      end
    end
  end

  // Tests

  task automatic test_bringup();
    power_up(0, 4000);
    check(u_main.status[0].session == 1 && u_main.status[1].session == 1, $sformatf(
          "sessions %0d and %0d after the first bring-up, expected 1",
          u_main.status[0].session,
          u_main.status[1].session
          ));
    for (int die = 0; die < 2; die++) begin
      check(u_main.status[die].rx_locked, $sformatf("die %0d not locked in UP", die));
      check(!u_main.status[die].schedule_mismatch, $sformatf("die %0d reports a mismatch", die));
      check(u_main.session_starts[die] == 1, $sformatf(
            "die %0d started %0d sessions", die, u_main.session_starts[die]));
    end
    check_hold(0, 0, "at the first bring-up");
    load(0, 0);
    step(3000);
    drain(0);
    for (int die = 0; die < 2; die++) begin
      check(u_main.link_state[die] == LC_LINK_UP, $sformatf("die %0d left UP", die));
      check(u_main.link_down_count[die] == 0, $sformatf("die %0d counted a link down", die));
      check(u_main.monitor[die].checked_slots > 400, $sformatf("die %0d: too few slots checked", die
            ));
      for (int d = 0; d < MaxDomains; d++)
      check(u_main.crc_errors[die][d] == 0, $sformatf("die %0d domain %0d CRC errors", die, d));
    end
    check(delivered_total(0) > 200, "too little traffic delivered");
    $display(
        "figure: UP at cycles %0d (die 0) and %0d (die 1) after reset, phase %0d, die 1 held %0d cycles",
        up_at[0], up_at[1],
        (u_main.time_now[0].frame_cycle + FrameCycles - u_main.time_now[1].frame_cycle) % FrameCycles,
        u_main.hold_cycles[1]);
    $display("figure: %0d training slots checked, %0d packets delivered",
             u_main.monitor[0].train_slots + u_main.monitor[1].train_slots, delivered_total(0));

    // Slots 0 and 1 of the start frame are decided in TRAIN, and every later slot is normal
    check(u_main.monitor[0].late_train == 2 && u_main.monitor[1].late_train == 2, $sformatf(
          "dies 0 and 1 sent %0d and %0d training slots at the start of UP, expected 2",
          u_main.monitor[0].late_train,
          u_main.monitor[1].late_train
          ));
  endtask

  task automatic test_random_errors();
    int unsigned replays[MaxDomains];
    power_up(0, 4000);
    load(0, 1);
    step(1000);
    u_main.u_phy.random_at(0, 20000, 250, seed * 2 + 1);
    u_main.u_phy.random_at(1, 20000, 250, seed * 2 + 2);
    step(60000);
    u_main.u_phy.clear_errors();
    step(500);
    drain(0);
    check_crc_counts(0);
    for (int die = 0; die < 2; die++)
      check(u_main.link_down_count[die] == 0, $sformatf("die %0d went down", die));
    check(u_main.u_phy.hits.size() > 100, "too few errors injected");
    foreach (replays[d]) replays[d] = u_main.replays[0][d] + u_main.replays[1][d];
    $display("figure: %0d slots corrupted, %0d packets delivered, rewinds per domain %s",
             u_main.u_phy.hits.size(), delivered_total(0), per_domain(replays));
  endtask

  task automatic aim_and_wait(int unsigned dir, int unsigned count, bit [15:0] slot_mask,
                              bit [11:0] ctrl_mask, bit [11:0] ctrl_value, int unsigned beat,
                              int unsigned bit_index, int unsigned limit, string what);
    u_main.u_phy.aim_at(dir, count, slot_mask, ctrl_mask, ctrl_value, beat, bit_index);
    for (int unsigned i = 0; i < limit; i++) begin
      if (u_main.u_phy.aimed_left(dir) == 0) return;
      step(1);
    end
    fail($sformatf("no %s slot from die %0d to corrupt within %0d cycles", what, dir, limit));
    step(1);
  endtask

  localparam bit [11:0] KindMask = 12'hC00;

  function automatic bit [11:0] kind_value(lc_slot_kind_e kind);
    return {kind, 10'd0};
  endfunction

  task automatic test_error_kinds();
    int unsigned kinds[4];
    lc_link_tb_hit_t hits[$];
    u_main.u_phy.aim_at(0, 3, 16'hFFFF, KindMask, kind_value(LC_SLOT_TRAIN), 0, 101);
    u_main.u_phy.aim_at(1, 3, 16'hFFFF, KindMask, kind_value(LC_SLOT_TRAIN), 3, 17);
    power_up(0, 6000);
    for (int dir = 0; dir < 2; dir++)
      check(u_main.u_phy.aimed_left(dir) == 0, $sformatf(
            "training errors from die %0d not all injected", dir));
    check_crc_counts(0);
    load(0, 0);
    step(1000);
    for (int k = 0; k < 3; k++) begin
      lc_slot_kind_e kind;
      kind = lc_slot_kind_e'(k);
      for (int dir = 0; dir < 2; dir++) begin
        aim_and_wait(dir, 3, 16'hFFFF, KindMask, kind_value(kind), k == 2 ? 2 : 0, 40 + k, 3000,
                     kind.name());
        step(300);
      end
    end
    step(1000);
    drain(0);
    check_crc_counts(0);
    hits  = u_main.u_phy.hits;
    kinds = '{0, 0, 0, 0};
    foreach (hits[i]) kinds[hits[i].ctrl[11:10]]++;
    check(kinds[0] == 6 && kinds[1] == 6 && kinds[2] == 6 && kinds[3] == 6, $sformatf(
          "corrupted slots by kind %s, expected 6 of each", per_domain(kinds)));
    for (int die = 0; die < 2; die++)
      check(u_main.link_down_count[die] == 0, $sformatf("die %0d went down", die));
    check(
        u_main.replays[0][0] + u_main.replays[0][1] + u_main.replays[0][2] + u_main.replays[0][3] > 0 &&
          u_main.replays[1][0] + u_main.replays[1][1] + u_main.replays[1][2] + u_main.replays[1][3] > 0,
        "no rewind after header and data errors");
    $display("figure: corrupted slots null %0d header %0d data %0d training %0d", kinds[0],
             kinds[1], kinds[2], kinds[3]);
  endtask

  task automatic test_lost_nak();
    lc_link_tb_hit_t hits[$];
    longint unsigned error_cycle;
    int unsigned ids[$];
    int unsigned timeout;
    bit nak_hit;
    power_up(0, 4000);
    timeout = u_main.tables[0].replay_timeout;
    load(0, 0);
    set_rates(0, 0, 2, 40, 40);
    set_rates(0, 1, 2, 40, 40);
    step(1000);
    u_main.u_phy.aim_at(1, 1, slots_of(2), 12'h001, 12'h001, 0, 0);
    aim_and_wait(0, 1, slots_of(2), KindMask, kind_value(LC_SLOT_HEADER), 1, 9, 2000, "header");
    step(1200);
    check(u_main.u_phy.aimed_left(1) == 0, "no nak from die 1 to corrupt");
    drain(0);
    hits = u_main.u_phy.hits;
    nak_hit = 1'b0;
    error_cycle = 0;
    foreach (hits[i]) begin
      if (hits[i].dir == 0) error_cycle = hits[i].cycle;
      if (hits[i].dir == 1 && hits[i].ctrl[0] && hits[i].owner == 2) nak_hit = 1'b1;
    end
    check(nak_hit, "the corrupted reverse slot did not carry a nak");
    foreach (u_main.monitor[0].first_cycle[key])
      if (u_main.monitor[0].first_cycle[key] == error_cycle && key >> IdWidth == 2)
        ids.push_back(key & ((1 << IdWidth) - 1));
    check(ids.size() != 0, "no packet found in the corrupted slot");
    foreach (ids[i]) begin
      longint unsigned late;
      late = u_main.board[0][2].delivered_at[ids[i]] - error_cycle;
      check(late >= timeout && late <= timeout + 160, $sformatf(
            "packet %0d of the corrupted slot delivered %0d cycles after it was sent, expected %0d to %0d",
            ids[i],
            late,
            timeout,
            timeout + 160
            ));
      if (i == 0)
        $display("figure: lost nak recovered, corrupted slot delivered %0d cycles later", late);
    end
    check(u_main.replays[0][2] >= 1, "die 0 never rewound domain 2");
    check(u_main.crc_errors[1][2] == 1 && u_main.crc_errors[0][2] == 1, $sformatf(
          "CRC errors in domain 2: die 0 %0d, die 1 %0d, expected 1 each",
          u_main.crc_errors[0][2],
          u_main.crc_errors[1][2]
          ));
  endtask

  // REPLAY_TIMEOUT of 0 on both dies. The first slot of domain 1 from die 0
  // fails, and so does its first resend, which leaves the receiver waiting
  // with its one nak spent. Only the timeout rewinds the domain, and with a
  // timeout of 0 it rewinds as soon as a slot is unacknowledged.
  task automatic test_replay_zero();
    lc_link_tb_hit_t hits[$];
    int unsigned ids[$];
    for (int die = 0; die < 2; die++) u_main.tables[die].replay_timeout = '0;
    u_main.stream[0][1].data_share = '{0, 0};
    power_up(0, 4000);
    load(0, 0);
    set_rates(0, 0, 1, 0, 0);
    step(1000);

    // Domain 1 of die 0 starts here, so its first slot has seq 0 and only
    // header slots carry seq 0 until the numbers wrap
    set_rates(0, 0, 1, 5 * slot_count(1), 5 * slot_count(1));
    aim_and_wait(0, 2, slots_of(1), 12'hFC0, {2'(LC_SLOT_HEADER), 4'd0, 6'd0}, 1, 21, 3000,
                 "domain 1 header with seq 0");
    step(2000);
    drain(0);

    hits = u_main.u_phy.hits;
    check(hits.size() == 2, $sformatf("%0d slots corrupted, expected 2", hits.size()));
    if (hits.size() == 2) begin
      foreach (u_main.monitor[0].first_cycle[key])
        if (u_main.monitor[0].first_cycle[key] == hits[0].cycle && key >> IdWidth == 1)
          ids.push_back(key & ((1 << IdWidth) - 1));
      check(ids.size() != 0, "no packet found in the first corrupted slot");
      foreach (ids[i]) begin
        longint unsigned delivered;
        if (!u_main.board[0][1].delivered_at.exists(ids[i])) begin
          fail($sformatf("packet %0d of the corrupted slot never delivered", ids[i]));
          continue;
        end
        delivered = u_main.board[0][1].delivered_at[ids[i]];
        check(delivered > hits[1].cycle && delivered <= hits[1].cycle + 160, $sformatf(
              "packet %0d of the corrupted slot delivered %0d cycles after its resend failed, expected 1 to 160",
              ids[i],
              longint'(delivered) - longint'(hits[1].cycle)
              ));
        if (i == 0)
          $display("figure: slot resent after two failures, delivered %0d cycles after the second",
                   delivered - hits[1].cycle);
      end
    end
    check_crc_counts(0);
    for (int die = 0; die < 2; die++) begin
      check(u_main.link_down_count[die] == 0, $sformatf("die %0d went down", die));
      for (int d = 0; d < MaxDomains; d++)
        check(u_main.replays[die][d] > 0, $sformatf(
              "die %0d never rewound domain %0d with a replay timeout of 0", die, d));
    end
    $display("figure: rewinds of die 0 %s, of die 1 %s", per_domain(u_main.replays[0]),
             per_domain(u_main.replays[1]));
  endtask

  task automatic test_seq_wrap();
    int unsigned wraps[2][MaxDomains];
    power_up(0, 4000);
    load(0, 1);
    step(1500);
    for (int dir = 0; dir < 2; dir++) begin
      aim_and_wait(dir, 1, 16'hFFFF, 12'hFC0, {2'(LC_SLOT_HEADER), 4'd15, 6'd0}, 0, 70, 4000,
                   "header with seq 15");
      step(400);
      aim_and_wait(dir, 1, 16'hFFFF, 12'hFC0, {2'(LC_SLOT_DATA), 4'd0, 6'd0}, 2, 3, 4000,
                   "data with seq 0");
      step(400);
      aim_and_wait(dir, 1, 16'hFFFF, 12'hFC0, {2'(LC_SLOT_DATA), 4'd15, 6'd0}, 4, 127, 4000,
                   "data with seq 15");
      step(400);
      aim_and_wait(dir, 1, 16'hFFFF, 12'hFC0, {2'(LC_SLOT_HEADER), 4'd0, 6'd0}, 1, 64, 4000,
                   "header with seq 0");
      step(400);
      aim_and_wait(dir, 2, 16'hFFFF, 12'hFC0, {2'(LC_SLOT_HEADER), 4'd14, 6'd0}, 0, 90, 4000,
                   "header with seq 14");
      step(400);
    end
    step(3000);
    drain(0);
    check_crc_counts(0);
    for (int die = 0; die < 2; die++)
      for (int d = 0; d < MaxDomains; d++) begin
        wraps[die][d] = u_main.monitor[die].wraps[d];
        check(
            wraps[die][d] >= 4, $sformatf(
            "die %0d domain %0d wrapped its sequence numbers only %0d times", die, d, wraps[die][d]
            ));
      end
    $display("figure: sequence wraps die 0 %s, die 1 %s, %0d slots corrupted", per_domain(wraps[0]
             ), per_domain(wraps[1]), u_main.u_phy.hits.size());
  endtask

  task automatic test_replay_full();
    power_up(0, 4000);
    load(0, 0);
    set_rates(0, 0, 2, 256, 256);
    set_rates(0, 1, 2, 0, 0);
    step(1000);
    // A slot index may not fail in two frames in a row, so the acks are held
    // back by losing a slot and the nak that asks for it, as in
    // link_lost_nak. Die 1 then acknowledges nothing of domain 2 until the
    // replay timeout, and die 0 fills its window.
    u_main.u_phy.aim_at(1, 1, slots_of(2), 12'h001, 12'h001, 0, 0);
    aim_and_wait(0, 1, slots_of(2), KindMask, kind_value(LC_SLOT_HEADER), 1, 120, 3000,
                 "domain 2 header");
    step(1500);
    check(u_main.u_phy.aimed_left(1) == 0, "no nak from die 1 to corrupt");
    drain(0);
    check(u_main.monitor[0].nulls_full[2] > 0, "die 0 sent no null slot with its window full");
    check(u_main.window_full_cycles[0][2] > 0, "die 0 never reported domain 2's window full");
    check(u_main.replays[0][2] > 0, "die 0 never rewound domain 2");
    check_crc_counts(0);
    $display("figure: domain 2 sent %0d null slots with 8 unacknowledged, %0d resent slots",
             u_main.monitor[0].nulls_full[2], u_main.monitor[0].resends[2]);
  endtask

  task automatic test_retrain();
    int unsigned session;
    int unsigned periods;
    int unsigned cycles;
    power_up(0, 4000);
    session = u_main.status[0].session;
    u_main.offer_when_down = 1'b1;
    load(0, 1);
    step(2000);
    periods = u_main.hold_periods[1];
    cycles  = u_main.hold_cycles[1];
    u_main.u_phy.drop_ready(2'b11, 300);
    step(400);
    wait_up(0, 6000, "after the PHY drop");
    check_hold(periods, cycles, "after the PHY drop");
    periods = u_main.hold_periods[1];
    cycles  = u_main.hold_cycles[1];
    step(2000);
    u_main.retrain[1] = 1'b1;
    step(1);
    u_main.retrain[1] = 1'b0;
    step(50);
    check(u_main.link_state[1] != LC_LINK_UP, "CTRL.retrain did not take die 1 out of UP");
    wait_up(0, 6000, "after the retrain");
    check_hold(periods, cycles, "after the retrain");
    step(2000);
    drain(0);
    for (int die = 0; die < 2; die++) begin
      check(u_main.session_starts[die] == 1, $sformatf(
            "die %0d started %0d sessions, expected the first to resume",
            die,
            u_main.session_starts[die]
            ));
      check(u_main.status[die].session == session, $sformatf(
            "die %0d session %0d, expected %0d", die, u_main.status[die].session, session));
      check(u_main.link_down_count[die] == 2, $sformatf(
            "die %0d counted %0d link downs, expected 2", die, u_main.link_down_count[die]));
    end
    $display(
        "figure: two retrains resumed session %0d, %0d packets delivered, %0d stale slots in TRAIN",
        session, delivered_total(0), u_main.monitor[0].stale_train + u_main.monitor[1].stale_train);
  endtask

  // Reset one die alone in mid-traffic and check the new session
  task automatic fresh_peer(int unsigned die);
    int unsigned survivor;
    int unsigned session;
    int unsigned starts[2];
    int unsigned fresh_before[2][MaxDomains];
    int unsigned periods;
    int unsigned cycles;
    survivor = 1 - die;
    periods  = u_main.hold_periods[1];
    cycles   = u_main.hold_cycles[1];
    session  = u_main.status[survivor].session;
    starts   = u_main.session_starts;
    step(1500);
    u_main.die_rst_n[die] = 1'b0;
    step(40);
    u_main.die_rst_n[die] = 1'b1;
    step(200);
    wait_up(0, 8000, $sformatf("after the reset of die %0d", die));
    check_hold(periods, cycles, $sformatf("after the reset of die %0d", die));
    for (int d = 0; d < 2; d++)
      for (int domain = 0; domain < MaxDomains; domain++)
        fresh_before[d][domain] = u_main.monitor[d].fresh[domain];
    step(2000);
    check(u_main.session_starts[survivor] == starts[survivor] + 1, $sformatf(
          "die %0d started %0d sessions after the reset of die %0d, expected one",
          survivor,
          u_main.session_starts[survivor] - starts[survivor],
          die
          ));
    check(u_main.session_starts[die] >= 1, $sformatf("die %0d started no session", die));
    check(
        u_main.status[survivor].session == 8'(session + 1) &&
          u_main.status[die].session == 8'(session + 1),
        $sformatf(
        "sessions %0d and %0d after the reset of die %0d, expected both %0d",
        u_main.status[0].session,
        u_main.status[1].session,
        die,
        8'(session + 1)
        ));
    for (int d = 0; d < 2; d++)
      for (int domain = 0; domain < MaxDomains; domain++)
        check(u_main.monitor[d].fresh[domain] > fresh_before[d][domain], $sformatf(
              "die %0d domain %0d sent nothing in the new session", d, domain));
  endtask

  task automatic test_fresh_peer();
    int unsigned dropped;
    power_up(0, 4000);
    u_main.offer_when_down = 1'b1;
    load(0, 1);
    fresh_peer(1);
    fresh_peer(0);
    drain(0);
    dropped = 0;
    for (int die = 0; die < 2; die++)
      for (int d = 0; d < MaxDomains; d++) dropped += u_main.board[die][d].dropped;
    check(dropped > 0, "no traffic was dropped by the new sessions");
    $display("figure: sessions %0d and %0d, %0d packets dropped with old sessions, %0d delivered",
             u_main.status[0].session, u_main.status[1].session, dropped, delivered_total(0));
  endtask

  // Cycle each die left UP and cycle of its timeout report
  longint unsigned left_up[2];
  longint unsigned timed_out[2];
  logic [1:0] was_up;

  always @(negedge clk) begin
    for (int die = 0; die < 2; die++) begin
      if (was_up[die] && u_main.link_state[die] != LC_LINK_UP) left_up[die] = cycle;
      if (u_main.session_timeout[die]) timed_out[die] = cycle;
      was_up[die] = u_main.link_state[die] == LC_LINK_UP;
    end
  end

  task automatic test_timeout();
    int unsigned session;
    int unsigned limit;
    limit = 3000;
    for (int die = 0; die < 2; die++) u_main.tables[die].linkdown_timeout = 24'(limit);
    power_up(0, 4000);
    session = u_main.status[0].session;
    u_main.offer_when_down = 1'b1;
    load(0, 1);
    step(2000);
    timed_out = '{0, 0};
    u_main.u_phy.drop_ready(2'b11, limit + 1000);
    step(limit + 200);
    for (int die = 0; die < 2; die++) begin
      check(u_main.session_timeouts[die] == 1, $sformatf(
            "die %0d reported %0d timeouts", die, u_main.session_timeouts[die]));
      check(
          timed_out[die] >= left_up[die] + limit - 1 && timed_out[die] <= left_up[die] + limit + 2,
          $sformatf(
          "die %0d timed out %0d cycles after leaving UP, expected %0d",
          die,
          timed_out[die] - left_up[die],
          limit
          ));
    end
    // The link comes back in the same session, and replay delivers every
    // packet accepted before and during the outage
    wait_up(0, 8000, "after the timeout");
    step(2000);
    drain(0);
    for (int die = 0; die < 2; die++) begin
      check(u_main.session_starts[die] == 1, $sformatf(
            "die %0d started %0d sessions, expected the first to resume",
            die,
            u_main.session_starts[die]
            ));
      check(u_main.status[die].session == session, $sformatf(
            "die %0d session %0d after the timeout, expected %0d",
            die,
            u_main.status[die].session,
            session
            ));
      for (int d = 0; d < MaxDomains; d++)
        check(u_main.board[die][d].dropped == 0, $sformatf(
              "die %0d domain %0d dropped %0d packets across the timeout",
              die,
              d,
              u_main.board[die][d].dropped
              ));
    end
    $display("figure: timeout reported %0d and %0d cycles after leaving UP, session %0d resumed, %0d delivered",
             timed_out[0] - left_up[0], timed_out[1] - left_up[1], u_main.status[0].session,
             delivered_total(0));
  endtask

  task automatic test_schedule_mismatch();
    bit ever_up;
    u_main.tables[1].slot_owner[0] = 2'd1;
    u_main.tables[1].slot_owner[1] = 2'd0;
    u_main.offer_when_down = 1'b1;
    load(0, 0);
    main_rst_n = 1'b0;
    u_main.die_rst_n = 2'b11;
    step(4);
    main_rst_n = 1'b1;
    ever_up = 1'b0;
    for (int i = 0; i < 6000; i++) begin
      step(1);
      if (u_main.link_state[0] == LC_LINK_UP || u_main.link_state[1] == LC_LINK_UP) ever_up = 1;
    end
    check(!ever_up, "link reached UP with different schedules");
    for (int die = 0; die < 2; die++) begin
      check(u_main.link_state[die] == LC_LINK_TRAIN, $sformatf(
            "die %0d in state %0d, expected TRAIN", die, u_main.link_state[die]));
      check(u_main.status[die].schedule_mismatch, $sformatf(
            "die %0d does not report schedule_mismatch", die));
      check(u_main.status[die].rx_locked, $sformatf("die %0d not locked to training", die));
      check(u_main.deliveries[die] == 0, $sformatf("die %0d delivered packets", die));
    end
    $display("figure: %0d training slots checked, mismatch reported by both dies",
             u_main.monitor[0].train_slots + u_main.monitor[1].train_slots);
  endtask

  // Two errors on slot 6 from die 0 in consecutive frames take the link down
  // once. It trains again, the session resumes and nothing is lost.
  task automatic test_slot_repeat();
    int unsigned session;
    power_up(0, 4000);
    session = u_main.status[0].session;
    u_main.offer_when_down = 1'b1;
    load(0, 1);
    step(2000);
    check(u_main.link_down_count[0] == 0 && u_main.link_down_count[1] == 0,
          "link down before the errors");
    u_main.u_phy.flip_bit(0, 6, 1, 7);
    u_main.u_phy.flip_bit(0, 6, 2, 9);
    step(400);
    check(u_main.u_phy.hits.size() == 2, $sformatf(
          "%0d slots corrupted, expected 2", u_main.u_phy.hits.size()));
    if (u_main.u_phy.hits.size() == 2)
      check(u_main.u_phy.hits[1].cycle == u_main.u_phy.hits[0].cycle + FrameCycles, $sformatf(
            "errors %0d cycles apart, expected one frame",
            u_main.u_phy.hits[1].cycle - u_main.u_phy.hits[0].cycle));
    check(u_main.link_down_count[1] == 1, $sformatf(
          "die 1 counted %0d link downs after slot 6 failed twice, expected 1",
          u_main.link_down_count[1]));
    wait_up(0, 6000, "after the repeated slot error");
    step(2000);
    drain(0);
    for (int die = 0; die < 2; die++) begin
      check(u_main.link_down_count[die] == 1, $sformatf(
            "die %0d counted %0d link downs, expected 1", die, u_main.link_down_count[die]));
      check(u_main.session_starts[die] == 1, $sformatf(
            "die %0d started %0d sessions, expected the first to resume",
            die,
            u_main.session_starts[die]
            ));
      check(u_main.status[die].session == session, $sformatf(
            "die %0d session %0d, expected %0d", die, u_main.status[die].session, session));
    end
    $display("figure: slot 6 failed in two frames, one link down, %0d packets delivered",
             delivered_total(0));
  endtask

  // A schedule that differs in slot 10 only, set on die 0 while the link is
  // up, takes the link down, training reports the mismatch on both dies, and
  // the same schedule on die 1 brings the session back
  task automatic test_slot_schedule();
    int unsigned session;
    longint unsigned changed;
    longint unsigned down_at;
    power_up(0, 4000);
    session = u_main.status[0].session;
    u_main.offer_when_down = 1'b1;
    load(0, 1);
    step(2000);
    u_main.tables[0].slot_owner[10] = 2'd3;
    u_main.tables[0].rx_slot_owner[10] = 2'd3;
    changed = u_main.u_phy.cycle;
    down_at = 0;
    for (int i = 0; i < 400 && down_at == 0; i++) begin
      step(1);
      if (u_main.link_state[0] != LC_LINK_UP && u_main.link_state[1] != LC_LINK_UP)
        down_at = u_main.u_phy.cycle;
    end
    check(down_at != 0, "link still up 400 cycles after the schedules came to differ in slot 10");
    check(down_at == 0 || down_at - changed <= 3 * FrameCycles, $sformatf(
          "both dies down %0d cycles after the change, expected at most three frames",
          down_at - changed));
    step(3000);
    for (int die = 0; die < 2; die++) begin
      check(u_main.link_state[die] == LC_LINK_TRAIN, $sformatf(
            "die %0d in state %0d with schedules differing in slot 10, expected TRAIN",
            die,
            u_main.link_state[die]
            ));
      check(u_main.status[die].schedule_mismatch, $sformatf(
            "die %0d does not report schedule_mismatch", die));
    end
    u_main.tables[1].slot_owner[10] = 2'd3;
    u_main.tables[1].rx_slot_owner[10] = 2'd3;
    wait_up(0, 6000, "after the schedules were made equal");
    step(2000);
    drain(0);
    for (int die = 0; die < 2; die++) begin
      check(u_main.link_down_count[die] == 1, $sformatf(
            "die %0d counted %0d link downs, expected 1", die, u_main.link_down_count[die]));
      check(u_main.status[die].session == session, $sformatf(
            "die %0d session %0d, expected %0d", die, u_main.status[die].session, session));
      check(!u_main.status[die].schedule_mismatch, $sformatf(
            "die %0d still reports schedule_mismatch", die));
    end
    for (int die = 0; die < 2; die++)
      check(u_main.monitor[die].ctl_checked > 200, $sformatf(
            "die %0d: only %0d control bits checked against the table checksum",
            die,
            u_main.monitor[die].ctl_checked
            ));
    $display("figure: slot 10 differed, both dies down after %0d cycles, %0d packets delivered",
             down_at - changed, delivered_total(0));
  endtask

  // Delivery times of the run with errors (u_pair) against the error-free run (u_main). A
  // domain's packets may move by up to 160 cycles once it has had an error, and every other
  // packet is delivered in the same cycle.
  task automatic compare_delivery(longint unsigned first_error[MaxDomains],
                                  inout longint worst[MaxDomains]);
    for (int die = 0; die < 2; die++)
      for (int d = 0; d < MaxDomains; d++) begin
        lc_link_tb_board a;
        lc_link_tb_board b;
        a = u_main.board[die][d];
        b = u_pair.board[die][d];
        check(a.delivered == b.delivered, $sformatf(
              "die %0d domain %0d delivered %0d packets with errors, %0d without",
              die,
              d,
              b.delivered,
              a.delivered
              ));
        foreach (a.delivered_at[id]) begin
          longint added;
          bit affected;
          if (!b.delivered_at.exists(id)) begin
            fail($sformatf(
                 "die %0d domain %0d packet %0d missing in the run with errors", die, d, id));
            continue;
          end
          added = longint'(b.delivered_at[id]) - longint'(a.delivered_at[id]);
          affected = first_error[d] != 0 && a.delivered_at[id] >= first_error[d];
          if (added < 0 || added > 160 || (!affected && added != 0)) begin
            string where;
            if (affected) where = "after an error of its domain";
            else where = "with no error of its domain before";
            fail($sformatf(
                 "die %0d domain %0d packet %0d moved by %0d cycles, %s", die, d, id, added, where
                 ));
          end
          if (added > worst[d]) worst[d] = added;
        end
      end
  endtask

  task automatic penalty_start();
    u_main.build(seed);
    u_pair.build(seed);
    power_up(1, 4000);
    load(0, 0);
    load(1, 0);
  endtask

  task automatic test_crc_penalty();
    longint unsigned first_error[MaxDomains];
    longint worst[MaxDomains];
    longint directed[2];
    int unsigned first;
    int unsigned second;
    int unsigned key[2];

    // Directed case: domain 2 sends in slots 6 and 10 of one frame, and slot 6 is corrupted
    penalty_start();
    for (int sys = 0; sys < 2; sys++) begin
      lc_link_tb_stream stream;
      stream = `LC_SYS(sys, stream[0][2]);
      stream.set_rate(0, 0);
      stream.data_share[0] = 256;
      stream.partial_share = 0;
    end
    step(1000);
    while (u_main.time_now[0].frame_cycle != 8) step(1);
    first = u_main.stream[0][2].next_id;
    second = first + 1;
    u_main.stream[0][2].forced[0] = 2;
    u_pair.stream[0][2].forced[0] = 2;
    u_pair.u_phy.flip_bit(0, 6, 1, 7);
    step(1500);
    drain(1);
    key[0] = u_main.monitor[0].key(2, first);
    key[1] = u_main.monitor[0].key(2, second);
    check(u_main.monitor[0].first_slot.exists(key[0]) && u_main.monitor[0].first_slot.exists(key[1]
          ) && u_main.monitor[0].first_slot[key[0]] == 6 &&
              u_main.monitor[0].first_slot[key[1]] == 10 &&
              u_main.monitor[0].first_cycle[key[1]] == u_main.monitor[0].first_cycle[key[0]] + 20,
          "directed packets did not go out in slots 6 and 10 of one frame");
    check(
        u_pair.u_phy.hits.size() == 1 && u_pair.u_phy.hits[0].owner == 2 &&
          u_pair.u_phy.hits[0].cycle == u_main.monitor[0].first_cycle[key[0]],
        "the directed packet's slot 6 was not the corrupted one");
    directed[0] = longint'(u_pair.board[0][2].delivered_at[first]) -
        longint'(u_main.board[0][2].delivered_at[first]);
    directed[1] = longint'(u_pair.board[0][2].delivered_at[second]) -
        longint'(u_main.board[0][2].delivered_at[second]);
    first_error = '{0, 0, 0, 0};
    first_error[2] = u_pair.u_phy.hits[0].cycle;
    worst = '{0, 0, 0, 0};
    compare_delivery(first_error, worst);
    check(directed[0] > 0 && directed[1] > 0, "the directed error moved neither packet");
    $display(
        "figure: error in domain 2 slot 6 moved its packet by %0d and the packet in slot 10 by %0d cycles",
        directed[0], directed[1]);

    // One error in one slot of each domain in turn, in each direction
    penalty_start();
    step(1000);
    first_error = '{0, 0, 0, 0};
    for (int d = 0; d < MaxDomains; d++)
      for (int dir = 0; dir < 2; dir++) begin
        int unsigned   hits_before;
        lc_slot_kind_e kind;
        hits_before = u_pair.u_phy.hits.size();
        kind = dir == 0 ? LC_SLOT_HEADER : LC_SLOT_DATA;
        u_pair.u_phy.aim_at(dir, 1, slots_of(d), KindMask, kind_value(kind), 0, 33);
        for (int i = 0; i < 3000 && u_pair.u_phy.hits.size() == hits_before; i++) step(1);
        check(u_pair.u_phy.hits.size() == hits_before + 1, $sformatf(
              "no %s slot of domain %0d from die %0d to corrupt", kind.name(), d, dir));
        if (first_error[d] == 0 && u_pair.u_phy.hits.size() == hits_before + 1)
          first_error[d] = u_pair.u_phy.hits[hits_before].cycle;
        step(1200);
      end
    drain(1);
    worst = '{0, 0, 0, 0};
    compare_delivery(first_error, worst);
    check(worst[0] > 0 && worst[1] > 0 && worst[2] > 0 && worst[3] > 0,
          "an error moved no packet of its domain");
    $display("figure: worst added delay per domain %0d %0d %0d %0d cycles", worst[0], worst[1],
             worst[2], worst[3]);
  endtask

  // Random errors on a mix in which most data slots carry a riding packet
  task automatic test_rider_errors();
    int unsigned riders;
    int unsigned rider_hits;
    for (int die = 0; die < 2; die++)
      for (int d = 0; d < MaxDomains; d++) begin
        u_main.stream[die][d].data_share = '{128, 128};
        u_main.stream[die][d].partial_share = 32;
      end
    power_up(0, 4000);
    load(0, 1);
    step(1000);
    u_main.u_phy.random_at(0, 20000, 200, seed * 2 + 1);
    u_main.u_phy.random_at(1, 20000, 200, seed * 2 + 2);
    step(50000);
    u_main.u_phy.clear_errors();
    step(500);
    drain(0);
    check_crc_counts(0);
    for (int die = 0; die < 2; die++)
      check(u_main.link_down_count[die] == 0, $sformatf("die %0d went down", die));
    riders = 0;
    for (int die = 0; die < 2; die++)
      for (int d = 0; d < MaxDomains; d++) riders += u_main.monitor[die].riders[d];
    rider_hits = 0;
    foreach (u_main.u_phy.hits[i])
      if (u_main.u_phy.hits[i].ctrl[11:10] == 2'(LC_SLOT_DATA) &&
          u_main.u_phy.hits[i].beat0[41:37] != '0)
        rider_hits++;
    check(riders > 1000, $sformatf("only %0d data slots carried a riding packet", riders));
    check(rider_hits > 20, $sformatf("only %0d corrupted slots carried a riding packet", rider_hits));
    $display("figure: %0d data slots with riding packets, %0d of them among %0d corrupted slots",
             riders, rider_hits, u_main.u_phy.hits.size());
  endtask

  // A nak of a data slot whose riding packet is the next packet its receiver
  // waits for. The corrupted bit lies in the riding packet, and the paired run
  // without the error gives the undisturbed delivery times.
  task automatic test_rider_nak();
    longint unsigned first_error[MaxDomains];
    longint worst[MaxDomains];
    int unsigned checked;
    penalty_start();
    for (int sys = 0; sys < 2; sys++)
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < MaxDomains; d++) begin
          lc_link_tb_stream stream;
          stream = `LC_SYS(sys, stream[die][d]);
          stream.data_share = '{128, 128};
          stream.partial_share = 0;
        end
    step(1000);
    first_error = '{0, 0, 0, 0};
    for (int d = 0; d < MaxDomains; d++)
      for (int dir = 0; dir < 2; dir++) begin
        int unsigned hits_before;
        hits_before = u_pair.u_phy.hits.size();
        u_pair.u_phy.aim_at_rider(dir, 1, slots_of(d), 5 + 7 * d + dir);
        for (int i = 0; i < 4000 && u_pair.u_phy.hits.size() == hits_before; i++) step(1);
        check(u_pair.u_phy.hits.size() == hits_before + 1, $sformatf(
              "no data slot with a riding packet of domain %0d from die %0d to corrupt", d, dir));
        if (first_error[d] == 0 && u_pair.u_phy.hits.size() == hits_before + 1)
          first_error[d] = u_pair.u_phy.hits[hits_before].cycle;
        step(1200);
      end
    drain(1);
    worst = '{0, 0, 0, 0};
    compare_delivery(first_error, worst);

    // Each corrupted rider arrives once, later than in the run without errors
    checked = 0;
    foreach (u_pair.u_phy.hits[i]) begin
      lc_link_tb_hit_t h;
      lc_pkt_t pkts[5];
      int unsigned id;
      h = u_pair.u_phy.hits[i];
      slot_packets(LC_SLOT_DATA, {512'd0, h.beat0}, pkts);
      id = packet_id(pkts[1]);
      if (!u_pair.board[h.dir][h.owner].delivered_at.exists(id) ||
          !u_main.board[h.dir][h.owner].delivered_at.exists(id)) begin
        fail($sformatf("riding packet %0d of domain %0d from die %0d not delivered", id, h.owner,
                       h.dir));
      end else begin
        longint added;
        added = longint'(u_pair.board[h.dir][h.owner].delivered_at[id]) -
            longint'(u_main.board[h.dir][h.owner].delivered_at[id]);
        check(added > 0 && added <= 160, $sformatf(
              "riding packet %0d of domain %0d from die %0d moved by %0d cycles", id, h.owner,
              h.dir, added));
        checked++;
      end
    end
    check(checked == 2 * MaxDomains, $sformatf("%0d corrupted riders checked", checked));
    $display("figure: riders corrupted in %0d slots, worst added delay per domain %0d %0d %0d %0d",
             checked, worst[0], worst[1], worst[2], worst[3]);
  endtask

  // Paired runs that differ only in the other domains' traffic
  task automatic test_isolation();
    for (int errors = 0; errors < 2; errors++)
      for (int d = 0; d < MaxDomains; d++) begin
        u_main.build(seed + 10);
        u_pair.build(seed + 10);
        for (int die = 0; die < 2; die++)
        for (int other = 0; other < MaxDomains; other++)
        if (other != d) u_pair.reseed(die, other, seed * 101 + other * 7 + die + 3);
        power_up(1, 4000);
        compare_domain = d;
        load(0, 0);
        load(1, 1);
        for (int die = 0; die < 2; die++)
        set_rates(1, die, d, 5 * slot_count(d), 5 * slot_count(d));
        if (errors != 0)
          for (int dir = 0; dir < 2; dir++) begin
            u_main.u_phy.random_at(dir, 15000, 40, seed * 4 + dir + 1);
            u_pair.u_phy.random_at(dir, 15000, 40, seed * 4 + dir + 1);
          end
        step(8000);
        u_main.u_phy.clear_errors();
        u_pair.u_phy.clear_errors();
        drain(1);
        step(200);
        compare_domain = -1;
        for (int die = 0; die < 2; die++)
        check(u_main.board[die][d].delivered > 20, $sformatf(
              "domain %0d from die %0d delivered too little to compare", d, die));
        if (errors != 0)
          check(u_main.u_phy.hits.size() > 10, "too few errors injected in the paired runs");
        $display("figure: domain %0d trace identical over %0d deliveries, %0d corrupted slots", d,
                 u_main.board[0][d].delivered + u_main.board[1][d].delivered,
                 u_main.u_phy.hits.size());
        u_main.u_phy.hits.delete();
        u_pair.u_phy.hits.delete();
      end
  endtask

  initial begin
    main_rst_n = 1'b0;
    pair_rst_n = 1'b0;
    cycle = 0;
    ended = 1'b0;
    compare_domain = -1;
    u_pair.name = "paired run: ";
    was_up = '0;
    left_up = '{0, 0};
    timed_out = '{0, 0};
    if (!$value$plusargs("test=%s", test_name)) test_name = "link_bringup";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    watchdog = 200_000;
    step(2);
    u_main.build(seed);
    u_pair.build(seed + 1);
    case (test_name)
      "link_bringup": test_bringup();
      "link_random_errors": test_random_errors();
      "link_error_kinds": test_error_kinds();
      "link_lost_nak": test_lost_nak();
      "link_seq_wrap": test_seq_wrap();
      "link_replay_full": test_replay_full();
      "link_retrain": test_retrain();
      "link_fresh_peer": test_fresh_peer();
      "link_timeout": test_timeout();
      "link_schedule_mismatch": test_schedule_mismatch();
      "link_crc_penalty": test_crc_penalty();
      "link_isolation": test_isolation();
      "link_rider_errors": test_rider_errors();
      "link_rider_nak": test_rider_nak();
      "link_slot_repeat": test_slot_repeat();
      "link_slot_schedule": test_slot_schedule();
      "link_replay_zero": test_replay_zero();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    step(2);
    end_test();
  end

endmodule
