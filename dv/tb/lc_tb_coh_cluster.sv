// Cluster model on the coherent port: MESI agents per domain and snoop answers

module lc_tb_coh_cluster
  import lc_pkg::*;
  import lc_tb_pkg::*;
  import lc_tb_coh_pkg::*;
#(
    parameter int Sys = 0,
    parameter int Die = 0
) (
    input logic clk_i,
    input logic rst_ni,

    output logic        coh_req_valid_o,
    input  logic        coh_req_ready_i,
    output lc_coh_req_t coh_req_o,
    input  logic [ 3:0] coh_req_can_accept_i,
    input  logic        coh_rsp_valid_i,
    output logic        coh_rsp_ready_o,
    input  lc_coh_rsp_t coh_rsp_i,
    input  logic        coh_snp_valid_i,
    output logic        coh_snp_ready_o,
    input  lc_snp_t     coh_snp_i,
    output logic        coh_snp_rsp_valid_o,
    output lc_snp_rsp_t coh_snp_rsp_o,
    output logic [ 1:0] coh_domain_o,
    output logic [ 1:0] answer_domain_o
);

  lc_tb_txn legacy;
  int legacy_turn;
  lc_tb_coh_step current;
  int current_domain;
  int turn;
  lc_tb_coh_answer_t answers[$];
  bit was_reset;
  int reported;
  int snoop_phase;
  int frame_position;
  longint snoop_seen[bit [7:0]];
  lc_tb_rng ready_rng;
  int stall_left[2];
  bit stall_before[2];
  lc_coh_rsp_t held_rsp;
  lc_snp_t held_snp;
  logic stalls_enabled;

  function automatic lc_tb_env env();
    if (envs[Sys] == null) envs[Sys] = new(Sys);
    return envs[Sys];
  endfunction

  function automatic void complain(string msg);
    if (reported < 10) tb_error($sformatf("sys%0d coherent cluster%0d: %s", Sys, Die, msg));
    reported++;
  endfunction

  initial begin
    coh_rsp_ready_o = 1'b1;
    coh_snp_ready_o = 1'b1;
    stall_left = '{0, 0};
    stall_before = '{0, 0};
    stalls_enabled = 1'b0;
    coh_req_valid_o = 1'b0;
    coh_snp_rsp_valid_o = 1'b0;
    coh_snp_rsp_o = '0;
    coh_req_o = '0;
    coh_domain_o = '0;
    answer_domain_o = '0;
    legacy_turn = 0;
    turn = 0;
    reported = 0;
    was_reset = 1'b0;
    snoop_phase = -1;
  end

  // Requests queued as plain transactions, answered by the scoreboard
  function automatic lc_tb_txn legacy_head(logic [3:0] flags);
    lc_tb_txn t;
    int d;
    for (int i = 0; i < 4; i++) begin
      d = env().windowed ? int'(cycle_now % 4) : (legacy_turn + i) % 4;
      if (!flags[d] || env().coh_q[Die][d].size() == 0) continue;
      t = env().coh_q[Die][d][0];
      if (t.not_before > cycle_now || !env().can_present(t)) continue;
      legacy_turn = (d + 1) % 4;
      return t;
    end
    return null;
  endfunction

  // Ready of channel 0 (responses) or 1 (snoops): high, or low for a short or long stall
  function automatic logic stall_ready(lc_tb_coh_env ce, int channel);
    if (ready_rng == null) ready_rng = new(ce.stall_seed ^ 64'(Sys * 4 + Die * 2 + 1));
    if (stall_left[channel] == 0 && ready_rng.chance(ce.stall_percent)) begin
      if (ready_rng.chance(ce.long_stall_percent)) begin
        stall_left[channel] = int'(ready_rng.range(20, 200));
        ce.stalls_long[Die][channel]++;
      end else begin
        stall_left[channel] = int'(ready_rng.range(1, 3));
      end
    end
    if (stall_left[channel] == 0) return 1'b1;
    stall_left[channel]--;
    ce.stall_cycles[Die][channel]++;
    return 1'b0;
  endfunction

  // Present a request and the snoop answer due now
  always @(negedge clk_i) begin
    lc_tb_coh_env ce;
    ce = coh_env(Sys);
    if (!rst_ni) begin
      coh_req_valid_o = 1'b0;
      coh_snp_rsp_valid_o = 1'b0;
      coh_rsp_ready_o = 1'b1;
      coh_snp_ready_o = 1'b1;
      stall_left = '{0, 0};
      legacy = null;
      current = null;
      answers.delete();
    end else begin
      stalls_enabled = ce.stalls_on(Die);
      if (ce.stall_percent > 0) begin
        coh_rsp_ready_o = stall_ready(ce, 0);
        coh_snp_ready_o = stall_ready(ce, 1);
      end else begin
        stall_left = '{0, 0};
        coh_rsp_ready_o = 1'b1;
        coh_snp_ready_o = 1'b1;
      end
      if (ce.hold_ready[Die][0]) coh_rsp_ready_o = 1'b0;
      if (ce.hold_ready[Die][1]) coh_snp_ready_o = 1'b0;

      if (legacy == null && current == null) begin
        legacy = legacy_head(coh_req_can_accept_i);
        if (legacy != null) legacy.present_cycle = cycle_now;
      end
      if (legacy == null && current == null && ce.on) begin
        for (int i = 0; i < 4 && current == null; i++) begin
          int d;
          d = ce.windowed ? int'(cycle_now % 4) : (turn + i) % 4;
          if (ce.windowed && i > 0) break;
          current = ce.agents[Die][d].next(coh_req_can_accept_i[d]);
          if (current != null) begin
            current_domain = d;
            turn = (d + 1) % 4;
          end
        end
        // Stores of the other domains go on while the port is busy
        for (int d = 0; d < 4; d++) if (current == null || d != current_domain) void'(stores_only(ce, d));
      end else if (ce.on) begin
        for (int d = 0; d < 4; d++) void'(stores_only(ce, d));
      end
      coh_req_valid_o = legacy != null || current != null;
      if (legacy != null) begin
        coh_req_o.op = lc_coh_op_e'(legacy.coh_op);
        coh_req_o.tag = legacy.tag;
        coh_req_o.addr = legacy.addr;
        coh_req_o.pid = legacy.pid;
        coh_req_o.data = '0;
        coh_domain_o = 2'(legacy.domain);
      end else if (current != null) begin
        coh_req_o.op = lc_coh_op_e'(current.op);
        coh_req_o.tag = current.tag;
        coh_req_o.addr = env().model.cfg[Die].window_base + {20'd0, current.entry.line, 6'd0};
        coh_req_o.pid = current.pid;
        coh_req_o.data = current.op == OpWriteBack ? current.entry.data_of(current.entry.held[Die]) : '0;
        coh_domain_o = 2'(current_domain);
      end

      frame_position = env().tx_pos[Die];

      // One answer per cycle, oldest due first. Paired runs answer a domain
      // only in its own cycles so that no domain's answer waits for another's.
      coh_snp_rsp_valid_o = 1'b0;
      foreach (answers[i]) begin
        if (answers[i].due > cycle_now) continue;
        if (ce.windowed && answers[i].domain != int'(cycle_now % 4)) continue;
        if (cycle_now - answers[i].snoop_cycle > SnoopBound)
          complain($sformatf("snoop answer id %02h %0d cycles after its snoop, bound %0d",
                             answers[i].answer.id, cycle_now - answers[i].snoop_cycle, SnoopBound));
        coh_snp_rsp_valid_o = 1'b1;
        coh_snp_rsp_o = answers[i].answer;
        answer_domain_o = 2'(answers[i].domain);
        answers.delete(i);
        break;
      end
    end
  end

  // Stores of one domain's head steps, which need no port cycle
  function automatic bit stores_only(lc_tb_coh_env ce, int d);
    lc_tb_coh_agent a;
    lc_tb_coh_step s;
    lc_tb_coh_step head;
    a = ce.agents[Die][d];
    while (a.steps.size() > 0 && a.steps[0].op == OpStore && a.steps[0].not_before <= cycle_now) begin
      head = a.steps[0];
      s = a.next(1'b0);
      if (s != null) complain("request returned without its flag");
      // A store whose line is busy stays at the head until a later cycle
      if (a.steps.size() > 0 && a.steps[0] == head) break;
    end
    return 1'b1;
  endfunction

  // Handshakes, responses and snoops
  always @(posedge clk_i) begin
    longint c;
    lc_tb_coh_env ce;
    c = cycle_now;
    ce = coh_env(Sys);
    if (!rst_ni) begin
      if (!was_reset) ce.die_reset(Die);
      was_reset = 1'b1;
      snoop_phase = -1;
      snoop_seen.delete();
      stall_before = '{0, 0};
    end else begin
      bit rsp_stall;
      bit snp_stall;
      rsp_stall = coh_rsp_valid_i && !coh_rsp_ready_o;
      snp_stall = coh_snp_valid_i && !coh_snp_ready_o;

      // A response or snoop not taken stays on its channel unchanged
      if (stall_before[0] && !(coh_rsp_valid_i && coh_rsp_i == held_rsp))
        complain($sformatf("held coherent response tag %02h changed or dropped before it was taken",
                           held_rsp.tag));
      if (stall_before[1] && !(coh_snp_valid_i && coh_snp_i == held_snp))
        complain($sformatf("held snoop id %02h changed or dropped before it was taken", held_snp.id));

      // Stall runs, counted here apart from the fault log
      for (int channel = 0; channel < 2; channel++) begin
        bit stalled;
        bit valid;
        stalled = channel == 0 ? rsp_stall : snp_stall;
        valid = channel == 0 ? coh_rsp_valid_i : coh_snp_valid_i;
        if (stalled) ce.held_cycles[Die][channel]++;
        if (stalled && !stall_before[channel]) ce.stall_runs[Die][channel]++;
        if (valid && !stalled && stall_before[channel]) ce.taken_late[Die][channel]++;
      end
      held_rsp = coh_rsp_i;
      held_snp = coh_snp_i;

      was_reset = 1'b0;
      if (coh_req_valid_o && (legacy != null || current != null)) begin
        int d;
        d = legacy != null ? legacy.domain : current_domain;
        if (coh_req_ready_i != coh_req_can_accept_i[d])
          complain($sformatf("coh_req_ready %0d differs from coh_req_can_accept[%0d]",
                             coh_req_ready_i, d));
        if (coh_req_ready_i) begin
          if (legacy != null) begin
            void'(env().coh_q[Die][d].pop_front());
            env().on_accept(legacy, c);
            legacy = null;
          end else begin
            ce.agents[Die][d].accepted(current, c);
            current = null;
          end
        end else begin
          complain($sformatf("coherent request of domain %0d presented under its flag was not accepted", d));
        end
      end

      if (coh_rsp_valid_i && coh_rsp_ready_o) begin
        int d;
        d = int'(coh_rsp_i.tag[7:6]);
        if (ce.on && ce.agents[Die][d].outstanding.exists(coh_rsp_i.tag)) begin
          env().record_rsp(Die, d, c, 0, 2);
          ce.agents[Die][d].response(coh_rsp_i, c);
        end else begin
          env().on_coh_rsp(Die, coh_rsp_i.tag, coh_rsp_i.resp, coh_rsp_i.state,
                           coh_rsp_i.has_data, c);
        end
      end

      // A domain's snoops are first offered in its own cycle of the four-cycle
      // rotation, and a held snoop is taken whenever ready returns. The link
      // monitor's transmit position follows the die's frame, also when die 1
      // realigns to die 0 after a reset.
      if (coh_snp_valid_i && !stall_before[1] && env().tx_locked[Die]) begin
        if (snoop_phase < 0) snoop_phase = (frame_position - int'(coh_snp_i.domain) + 80) % 4;
        else if ((frame_position - int'(coh_snp_i.domain) + 80) % 4 != snoop_phase)
          complain($sformatf("snoop of domain %0d at frame position %0d, off the rotation phase of earlier snoops",
                             coh_snp_i.domain, frame_position));
      end

      if (coh_snp_valid_i && coh_snp_ready_o) begin
        lc_tb_coh_entry e;
        lc_tb_coh_answer_t a;
        int d;
        d = int'(coh_snp_i.domain);
        e = ce.snoop_entry(Die, coh_snp_i.addr);

        if (coh_snp_i.id[7:6] != coh_snp_i.domain)
          complain($sformatf("snoop id %02h does not name domain %0d", coh_snp_i.id, d));
        if (snoop_seen.exists(coh_snp_i.id) && c - snoop_seen[coh_snp_i.id] <= SnoopBound)
          complain($sformatf("snoop id %02h reused %0d cycles after its last snoop", coh_snp_i.id,
                             c - snoop_seen[coh_snp_i.id]));
        snoop_seen[coh_snp_i.id] = c;
        if (!ce.on) begin
          complain($sformatf("snoop of %012h without coherent traffic", coh_snp_i.addr));
        end else if (e == null) begin
          complain($sformatf("snoop of %012h, no coherent line the cluster uses", coh_snp_i.addr));
        end else begin
          if (e.domain != d)
            complain($sformatf("snoop of line %06h names domain %0d, the line belongs to domain %0d",
                               e.line, d, e.domain));
          if (coh_snp_i.addr[5:0] != 0)
            complain($sformatf("snoop address %012h not line aligned", coh_snp_i.addr));
          a.snoop_cycle = c;
          a.domain = e.domain;
          a.answer = ce.agents[Die][e.domain].snoop(coh_snp_i, e);
          a.due = c + longint'(ce.agents[Die][e.domain].delay());
          answers.push_back(a);
        end
      end
      stall_before = '{rsp_stall, snp_stall};
    end
  end

`ifndef SYNTHESIS
  coh_under_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_req_valid_o |-> coh_req_can_accept_i[coh_domain_o])
  else tb_error($sformatf("sys%0d cluster%0d: coherent request presented without its flag", Sys, Die));

  // Ready falls only in tests that stall on purpose
  coh_ready_held :
  assert property (@(posedge clk_i) coh_rsp_ready_o && coh_snp_ready_o || stalls_enabled)
  else tb_error($sformatf("sys%0d cluster%0d: a coherent ready dropped", Sys, Die));
`endif

endmodule
