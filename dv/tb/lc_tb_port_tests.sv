// Top-level tests of response stalls, early write data, APB timing and write order

package lc_tb_port_tests_pkg;
  import lc_tb_pkg::*;
  import lc_tb_tests_pkg::*;

  localparam int ApbBound = 16;
  localparam bit [15:0] ApbSpare = 16'h03C0;

  // One APB transfer of a measured sequence
  typedef struct {
    int        die;
    bit        write;
    bit [15:0] addr;
    bit [31:0] data;
    bit [3:0]  pid;
    int        gap;
    string     kind;
  } apb_step_t;

  // A remote write and the local write that follows it to the same line
  typedef struct {
    lc_tb_txn  remote;
    lc_tb_txn  local_write;
    longint    delivery;
    int        gap;
    bit [47:0] mem_addr;
  } write_pair_t;

  class lc_tb_port_tests extends lc_tb_tests;
    int apb_longest[string];
    int apb_count;
    int apb_paired;

    function new(int test_seed);
      super.new(test_seed);
    endfunction

    function bit owns(string test_name);
      return test_name inside {"resp_stall_random", "w_before_aw", "apb_timing",
                               "apb_timing_bringup", "write_order", "switch_directed"};
    endfunction

    // Test: random traffic while the cluster stalls RREADY and BREADY
    task test_resp_stall_random();
      lc_tb_gen g;
      lc_tb_rng rng;
      bit [31:0] count_before[2][2];
      bit [31:0] count_after[2][2];
      rng = new(stream_seed(0, 0, 42));
      bring_up(2'b01);
      std_tables(2'b01);
      cfg_write(2'b01, 2'b11, RegFaultStatus, 32'h1);
      read_regs(2'b01, 2'b11, RegFaultCount, count_before);
      envs[0].mem_jitter = 1'b1;
      envs[0].stall_seed = stream_seed(0, 0, 40);
      envs[0].stall_percent = 3;
      envs[0].long_stall_percent = 8;
      for (int die = 0; die < 2; die++) begin
        for (int d = 0; d < 4; d++) begin
          g = make_gen(0, die, d, stream_seed(die, d, 41));
          g.count = d == 1 ? 80 : 50;
          g.max_beats = d == 1 ? 64 : 32;
          g.long_percent = 5;
          g.error_percent = 5;
          g.pool_lines = 256;
          g.gap_max = 60;
          g.start = cycle_now;
          g.run();
        end
      end
      wait_idle(2'b01, 300000, "traffic under response stalls");
      envs[0].stall_percent = 0;

      // Responses must have waited on both channels of both dies
      for (int die = 0; die < 2; die++) begin
        figures.push_back($sformatf("die%0d: R beats waited %0d cycles in all, B responses %0d cycles",
                                    die, envs[0].held_cycles[die][0], envs[0].held_cycles[die][1]));
        if (envs[0].held_cycles[die][0] < 200 || envs[0].held_cycles[die][1] < 200)
          tb_error($sformatf("die%0d: responses waited too little for the stalls to count", die));
      end

      // One PORT entry per run of stall cycles, beside the decode errors
      wait_cycles(8);
      read_regs(2'b01, 2'b11, RegFaultCount, count_after);
      for (int die = 0; die < 2; die++) begin
        int decode_errors;
        int expected;
        decode_errors = 0;
        foreach (envs[0].done_log[i]) begin
          lc_tb_txn t;
          t = envs[0].done_log[i];
          if (t.die == die && !t.coh && t.lines.size() > 0 && !t.lines[0].served) decode_errors++;
        end
        expected = envs[0].stall_runs[die][0] + envs[0].stall_runs[die][1] + decode_errors;
        figures.push_back($sformatf(
                          "die%0d: FAULT_COUNT rose by %0d for %0d R and %0d B stall runs and %0d decode errors",
                          die,
                          count_after[0][die] - count_before[0][die],
                          envs[0].stall_runs[die][0],
                          envs[0].stall_runs[die][1],
                          decode_errors
                          ));
        if (count_after[0][die] - count_before[0][die] != 32'(expected))
          tb_error($sformatf("die%0d: FAULT_COUNT rose by %0d, expected %0d", die,
                             count_after[0][die] - count_before[0][die], expected));
      end

      // Directed stalls: the entry logged after a clear names the held response
      for (int trial = 0; trial < 24; trial++) begin
        lc_tb_txn t;
        int die;
        int channel;
        int d;
        int held_before;
        longint first;
        longint deadline;
        bit [47:0] held_addr;
        bit [31:0] status;
        bit [31:0] line;
        die = trial % 2;
        channel = (trial / 2) % 2;
        d = int'(rng.range(0, 3));
        t = make_txn(
            0,
            die,
            1'(channel),
            window_addr(
                0, die, (rng.chance(50) ? PagesHome0 : PagesHome1) + 16'h30 + 16'(trial),
                16 * int'(rng.range(0, 100))
            ),
            int'(rng.range(1, 12)),
            3'd4,
            BurstIncr,
            4'(d + 4 * int'(rng.range(0, 2)))
        );
        held_addr = channel == 0 ? t.addr : beat_addr(t.addr, t.len, t.size, t.burst, t.beats() - 1);
        cfg_write(2'b01, 2'(1 << die), RegFaultStatus, 32'h1);
        envs[0].hold_ready[die][channel] = 1'b1;
        held_before = envs[0].held_cycles[die][channel];
        envs[0].push(t);
        deadline = cycle_now + 5000;
        while (envs[0].held_cycles[die][channel] == held_before && cycle_now < deadline) @(tick);
        first = cycle_now;
        wait_until(first + 4);
        read_reg(0, die, RegFaultStatus, status);
        read_reg(0, die, RegFaultLine, line);
        wait_cycles(rng.range(0, 20));
        envs[0].hold_ready[die][channel] = 1'b0;
        wait_txns('{t}, 5000, "stalled response");
        if (envs[0].held_cycles[die][channel] == held_before) begin
          tb_error($sformatf("%s: response never offered while held", t.describe()));
          continue;
        end
        if ((status & 32'h0000_F373) != fault_word(t.pid, t.domain, 6, 1'b0) ||
            line[21:0] != held_addr[27:6])
          tb_error($sformatf(
                   "die%0d: %s stall logged FAULT_STATUS %08h FAULT_LINE %06h, expected %08h and %06h",
                   die,
                   channel == 0 ? "R" : "B",
                   status,
                   line,
                   fault_word(
                       t.pid, t.domain, 6, 1'b0
                   ),
                   held_addr[27:6]
                   ));
      end

      // Both kinds of stall on both channels of both dies
      for (int die = 0; die < 2; die++) begin
        figures.push_back($sformatf(
                          "die%0d: RREADY low %0d cycles (%0d long stalls), BREADY low %0d cycles (%0d long stalls)",
                          die,
                          envs[0].stall_cycles[die][0],
                          envs[0].stalls_long[die][0],
                          envs[0].stall_cycles[die][1],
                          envs[0].stalls_long[die][1]
                          ));
        for (int channel = 0; channel < 2; channel++)
          if (envs[0].stalls_long[die][channel] == 0)
            tb_error($sformatf("die%0d: no long %s stall happened", die, channel == 0 ? "R" : "B"));
      end
    endtask

    // Test: W beats presented before their AW
    task test_w_before_aw();
      lc_tb_gen g;
      int early_cycles;
      int early_bursts;

      envs[0].stall_seed = stream_seed(0, 0, 50);

      // Paired runs: early data in one domain of the first system only, every
      // other domain compared cycle by cycle
      for (int domain = 0; domain < 4; domain++) begin
        // Fresh dies each round, because the early domain's own history
        // differs between the systems from then on
        bring_up(2'b11);
        std_tables(2'b11);
        compare_mask = '1;
        compare_mask[0][domain] = 1'b0;
        compare_mask[1][domain] = 1'b0;
        compare_on = 1'b1;
        for (int s = 0; s < 2; s++) begin
          envs[s].windowed = 1'b1;
          envs[s].window_len = 264;
          envs[s].w_early = s == 0 ? 4'(1 << domain) : 4'd0;
          envs[s].aw_delay_max = 60;
          envs[s].w_early_bursts = '{0, 0};
          for (int die = 0; die < 2; die++) begin
            for (int d = 0; d < 4; d++) begin
              g = make_gen(s, die, d, stream_seed(die, d, 52 + domain));
              g.count = 30;
              g.write_percent = d == domain ? 100 : 60;
              g.max_beats = 64;
              g.long_percent = 10;
              g.error_percent = 5;
              g.pool_lines = 256;
              g.gap_max = 80;
              g.start = cycle_now;
              g.run();
            end
          end
        end
        wait_idle(2'b11, 300000, "paired writes with early data");
        compare_on = 1'b0;
        figures.push_back($sformatf(
                          "paired run, domain %0d: %0d early bursts in the first system, other domains identical",
                          domain,
                          envs[0].w_early_bursts[0] + envs[0].w_early_bursts[1]
                          ));
        if (envs[0].w_early_bursts[0] == 0 || envs[0].w_early_bursts[1] == 0)
          tb_error($sformatf("paired run of domain %0d had no early burst on one die", domain));
      end
      for (int s = 0; s < 2; s++) begin
        envs[s].w_early = '0;
        envs[s].windowed = 1'b0;
      end

      // Free mode in the first system: every domain's next burst presents its
      // first beat early, also while its flag is still low
      compare_on = 1'b0;
      envs[0].w_early = 4'hF;
      envs[0].aw_delay_max = 40;
      envs[0].w_early_cycles = '{0, 0};
      envs[0].w_early_bursts = '{0, 0};
      for (int die = 0; die < 2; die++) begin
        for (int d = 0; d < 4; d++) begin
          g = make_gen(0, die, d, stream_seed(die, d, 51));
          g.count = 40;
          g.write_percent = 70;
          g.max_beats = 32;
          g.long_percent = 10;
          g.pool_lines = 256;
          g.gap_max = 50;
          g.start = cycle_now;
          g.run();
        end
      end
      wait_idle(2'b01, 200000, "writes with early data");
      early_cycles = envs[0].w_early_cycles[0] + envs[0].w_early_cycles[1];
      early_bursts = envs[0].w_early_bursts[0] + envs[0].w_early_bursts[1];
      figures.push_back($sformatf(
                        "free mode: %0d bursts presented their first W beat early, waiting %0d cycles in all",
                        early_bursts,
                        early_cycles
                        ));
      if (early_bursts < 40 || early_cycles < 500)
        tb_error($sformatf("only %0d early bursts and %0d early cycles", early_bursts, early_cycles));
      envs[0].w_early = '0;
    endtask

    // APB sequences: every transfer measured, the same steps in each system
    function apb_step_t apb_step(lc_tb_rng rng, int die, bit [3:0] writer, bit [3:0] denied);
      apb_step_t step;
      int choice;
      step.die = die;
      step.gap = int'(rng.range(0, 9));
      step.pid = writer;
      step.data = 32'(rng.next64());
      choice = int'(rng.range(0, 11));
      case (choice)
        0: begin
          step.write = 1'b0;
          step.addr = RegLabel + 16'(4 * rng.range(0, 255));
          step.kind = "label read";
        end
        1: begin
          step.write = 1'b0;
          step.addr = 16'(4 * rng.range(0, 23));
          step.kind = "register read";
        end
        2: begin
          step.write = 1'b0;
          step.addr = rng.chance(50) ? RegTagDataLo : RegTagDataHi;
          step.kind = "register read";
        end
        3: begin
          step.write = 1'b0;
          step.addr = RegPartition + 16'(4 * rng.range(0, 15));
          step.kind = "register read";
        end
        // Shadow label writes take the same two trips as direct ones, which
        // HOME_CTRL.enable locks
        4, 5: begin
          step.write = 1'b1;
          step.addr = RegShadow + RegLabel + 16'(4 * rng.range(160, 199));
          step.kind = "label write";
        end
        6: begin
          step.write = 1'b1;
          step.addr = RegTagIndex;
          step.data = 32'h1800 + 32'(rng.range(0, 31));
          step.kind = "register write";
        end
        7: begin
          step.write = 1'b1;
          step.addr = rng.chance(50) ? RegTagDataLo : RegTagDataHi;
          step.kind = "register write";
        end
        8: begin
          step.write = 1'b1;
          step.addr = RegTagCmd;
          step.data = 32'(rng.range(1, 2));
          step.kind = "tag command";
        end
        9: begin
          step.write = 1'b1;
          step.addr = rng.chance(50) ? RegIrqEnable : RegFaultStatus;
          step.data = 32'h1;
          step.kind = "register write";
        end
        10: begin
          step.write = 1'b1;
          step.addr = ApbSpare;
          step.kind = "undefined write";
        end
        default: begin
          step.write = 1'b1;
          step.addr = RegLabel + 16'(4 * rng.range(160, 199));
          step.pid = denied;
          step.kind = "denied write";
        end
      endcase
      if (step.write && step.kind != "denied write" && rng.chance(15)) begin
        step.pid = denied;
        step.kind = "denied write";
      end
      return step;
    endfunction

    // Run steps on both dies of the given systems at the same cycles, check
    // each length against the bound and the paired systems against each other
    task apb_run(bit [1:0] systems, apb_step_t steps[$], string phase);
      for (int i = 0; i < steps.size(); i += 2) begin
        lc_tb_apb_cmd cmds[$];
        lc_tb_apb_cmd by_sys[2][2];
        bit expect_error[$];
        int gap;
        gap = steps[i].gap;
        for (int s = 0; s < 2; s++) begin
          if (!systems[s]) continue;
          for (int k = 0; k < 2 && i + k < steps.size(); k++) begin
            apb_step_t st;
            st = steps[i+k];
            by_sys[s][st.die] = apb_cmd(s, st.die, st.write, st.addr, st.data, st.pid);
            cmds.push_back(by_sys[s][st.die]);
            expect_error.push_back(st.write &&
                                   (!envs[s].model.cfg[st.die].cfg_write_allowed(st.pid) ||
                                    envs[s].model.cfg[st.die].direct_write_locked(st.addr)));
          end
        end
        apb_wait(cmds);
        foreach (cmds[j]) begin
          lc_tb_apb_cmd c;
          int length;
          string kind;
          c = cmds[j];
          kind = steps[i+(c.die==steps[i].die ? 0 : 1)].kind;
          length = int'(c.end_cycle - c.start_cycle + 1);
          apb_count++;
          if (!apb_longest.exists(kind) || length > apb_longest[kind]) apb_longest[kind] = length;
          if (length > ApbBound)
            tb_error($sformatf(
                     "%s: sys%0d die%0d APB %s of %03h took %0d cycles, bound %0d",
                     phase,
                     c.sys,
                     c.die,
                     kind,
                     c.addr,
                     length,
                     ApbBound
                     ));
          if (c.slverr != expect_error[j])
            tb_error($sformatf(
                     "%s: sys%0d die%0d APB %s of %03h PSLVERR %0d, expected %0d",
                     phase,
                     c.sys,
                     c.die,
                     kind,
                     c.addr,
                     c.slverr,
                     expect_error[j]
                     ));
          if (c.write && !expect_error[j]) envs[c.sys].model.cfg[c.die].write_reg(c.addr, c.data);
          if (!c.write) begin
            bit [31:0] value;
            bit [31:0] mask;
            if (envs[c.sys].model.cfg[c.die].predict_read(c.addr, c.die, value, mask) &&
                (c.rdata & mask) != (value & mask))
              tb_error($sformatf(
                       "%s: sys%0d die%0d register %03h reads %08h, expected %08h",
                       phase,
                       c.sys,
                       c.die,
                       c.addr,
                       c.rdata,
                       value
                       ));
          end
        end
        if (systems == 2'b11) begin
          for (int die = 0; die < 2; die++) begin
            if (by_sys[0][die] == null) continue;
            apb_paired++;
            if (by_sys[0][die].start_cycle != by_sys[1][die].start_cycle ||
                by_sys[0][die].end_cycle != by_sys[1][die].end_cycle)
              tb_error($sformatf(
                       "%s: die%0d APB %s of %03h took %0d cycles in the first system and %0d in the second",
                       phase,
                       die,
                       by_sys[0][die].write ? "write" : "read",
                       by_sys[0][die].addr,
                       by_sys[0][die].end_cycle - by_sys[0][die].start_cycle + 1,
                       by_sys[1][die].end_cycle - by_sys[1][die].start_cycle + 1
                       ));
          end
        end
        wait_cycles(gap);
      end
    endtask

    function void apb_steps(lc_tb_rng rng, int count, ref apb_step_t steps[$]);
      steps.delete();
      for (int i = 0; i < count; i++) steps.push_back(apb_step(rng, i % 2, 4'd13, 4'd15));
    endfunction

    // A requester that may write the configuration label and one that may not
    task apb_writers(bit [1:0] systems);
      cfg_write(systems, 2'b11, RegLabel + 16'(4 * 150), 32'h0001_0001);
      cfg_write(systems, 2'b11, RegLabel + 16'(4 * 151), 32'h0001_0001);
      cfg_write(systems, 2'b11, RegPartition + 16'(4 * 13), {1'b1, 21'd0, 2'd0, 8'd150});
      cfg_write(systems, 2'b11, RegCfgLabel, 32'd151);
      cfg_write(systems, 2'b11, RegTagIndex, 32'h1800, 4'd13);
    endtask

    task link_state(int sys, output bit [2:0] state[2]);
      bit [31:0] status[2][2];
      read_regs(2'(1 << sys), 2'b11, RegStatus, status);
      state[0] = status[sys][0][3:1];
      state[1] = status[sys][1][3:1];
    endtask

    // Test: APB transfer lengths under traffic and in every link state
    task test_apb_timing();
      lc_tb_rng rng;
      lc_tb_gen g;
      apb_step_t steps[$];
      bit [2:0] state[2];
      keep_going = 1'b1;
      rng = new(stream_seed(0, 0, 60));
      bring_up(2'b11);
      std_tables(2'b11, 2'b11, 1'b0);
      apb_writers(2'b11);
      // Partition 13 may write the configuration label that apb_writers set
      cfg_write(2'b11, 2'b11, RegHomeCtrl, 32'h1, 4'd13);
      compare_on = 1'b0;

      // Traffic in every domain of the first system, none in the second
      for (int die = 0; die < 2; die++) begin
        for (int d = 0; d < 4; d++) begin
          g = make_gen(0, die, d, stream_seed(die, d, 61));
          g.count = 60;
          g.max_beats = 32;
          g.error_percent = 5;
          g.gap_max = 40;
          g.start = cycle_now;
          g.run();
        end
      end
      apb_steps(rng, 400, steps);
      apb_run(2'b11, steps, "traffic against idle");
      wait_idle(2'b01, 200000, "traffic beside the APB sequence");

      // Second system's link down
      envs[1].phy_up = 1'b0;
      wait_cycles(200);
      link_state(1, state);
      if (state[0] == 3'(LinkUp) || state[1] == 3'(LinkUp))
        tb_error($sformatf("link still up with the PHY down (states %0d %0d)", state[0], state[1]));
      apb_steps(rng, 200, steps);
      apb_run(2'b11, steps, "link up against link down");

      // Second system's link training, from the PHY coming back to UP
      envs[1].phy_up = 1'b1;
      apb_steps(rng, 200, steps);
      apb_run(2'b11, steps, "link up against link training");
      wait_link_up(2'b10, "PHY back");

      // Training held by a schedule mismatch in the second system. The enable
      // locks the active SCHEDULE, so die 1 takes a shadow schedule by a local
      // switch once the retrain has taken the link down.
      begin
        lc_tb_apb_cmd cmds[$];
        cmds.push_back(apb_cmd(1, 1, 1'b1, RegShadow + RegSchedule, 32'h7464_6465, 4'd13));
        cfg_write_each(cmds);
        cmds.delete();
        cmds.push_back(apb_cmd(1, 0, 1'b1, RegCtrl, 32'h1, 4'd13));
        cfg_write_each(cmds);
        wait_cycles(200);
        cmds.delete();
        cmds.push_back(apb_cmd(1, 1, 1'b1, RegSwitchCtrl, 32'h4, 4'd13));
        cfg_write_each(cmds);
        envs[1].model.cfg[1].apply_switch();
      end
      wait_cycles(1000);
      link_state(1, state);
      if (state[0] != 3'd2 || state[1] != 3'd2)
        tb_error($sformatf("mismatched schedules: link states %0d %0d, expected TRAIN", state[0],
                           state[1]));
      apb_steps(rng, 200, steps);
      apb_run(2'b11, steps, "link up against training with mismatched schedules");
      begin
        lc_tb_apb_cmd cmds[$];
        cmds.push_back(apb_cmd(1, 1, 1'b1, RegShadow + RegSchedule, 32'h7464_6464, 4'd13));
        cfg_write_each(cmds);
        cmds.delete();
        cmds.push_back(apb_cmd(1, 1, 1'b1, RegSwitchCtrl, 32'h4, 4'd13));
        cfg_write_each(cmds);
        envs[1].model.cfg[1].apply_switch();
      end
      wait_link_up(2'b11, "schedules equal again");

      foreach (apb_longest[kind])
        figures.push_back($sformatf("longest APB %s: %0d cycles (bound %0d)", kind,
                                    apb_longest[kind], ApbBound));
      figures.push_back($sformatf("%0d APB transfers measured, %0d compared between the systems",
                                  apb_count, apb_paired));
    endtask

    // Test: APB writes on die 1 while it takes die 0's frame at bring-up
    task test_apb_timing_bringup();
      lc_tb_rng rng;
      apb_step_t steps[$];
      bit [2:0] state[2];
      keep_going = 1'b1;
      rng = new(stream_seed(0, 0, 70));
      bring_up(2'b01);
      apb_writers(2'b01);
      for (int round = 0; round < 4; round++) begin
        // Die 1 alone through reset and its sweep with the PHY down, so that
        // its bring-up, and the hold that aligns its frame, falls in the steps
        envs[0].phy_up = 1'b0;
        envs[0].rst_n[1] = 1'b0;
        envs[0].init_seen[1] = 1'b0;
        wait_cycles(20 + 23 * round);
        envs[0].model.die_reset(1, cycle_now);
        envs[0].rst_n[1] = 1'b1;
        wait_cycles(SweepCycles + 200);
        envs[0].init_seen[1] = 1'b1;
        apb_writers(2'b01);
        envs[0].phy_up = 1'b1;
        figures.push_back($sformatf("round %0d: die 1 out of reset in cycle %0d, PHY up in cycle %0d",
                                    round, envs[0].reset_release[1], cycle_now));
        steps.delete();
        for (int i = 0; i < 300; i++) begin
          apb_step_t st;
          st = apb_step(rng, i % 2, 4'd13, 4'd15);
          st.gap = 0;
          steps.push_back(st);
        end
        apb_run(2'b01, steps, $sformatf("die 1 bring-up, round %0d", round));
        link_state(0, state);
        if (state[0] != 3'(LinkUp) || state[1] != 3'(LinkUp))
          tb_error($sformatf("round %0d: link states %0d %0d after the steps", round, state[0],
                             state[1]));
      end
      foreach (apb_longest[kind])
        figures.push_back($sformatf("longest APB %s: %0d cycles (bound %0d)", kind,
                                    apb_longest[kind], ApbBound));
      figures.push_back($sformatf("%0d APB transfers measured", apb_count));
    endtask

    // Delivery cycle at the home of a remote write, from its WR packet on the
    // wire: beat 0 of slot s plus the PHY delay plus the six beats to receive
    // position (s + 1, 1). Wire log entries before `scanned` are not looked
    // at again. Gives -1, with an error, when the packet never shows.
    task wire_delivery(lc_tb_txn remote, bit [21:0] line, inout int scanned, output longint delivery);
      longint deadline;
      longint seen;
      seen = -1;
      deadline = cycle_now + 20000;
      while (seen < 0 && cycle_now < deadline) begin
        @(tick);
        if (remote.accept_cycle < 0) continue;
        for (; scanned < envs[0].wire_log.size(); scanned++)
          if (seen < 0 && envs[0].wire_log[scanned].dir == 1 &&
              envs[0].wire_log[scanned].opcode == OpWr &&
              envs[0].wire_log[scanned].line == line &&
              envs[0].wire_log[scanned].cycle > remote.accept_cycle)
            seen = envs[0].wire_log[scanned].cycle;
      end
      if (seen < 0) begin
        tb_error($sformatf("%s never seen on the wire", remote.describe()));
        delivery = -1;
        return;
      end
      delivery = seen - 4 + PhyDelay + 6;
    endtask

    // First memory write of die 0 to an address after a cycle, or -1
    function automatic longint first_memory_write(bit [47:0] mem_addr, longint after);
      foreach (envs[0].mem_aw_log[j])
        if (envs[0].mem_aw_log[j].die == 0 && envs[0].mem_aw_log[j].addr == mem_addr &&
            envs[0].mem_aw_log[j].cycle > after)
          return envs[0].mem_aw_log[j].cycle;
      return -1;
    endfunction

    // Every line of the write pairs read back from both dies
    task read_back_pairs(write_pair_t pairs[$]);
      foreach (pairs[i])
        for (int die = 0; die < 2; die++)
          envs[0].push(make_txn(0, die, 1'b0, pairs[i].local_write.addr - envs[0].model.cfg[0].window_base +
                                envs[0].model.cfg[die].window_base, 4, 3'd4, BurstIncr,
                                4'(pairs[i].local_write.domain)));
      wait_idle(2'b01, 100000, "read-back of the write pairs");
    endtask

    // Test: a domain's remote and local writes to one line reach memory in
    // the order they reach the home
    task test_write_order();
      lc_tb_rng rng;
      write_pair_t pairs[$];
      int contested;
      int scanned;
      scanned = 0;
      rng = new(stream_seed(0, 0, 80));
      bring_up(2'b01);
      std_tables(2'b01);
      envs[0].log_wire = 1'b1;
      envs[0].log_mem_aw = 1'b1;

      for (int d = 0; d < 4; d++) begin
        int slots;
        slots = envs[0].model.cfg[1].slots_of(d);
        for (int k = 0; k < 32; k++) begin
          write_pair_t pair;
          bit [47:0] target;
          bit [21:0] line;
          longint deadline;
          int flood_lines;
          int remote_lines;

          // A burst of local writes keeps the home's write turns busy while a
          // stream of remote writes of the same domain queues up behind it,
          // so that the remote write of the pair is still waiting at the home
          // when the local write of the pair arrives. One pair in four runs
          // on a quiet home, and half of the others without the stream.
          flood_lines = k % 4 == 0 ? 0 : int'(rng.range(2, 12));
          remote_lines = k % 4 == 0 || rng.chance(50) ? 0 : int'(rng.range(slots, 3 * slots));
          if (remote_lines > 16) remote_lines = 16;
          if (flood_lines > 0)
            envs[0].push(make_txn(
                       0,
                       0,
                       1'b1,
                       window_addr(
                           0, 0, PagesHome0 + 16'h1200 + 16'(d * 16 + k % 16)
                       ),
                       4 * flood_lines,
                       3'd4,
                       BurstIncr,
                       4'(d)
                       ));
          for (int i = 0; i < remote_lines; i++)
            envs[0].push(make_txn(
                         0,
                         1,
                         1'b1,
                         window_addr(
                             0, 1, PagesHome0 + 16'h1100 + 16'(d * 16 + k % 16), 64 * i
                         ),
                         4,
                         3'd4,
                         BurstIncr,
                         4'(d)
                         ));

          // Remote write of the line from die 1
          target = window_addr(0, 1, PagesHome0 + 16'h1000 + 16'(d), 64 * k);
          line = 22'((target - envs[0].model.cfg[1].window_base) >> 6);
          pair.remote = make_txn(0, 1, 1'b1, target, 4, 3'd4, BurstIncr, 4'(d));
          if (k % 2 == 1)
            for (int b = 0; b < 4; b++) pair.remote.wstrb[b] = 16'(rng.next64()) | 16'h8080;
          pair.remote.overlap_ok = 1'b1;
          pair.remote.defer_commit = 1'b1;
          envs[0].push(pair.remote);

          wire_delivery(pair.remote, line, scanned, pair.delivery);
          if (pair.delivery < 0) return;

          // Local write of the same line from die 0, accepted after the delivery
          pair.gap = rng.chance(50) ? int'(rng.range(1, 8)) : int'(rng.range(9, 80));
          pair.local_write = make_txn(0, 0, 1'b1, window_addr(0, 0, PagesHome0 + 16'h1000 + 16'(d),
                                                              64 * k), 4, 3'd4, BurstIncr, 4'(d));
          for (int b = 0; b < 4; b++) pair.local_write.wstrb[b] = 16'(rng.next64()) | 16'h0101;
          pair.local_write.overlap_ok = 1'b1;
          pair.local_write.defer_commit = 1'b1;
          pair.local_write.not_before = pair.delivery + longint'(pair.gap);
          envs[0].push(pair.local_write);
          deadline = cycle_now + 20000;
          while (pair.local_write.accept_cycle < 0 && cycle_now < deadline) @(tick);
          pair.mem_addr = envs[0].model.cfg[0].mem_base + 48'(target - envs[0].model.cfg[1].window_base);
          pairs.push_back(pair);
        end
        wait_idle(2'b01, 100000, $sformatf("domain %0d write pairs", d));
      end

      // Home order: the remote write, then the local one. A pair counts as
      // contested when the remote write was still short of memory 40 cycles
      // after its delivery and after the local write was accepted.
      contested = 0;
      foreach (pairs[i]) begin
        longint first_write;
        if (pairs[i].local_write.accept_cycle <= pairs[i].delivery)
          tb_error($sformatf("%s accepted in cycle %0d, not after the delivery in cycle %0d",
                             pairs[i].local_write.describe(), pairs[i].local_write.accept_cycle,
                             pairs[i].delivery));
        first_write = first_memory_write(pairs[i].mem_addr, pairs[i].remote.accept_cycle);
        if (first_write > pairs[i].local_write.accept_cycle &&
            first_write >= pairs[i].delivery + 40)
          contested++;
        if (verbose) begin
          longint writes[$];
          foreach (envs[0].mem_aw_log[j])
            if (envs[0].mem_aw_log[j].die == 0 && envs[0].mem_aw_log[j].addr == pairs[i].mem_addr)
              writes.push_back(envs[0].mem_aw_log[j].cycle);
          tb_info($sformatf("pair %0d d%0d: delivery %0d, local accepted %0d, memory writes %p",
                            i, pairs[i].local_write.domain, pairs[i].delivery,
                            pairs[i].local_write.accept_cycle, writes));
        end
        envs[0].model.commit_write(pairs[i].remote, 1'b0);
        envs[0].model.commit_write(pairs[i].local_write, 1'b0);
      end
      figures.push_back($sformatf(
                        "%0d write pairs, %0d with the remote write held at the home past the local write's acceptance",
                        pairs.size(),
                        contested
                        ));
      if (contested < pairs.size() / 8)
        tb_error($sformatf("only %0d of %0d pairs held the remote write at the home past the local write's acceptance",
                           contested, pairs.size()));

      read_back_pairs(pairs);
    endtask

    // Raw APB write whose PSLVERR the caller checks
    task switch_write(int die, bit [15:0] addr, bit [31:0] data, bit expect_error, string what);
      lc_tb_apb_cmd cmds[$];
      cmds.push_back(apb_cmd(0, die, 1'b1, addr, data));
      apb_wait(cmds);
      if (cmds[0].slverr != expect_error)
        tb_error($sformatf("die %0d: %s: PSLVERR %0d, expected %0d", die, what, cmds[0].slverr,
                           expect_error));
    endtask

    task expect_switch_status(int die, bit [31:0] mask, bit [31:0] value, string what);
      expect_field(0, die, RegSwitchStatus, mask, value, what);
    endtask

    // Arm both dies (or one) for a switch lead frames ahead. The model takes
    // its new register values in the first cycles of die 0's switch frame.
    // The link monitor leaves slots built around that moment unchecked, so
    // the CRC counters of both dies are what show a receive schedule that
    // switched in the wrong frame.
    task switch_at(bit [1:0] dies, int lead, output bit [31:0] epoch, input bit [15:0] model_addr = 0,
                   input bit [31:0] model_value = 0, input bit [1:0] model_dies = 2'b00);
      bit [31:0] now;
      longint deadline;
      read_reg(0, 0, RegEpoch, now);
      epoch = now + 32'(lead);
      for (int die = 0; die < 2; die++) begin
        if (!dies[die]) continue;
        switch_write(die, RegSwitchEpoch, epoch, 1'b0, "SWITCH_EPOCH");
        switch_write(die, RegSwitchCtrl, 32'h1, 1'b0, "arm");
      end
      deadline = cycle_now + longint'(lead + 4) * 80;
      do read_reg(0, 0, RegEpoch, now); while (now != epoch && cycle_now < deadline);
      if (now != epoch) tb_error("switch epoch never reached");
      for (int die = 0; die < 2; die++)
        if (model_dies[die]) envs[0].model.cfg[die].write_reg(model_addr, model_value);
      wait_cycles(3 * 80);
    endtask

    // Test: a switch armed on one die only, an arm too close, an agreed
    // schedule switch under traffic and a tracker group handed over
    task test_switch_directed();
      lc_tb_gen g;
      bit [31:0] epoch;
      bit [31:0] value;
      bit [31:0] down_before;
      keep_going = 1'b1;
      bring_up(2'b01);
      std_tables(2'b01);
      read_reg(0, 0, RegLinkDownCount, down_before);
      for (int die = 0; die < 2; die++) switch_write(die, RegFaultStatus, 32'h1, 1'b0, "clear");

      // Armed on die 0 alone: refused there with reason 1 at the epoch. The
      // schedule shadow differs, because a switch of die-own tables alone
      // would be taken.
      switch_write(0, RegShadow + RegSchedule, 32'h7474_6467, 1'b0, "shadow SCHEDULE of die 0");
      switch_at(2'b01, 24, epoch);
      expect_switch_status(0, 32'h7F, 32'h18, "die 0 refused, peer not armed");
      expect_switch_status(1, 32'h7F, 32'h00, "die 1 untouched");
      expect_field(0, 0, RegFaultStatus, 32'h71, 32'h51, "SCHEDULE fault logged");
      expect_field(0, 0, RegFaultLine, 32'h7_FFFF, {13'd0, 3'd1, epoch[15:0]}, "SCHEDULE fault line");
      expect_field(0, 0, RegIrqStatus, 32'h81, 32'h81, "switch refused interrupt");

      // Too close: PSLVERR with reason 4
      read_reg(0, 0, RegEpoch, value);
      switch_write(0, RegSwitchEpoch, value + 5, 1'b0, "SWITCH_EPOCH");
      switch_write(0, RegSwitchCtrl, 32'h1, 1'b1, "arm too close");
      expect_switch_status(0, 32'h7F, 32'h48, "arm refused, reason 4");

      // Traffic in every domain of both dies across the next switches
      for (int die = 0; die < 2; die++) begin
        for (int d = 0; d < 4; d++) begin
          g = make_gen(0, die, d, stream_seed(die, d, 91));
          g.count = 150;
          g.max_beats = 16;
          g.gap_max = 30;
          g.start = cycle_now;
          g.run();
        end
      end

      // Slot 0 from domain 0 and slot 10 from domain 2 to domain 3 on both dies.
      // Slot 0 is decided in the frame before the switch frame.
      for (int die = 0; die < 2; die++)
        switch_write(die, RegShadow + RegSchedule, 32'h7474_6467, 1'b0, "shadow SCHEDULE");
      switch_at(2'b11, 28, epoch, RegSchedule, 32'h7474_6467, 2'b11);
      for (int die = 0; die < 2; die++) begin
        expect_switch_status(die, 32'hFF0F, 32'h0104, "schedule switch done");
        expect_field(0, die, RegSchedule, '1, 32'h7474_6467, "SCHEDULE after the switch");
        expect_field(0, die, RegShadow + RegSchedule, '1, 32'h7474_6467, "shadow after the switch");
        expect_field(0, die, RegLinkDownCount, '1, down_before, "no link down");
      end

      // Group 3 from domain 1 to domain 2 on both dies, in two switches
      for (int die = 0; die < 2; die++)
        switch_write(die, RegShadow + RegTrkDrain, 32'h8, 1'b0, "shadow TRK_DRAIN");
      switch_at(2'b11, 24, epoch);
      expect_field(0, 0, RegTrkDrain, '1, 32'h8, "TRK_DRAIN active");
      switch_write(0, RegShadow + RegTrkGroups, 32'hFEA9_5680, 1'b0, "shadow TRK_GROUPS, group 4 too");
      switch_write(0, RegSwitchEpoch, epoch + 30, 1'b0, "SWITCH_EPOCH");
      switch_write(0, RegSwitchCtrl, 32'h1, 1'b1, "commit with group 4 not drained");
      expect_switch_status(0, 32'h7B, 32'h58, "arm refused, reason 5");
      for (int die = 0; die < 2; die++) begin
        longint deadline;
        deadline = cycle_now + 20000;
        do read_reg(0, die, RegTrkDrained, value); while (!value[3] && cycle_now < deadline);
        if (!value[3]) tb_error($sformatf("die %0d: group 3 never drained", die));
        switch_write(die, RegShadow + RegTrkGroups, 32'hFEA9_5580, 1'b0, "shadow TRK_GROUPS");
        switch_write(die, RegShadow + RegTrkDrain, 32'h0, 1'b0, "shadow TRK_DRAIN cleared");
      end
      switch_at(2'b11, 24, epoch, RegTrkGroups, 32'hFEA9_5580, 2'b11);
      for (int die = 0; die < 2; die++) begin
        expect_field(0, die, RegTrkGroups, '1, 32'hFEA9_5580, "TRK_GROUPS after the handover");
        expect_field(0, die, RegTrkDrain, '1, 32'h0, "TRK_DRAIN after the handover");
        expect_switch_status(die, 32'hFF0F, 32'h0304, "three switches");
      end
      wait_idle(2'b01, 400000, "traffic across the switches");
      expect_field(0, 0, RegLinkDownCount, '1, down_before, "no link down at the end");
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++)
          expect_field(0, die, RegCrcErrors + 16'(4 * d), '1, 0, "no CRC error");
    endtask

    task run_port(string test_name);
      case (test_name)
        "resp_stall_random": test_resp_stall_random();
        "w_before_aw": test_w_before_aw();
        "apb_timing": test_apb_timing();
        "apb_timing_bringup": test_apb_timing_bringup();
        "write_order": test_write_order();
        "switch_directed": test_switch_directed();
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
    endtask
  endclass

endpackage
