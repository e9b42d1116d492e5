// Top-level coherence tests around die resets and recovery

package lc_tb_coh3_tests_pkg;
  import lc_pkg::*;
  import lc_tb_pkg::*;
  import lc_tb_tests_pkg::*;
  import lc_tb_port_tests_pkg::*;
  import lc_tb_coh_pkg::*;
  import lc_tb_coh_tests_pkg::*;

  // No register shows the home's recovery mode, so after COH_RECOVERY we give
  // the recovery-done packet a dozen frames to reach the home
  localparam int RecoveryDoneWait = 1000;
  localparam int ReadsPerDomain = 8;
  // One reset with the snoop on its way and one with the snoop in the peer's
  // cluster for each of the four kinds
  localparam int ResetTrials = 8;
  localparam int SnoopWait = 200;
  localparam longint ResetStepTimeout = 60000;

  class lc_tb_coh3_tests extends lc_tb_coh_tests;

    function new(int test_seed);
      super.new(test_seed);
    endfunction

    function bit owns_coh3(string test_name);
      return test_name inside {"coh_recovery_ends", "coh_peer_reset_snoop_d0"};
    endfunction

    // A read of the reset die's own line; returns the peer's snoops of the line
    task local_read(int d, int op, output lc_tb_coh_step s, output int snoops);
      lc_tb_coh_entry e;
      e = fresh(0, d, 0);
      run_op(0, 0, op, e, s);
      snoops = e.snoops[1];
      expect_grant(s, RespOkay, LC_MESI_E, 1, $sformatf("d%0d %s of a line the peer never held", d,
                                                          op_name(op)));
    endtask

    // Die 0 resets and comes back in recovery. Domains leave recovery one at a
    // time, and from then on its reads of lines the peer never held must not
    // snoop the peer.
    task test_recovery_ends();
      lc_tb_coh_step s;
      lc_tb_coh_entry e;
      int snoops;
      int snoops_before;
      int latency_min[2][4];
      int latency_max[2][4];
      coh_start(2'b01);

      // Reference latencies before the reset
      for (int d = 0; d < 4; d++) begin
        latency_min[0][d] = 1 << 30;
        latency_max[0][d] = 0;
        for (int k = 0; k < ReadsPerDomain; k++) begin
          local_read(d, k % 2 ? OpReadUnique : OpReadShared, s, snoops);
          if (snoops != 0) tb_error($sformatf("d%0d: read before the reset snooped the peer", d));
          latency_min[0][d] = min_int(latency_min[0][d], int'(s.done_cycle - s.accept_cycle));
          latency_max[0][d] = max_int(latency_max[0][d], int'(s.done_cycle - s.accept_cycle));
        end
      end

      // The peer keeps clean copies of other lines homed on die 0
      for (int d = 0; d < 4; d++)
        for (int k = 0; k < 2; k++) make_state(0, 1, fresh(0, d, 0), k ? LC_MESI_E : LC_MESI_S);

      reset_die(0, 0);
      clean_survivor(0, 0);

      for (int d = 0; d < 4; d++) begin
        // Still in recovery, so the read invalidates the peer
        local_read(d, OpReadShared, s, snoops);
        if (snoops != 1)
          tb_error($sformatf("d%0d in recovery: local read-shared snooped the peer %0d times, expected one snoop-invalidate",
                             d, snoops));

        cfg_write(2'b01, 2'b10, RegCohRecovery, 32'(1 << d));
        wait_cycles(RecoveryDoneWait);

        latency_min[1][d] = 1 << 30;
        latency_max[1][d] = 0;
        snoops_before = coh_env(0).model.snoops_seen[1];
        for (int k = 0; k < ReadsPerDomain; k++) begin
          local_read(d, k % 2 ? OpReadUnique : OpReadShared, s, snoops);
          if (snoops != 0)
            tb_error($sformatf("d%0d after recovery done: %s snooped the peer, whose filter entry is I",
                               d, s.describe()));
          latency_min[1][d] = min_int(latency_min[1][d], int'(s.done_cycle - s.accept_cycle));
          latency_max[1][d] = max_int(latency_max[1][d], int'(s.done_cycle - s.accept_cycle));
        end
        if (coh_env(0).model.snoops_seen[1] != snoops_before)
          tb_error($sformatf("d%0d after recovery done: the peer saw %0d snoops during reads of lines it never held",
                             d, coh_env(0).model.snoops_seen[1] - snoops_before));

        // A peer copy is still snooped
        e = fresh(0, d, 0);
        run_op(0, 1, OpReadUnique, e, s);
        run_op(0, 0, OpReadShared, e, s);
        expect_grant(s, RespOkay, LC_MESI_S, 1, $sformatf("d%0d read-shared of a line the peer owns", d));
        if (e.snoops[1] != 1)
          tb_error($sformatf("d%0d after recovery done: a line the peer owns was snooped %0d times", d,
                             e.snoops[1]));
        read_back(0, e);
      end

      coh_quiet(2'b01, "reads after recovery");
      for (int d = 0; d < 4; d++)
        figures.push_back($sformatf("d%0d local read, line not held by the peer: %0d to %0d cycles before the reset, %0d to %0d after recovery done",
                                    d, latency_min[0][d], latency_max[0][d], latency_min[1][d],
                                    latency_max[1][d]));
      coh_figures(0);
    endtask

    // Domain 0 local requests whose peer snoop is outstanding when the peer
    // die resets, at offsets from before the snoop leaves until after its answer
    task test_peer_reset_snoop_d0();
      int caught[4];
      int ops[4];
      lc_mesi_e peer_state[4];
      string kind_name[4];
      ops = '{OpReadUnique, OpReadShared, OpReadUnique, OpCleanUnique};
      peer_state = '{LC_MESI_M, LC_MESI_M, LC_MESI_E, LC_MESI_S};
      kind_name = '{"read-unique, peer M", "read-shared, peer M", "read-unique, peer E",
                    "clean-unique, both S"};
      caught = '{0, 0, 0, 0};
      coh_start(2'b01);

      for (int trial = 0; trial < ResetTrials; trial++) begin
        lc_tb_coh_step s;
        lc_tb_coh_entry e;
        int kind;
        longint issued;
        longint reset_cycle;
        bit snooped;
        string what;
        kind = trial % 4;
        // Parts (+part=K +parts=N) split the kinds, and with two parts each
        // takes one kind whose peer copy is dirty
        if (kind % parts != part) continue;
        e = fresh(0, 0, 0);
        what = $sformatf("trial %0d, %s", trial, kind_name[kind]);
        make_state(0, 1, e, peer_state[kind]);
        if (kind == 3) make_state(0, 0, e, LC_MESI_S);
        if (kind == 3 && e.state[1] != LC_MESI_S) run_op(0, 1, OpReadShared, e, s);

        // The first round resets the peer while the snoop is on its way, the
        // second while the peer's cluster holds it, so every kind gets both
        // without a long sweep of offsets. The kinds' offsets step by 7 and 6
        // cycles, which spreads them over 8 to 29 and 2 to 20 cycles.
        issued = cycle_now;
        s = issue(0, 0, ops[kind], e, cycle_now + 1);
        if (trial / 4 == 0) begin
          wait_cycles(8 + 7 * kind);
        end else begin
          while (e.snoop_cycle[1] <= issued && cycle_now < issued + SnoopWait) wait_cycles(1);
          wait_cycles(2 + 6 * kind);
        end
        reset_cycle = cycle_now;
        snooped = e.snoop_cycle[1] > issued;
        if (snooped && reset_cycle < e.snoop_cycle[1] + SnoopBound) caught[kind]++;
        reset_die(0, 1);
        wait_steps('{s}, $sformatf("%s: local request across the peer reset", what), ResetStepTimeout);

        // The home takes the lost answer as a miss and completes the request
        if (s.done && !s.skipped) begin
          if (s.resp != RespOkay || !s.has_data)
            tb_error($sformatf("%s: %s answered %s data %0d, expected OKAY with data", what, s.describe(),
                               resp_name(s.resp), s.has_data));
          else if (ops[kind] == OpReadShared && snooped && s.state != LC_MESI_S)
            tb_error($sformatf("%s: granted %s after a snoop-shared of the peer, expected S", what,
                               state_name(s.state)));
          else if (ops[kind] != OpReadShared && !(s.state inside {LC_MESI_E, LC_MESI_M}))
            tb_error($sformatf("%s: granted %s, expected E or M", what, state_name(s.state)));
        end

        recover(0, 1);
        read_back(0, e);
        make_state(0, 1, e, LC_MESI_M);
        read_back(0, e);
      end

      coh_quiet(2'b01, "peer resets with domain 0 snoops outstanding");
      for (int kind = 0; kind < 4; kind++)
        if (kind % parts == part)
          need(caught[kind] > 0, $sformatf("peer reset within the snoop bound of a domain 0 %s snoop (%0d of %0d)",
                                           kind_name[kind], caught[kind], ResetTrials / 4));
      need(coh_env(0).model.lost_answers > 0,
           $sformatf("dirty peer answer lost with the peer (%0d)", coh_env(0).model.lost_answers));
      coh_figures(0);
    endtask

    function int min_int(int a, int b);
      return a < b ? a : b;
    endfunction

    function int max_int(int a, int b);
      return a > b ? a : b;
    endfunction

    task run_coh3(string test_name);
      case (test_name)
        "coh_recovery_ends": test_recovery_ends();
        "coh_peer_reset_snoop_d0": test_peer_reset_snoop_d0();
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
    endtask
  endclass

endpackage
