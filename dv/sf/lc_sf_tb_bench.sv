// One lc_sf with its home stimulus, reference model and scoreboard

module lc_sf_tb_bench
  import lc_pkg::*;
  import lc_sf_pkg::*;
  import lc_sf_tb_pkg::*;
(
    input logic     clk_i,
    input lc_time_t time_i
);

  localparam lc_tables_t Tables = lc_default_tables();

  // Drain bits change only where the model steps, see drain_set
  lc_tables_t tables = Tables;
  bit drain_pending = 1'b0;
  logic [MaxWays-1:0] drain_next = '0;
  logic [MaxWays-1:0] drained;

  logic rst_n;
  logic [MaxDomains-1:0] recovery;
  logic init_done;
  logic [MaxDomains-1:0] sweep_start;
  logic [MaxDomains-1:0] sweep_busy;
  logic req_valid;
  lc_sf_req_t req;
  lc_sf_start_t start;
  logic cancel_valid;
  lc_sf_cancel_t cancel;
  lc_sf_label_t label;
  logic act_valid;
  lc_sf_act_t act;
  logic [EventPorts-1:0] event_valid;
  lc_sf_event_t [EventPorts-1:0] events;
  logic [MaxDomains-1:0][Entries-1:0] confirmed;
  logic [HoldPorts-1:0] hold_valid;
  lc_sf_hold_t [HoldPorts-1:0] holds;
  logic [HoldPorts-1:0] release_valid;
  hold_slot_t [HoldPorts-1:0] release_slot;
  domain_t [Queries-1:0] query_domain;
  line_offset_t [Queries-1:0] query_line;
  lc_sf_query_t [Queries-1:0] query;
  lc_sf_entry_t [MaxDomains-1:0][Entries-1:0] entries;
  logic [MaxDomains-1:0] back_inv_valid;
  lc_sf_back_inv_t [MaxDomains-1:0] back_inv;
  logic [MaxDomains-1:0] back_inv_take;

  lc_sf u_sf (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .time_i         (time_i),
      .tables_i       (tables),
      .recovery_i     (recovery),
      .init_done_o    (init_done),
      .sweep_start_i  (sweep_start),
      .sweep_busy_o   (sweep_busy),
      .drained_o      (drained),
      .drain_room_i   ('1),
      .region_walk_i  ('0),
      .region_find_o  (),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .start_o        (start),
      .cancel_valid_o (cancel_valid),
      .cancel_o       (cancel),
      .label_i        (label),
      .act_valid_o    (act_valid),
      .act_o          (act),
      .back_inv_valid_o(back_inv_valid),
      .back_inv_o     (back_inv),
      .back_inv_take_i(back_inv_take),
      .event_valid_i  (event_valid),
      .event_i        (events),
      .confirmed_i    (confirmed),
      .hold_valid_i   (hold_valid),
      .hold_i         (holds),
      .release_valid_i(release_valid),
      .release_slot_i (release_slot),
      .query_domain_i (query_domain),
      .query_line_i   (query_line),
      .query_o        (query),
      .entry_o        (entries)
  );

  lc_sf_tb_model model;
  lc_sf_tb_home home;
  string name;
  bit enabled;
  longint cycle;
  int unsigned query_rng;
  int unsigned take_rng;
  logic [MaxDomains-1:0] sweep_request;
  int sweep_when_tc[MaxDomains];
  expect_t exp;
  inputs_t in;
  int checks;

  function automatic void setup(string bench_name, int unsigned seed);
    name = bench_name;
    model = new(Tables);
    home = new(Tables, seed);
    query_rng = seed + 99;
    take_rng = seed + 7;
    enabled = 1'b1;
  endfunction

  // New drain bits from the next cycle on, for the design and the model alike
  function automatic void drain_set(logic [MaxWays-1:0] bits);
    drain_next = bits;
    drain_pending = 1'b1;
  endfunction

  task automatic mismatch(string what);
    fail($sformatf("%s cycle %0d: %s", name, cycle, what));
  endtask

  // The name is formatted only for a mismatch, because the table is checked
  // entry by entry every cycle
  function automatic string entry_name(int d, int e);
    return $sformatf("entry d%0d htn %0d", d, e);
  endfunction

  // Entry table against the model
  task automatic check_entries();
    for (int d = 0; d < MaxDomains; d++) begin
      for (int e = 0; e < Entries; e++) begin
        lc_sf_entry_t m = model.entry[d][e];
        lc_sf_entry_t r = entries[d][e];
        if (r.valid !== m.valid) mismatch($sformatf("%s valid %0d, model %0d", entry_name(d, e), r.valid, m.valid));
        if (!m.valid) continue;
        if (r.line !== m.line || r.kind !== m.kind)
          mismatch($sformatf("%s line %h kind %s, model line %h kind %s", entry_name(d, e), r.line, r.kind.name(), m.line,
                             m.kind.name()));
        if ({r.back_inv_wait, r.back_inv_next, r.back_inv_probe} !==
            {m.back_inv_wait, m.back_inv_next, m.back_inv_probe})
          mismatch($sformatf("%s back-invalidation wait/next/probe %b%b%b, model %b%b%b", entry_name(d, e), r.back_inv_wait,
                             r.back_inv_next, r.back_inv_probe, m.back_inv_wait, m.back_inv_next,
                             m.back_inv_probe));
        if ({r.in_pipe, r.local_snoop, r.peer_snoop, r.write_needed, r.write_busy, r.rsp_pending,
             r.snoop_shared, r.answer_buffer, r.confirm} !==
            {m.in_pipe, m.local_snoop, m.peer_snoop, m.write_needed, m.write_busy, m.rsp_pending,
             m.snoop_shared, m.answer_buffer, m.confirm})
          mismatch($sformatf(
                   "%s flags in_pipe/local/peer/wneed/wbusy/rsp/shared/buffer/confirm %b%b%b%b%b%b%b%b%b, model %b%b%b%b%b%b%b%b%b",
                   entry_name(d, e), r.in_pipe, r.local_snoop, r.peer_snoop, r.write_needed, r.write_busy, r.rsp_pending,
                   r.snoop_shared, r.answer_buffer, r.confirm, m.in_pipe, m.local_snoop, m.peer_snoop, m.write_needed,
                   m.write_busy, m.rsp_pending, m.snoop_shared, m.answer_buffer, m.confirm));
        if (m.kind == LC_SF_KIND_BACK_INV) continue;
        if (r.op !== m.op || r.source !== m.source || r.recovery !== m.recovery)
          mismatch($sformatf("%s op %s source %s recovery %b, model %s %s %b", entry_name(d, e), r.op.name(),
                             r.source.name(), r.recovery, m.op.name(), m.source.name(), m.recovery));
        if (!m.in_pipe && has_label(m.op) && r.denied !== m.denied)
          mismatch($sformatf("%s denied %b, model %b", entry_name(d, e), r.denied, m.denied));
        if (!m.in_pipe && is_read(m.op) && r.writable !== m.writable)
          mismatch($sformatf("%s writable %b, model %b", entry_name(d, e), r.writable, m.writable));
      end
    end
  endtask

  function automatic string request_name();
    return in.req_valid ? op_name(in.req) : "";
  endfunction

  function automatic string act_name(lc_sf_act_t m);
    return $sformatf("act of %s %s d%0d line %h htn %0d", m.source.name(), m.op.name(), m.domain, m.line, m.htn);
  endfunction

  // Outputs of this cycle against the model
  task automatic check_outputs();
    if (!in.req_valid && start.started !== 1'b0) mismatch("start_o.started without a request");
    if (exp.start_check) begin
      if (start.started !== exp.started)
        mismatch($sformatf("%s started %b, model %b (busy %b full %b, model %b %b)", request_name(), start.started,
                           exp.started, start.busy, start.full, exp.busy, exp.full));
      if (exp.busy_care && start.busy !== exp.busy)
        mismatch($sformatf("%s busy %b, model %b", request_name(), start.busy, exp.busy));
      if (exp.full_care && start.full !== exp.full)
        mismatch($sformatf("%s full %b, model %b", request_name(), start.full, exp.full));
      if (exp.htn_care && start.htn !== exp.htn)
        mismatch($sformatf("%s htn %0d, model %0d", request_name(), start.htn, exp.htn));
    end
    if (cancel_valid !== exp.cancel_valid)
      mismatch($sformatf("cancel_valid %b, model %b", cancel_valid, exp.cancel_valid));
    if (exp.cancel_valid && cancel !== exp.cancel)
      mismatch($sformatf("cancel %p, model %p", cancel, exp.cancel));
    for (int d = 0; d < MaxDomains; d++) begin
      if (back_inv_valid[d] !== exp.back_inv_valid[d])
        mismatch($sformatf("back_inv_valid[%0d] %b, model %b", d, back_inv_valid[d], exp.back_inv_valid[d]));
      if (exp.back_inv_valid[d] && back_inv[d] !== exp.back_inv[d])
        mismatch($sformatf("back_inv[%0d] %p, model %p", d, back_inv[d], exp.back_inv[d]));
    end
    if (act_valid !== exp.act_valid) mismatch($sformatf("act_valid %b, model %b", act_valid, exp.act_valid));
    if (exp.act_valid) begin
      lc_sf_act_t a = act;
      lc_sf_act_t m = exp.act;
      if ({a.domain, a.op, a.source, a.line, a.htn, a.id} !== {m.domain, m.op, m.source, m.line, m.htn, m.id})
        mismatch($sformatf("%s: operation fields %p", act_name(m), a));
      if ({a.denied, a.recovery, a.untracked} !== {m.denied, m.recovery, m.untracked})
        mismatch($sformatf("%s: denied/recovery/untracked %b%b%b, model %b%b%b", act_name(m), a.denied, a.recovery,
                           a.untracked, m.denied, m.recovery, m.untracked));
      if (exp.old_care && a.filter_old !== m.filter_old)
        mismatch($sformatf("%s: filter_old %s, model %s", act_name(m), a.filter_old.name(), m.filter_old.name()));
      if (exp.write_care && a.filter_write !== m.filter_write)
        mismatch($sformatf("%s: filter_write %b, model %b", act_name(m), a.filter_write, m.filter_write));
      if (exp.new_care && a.filter_new !== m.filter_new)
        mismatch($sformatf("%s: filter_new %s, model %s", act_name(m), a.filter_new.name(), m.filter_new.name()));
      if (a.snoop_local !== m.snoop_local || a.snoop_peer !== m.snoop_peer)
        mismatch($sformatf("%s: snoops local %s peer %s, model %s %s", act_name(m), a.snoop_local.name(),
                           a.snoop_peer.name(), m.snoop_local.name(), m.snoop_peer.name()));
      if ({a.mem_data, a.mem_write} !== {m.mem_data, m.mem_write})
        mismatch($sformatf("%s: mem_data/mem_write %b%b, model %b%b", act_name(m), a.mem_data, a.mem_write,
                           m.mem_data, m.mem_write));
      if (a.grant !== m.grant)
        mismatch($sformatf("%s: grant %s, model %s", act_name(m), a.grant.name(), m.grant.name()));
      if (a.victim !== m.victim) mismatch($sformatf("%s: victim %b, model %b", act_name(m), a.victim, m.victim));
      if (exp.victim_care && {a.victim_line, a.victim_htn, a.victim_snoop} !==
          {m.victim_line, m.victim_htn, m.victim_snoop})
        mismatch($sformatf("%s: victim line %h htn %0d snoop %s, model %h %0d %s", act_name(m), a.victim_line,
                           a.victim_htn, a.victim_snoop.name(), m.victim_line, m.victim_htn,
                           m.victim_snoop.name()));
    end
  endtask

  task automatic check_queries();
    for (int q = 0; q < Queries; q++) begin
      lc_sf_query_t m = model.query(query_domain[q], query_line[q]);
      if (query[q].entry_hit !== m.entry_hit || query[q].hold_hit !== m.hold_hit ||
          (m.entry_hit && query[q].htn !== m.htn) || (m.hold_hit && query[q].hold_slot !== m.hold_slot))
        mismatch($sformatf("query %0d d%0d line %h: %p, model %p", q, query_domain[q], query_line[q], query[q],
                           m));
    end
  endtask

  task automatic check_sweeps();
    int s = model.init_state();
    if (s == 0 && init_done !== 1'b0) mismatch("init_done_o high before the initialization sweep can end");
    if (s == 2 && init_done !== 1'b1) mismatch("init_done_o low after the initialization sweep");
    for (int d = 0; d < MaxDomains; d++) begin
      int w = model.sweep_state(d);
      if (w == 2 && sweep_busy[d] !== 1'b1) mismatch($sformatf("sweep_busy_o[%0d] low during the sweep", d));
      if (w == 0 && sweep_busy[d] !== 1'b0) mismatch($sformatf("sweep_busy_o[%0d] high with no sweep", d));
    end
    if (drained !== model.drained_now())
      mismatch($sformatf("drained_o %b, model %b", drained, model.drained_now()));
  endtask

  // Queries aim at lines the table or holds may hold
  function automatic line_offset_t query_pick(int q);
    query_rng = query_rng * 1103515245 + 12345;
    query_domain[q] = domain_t'(query_rng[25:24]);
    if (query_rng[20]) begin
      int d = int'(query_domain[q]);
      return model.entry[d][query_rng[15:10]].line;
    end
    for (int s = 0; s < HoldSlots; s++) begin
      int k = (int'(query_rng[15:8]) + s) % HoldSlots;
      if (model.hold_valid[k] && model.hold_domain[k] == query_domain[q]) return model.hold_line[k];
    end
    return line_offset_t'(query_rng[30:9]);
  endfunction

  initial begin
    rst_n = 1'b0;

    cycle = 0;
    checks = 0;
    sweep_request = '0;
    foreach (sweep_when_tc[d]) sweep_when_tc[d] = -1;
    recovery = '0;
    sweep_start = '0;
    req_valid = 1'b0;
    req = '0;
    label = '0;
    event_valid = '0;
    events = '0;
    confirmed = '0;
    hold_valid = '0;
    holds = '0;
    release_valid = '0;
    release_slot = '0;
    query_domain = '0;
    query_line = '0;
    back_inv_take = '0;
    wait (enabled);
    repeat (3) @(posedge clk_i);
    forever begin
      @(posedge clk_i);
      #1;
      if (!rst_n) begin
        cycle = 0;
        model.reset();
      end
      if (drain_pending) begin
        tables.sf_way_drain = drain_next;
        model.tables.sf_way_drain = drain_next;
        drain_pending = 1'b0;
      end
      in = '{default: 0};
      in.time_now = time_i;
      for (int d = 0; d < MaxDomains; d++) begin
        if (sweep_when_tc[d] >= 0 && time_i.run && Tables.home_owner[time_i.turn] == domain_t'(d) &&
            int'(time_i.turn_cycle) == sweep_when_tc[d]) begin
          sweep_request[d] = 1'b1;
          sweep_when_tc[d] = -1;
        end
      end
      in.sweep_start = sweep_request;
      sweep_request = '0;
      home.drive(in, cycle, model);
      for (int q = 0; q < Queries; q++) begin
        query_line[q] = query_pick(q);
        in.query_domain[q] = query_domain[q];
        in.query_line[q] = query_line[q];
      end
      // Ready back-invalidations are taken in about half of their cycles
      for (int d = 0; d < MaxDomains; d++) begin
        take_rng = take_rng * 1103515245 + 12345;
        in.back_inv_take[d] = rst_n && model.back_inv_ready(d) >= 0 && take_rng[16];
      end
      back_inv_take = in.back_inv_take;
      recovery = in.recovery;
      sweep_start = in.sweep_start;
      req_valid = in.req_valid;
      req = in.req;
      label = in.label;
      event_valid = in.event_valid;
      events = in.events;
      confirmed = in.confirmed;
      hold_valid = in.hold_valid;
      holds = in.holds;
      release_valid = in.release_valid;
      release_slot = in.release_slot;
      #1;
      check_entries();
      check_queries();
      check_sweeps();
      if ($test$plusargs("trace")) begin
        if (in.req_valid)
          $display("%0d req %s started %b busy %b full %b htn %0d", cycle, op_name(in.req), start.started, start.busy,
                   start.full, start.htn);
        if (act_valid) $display("%0d act %p", cycle, act);
        if (in.label != 0) $display("%0d label %b", cycle, in.label);
        if (in.sweep_start != 0) $display("%0d sweep start %b", cycle, in.sweep_start);
        for (int p = 0; p < EventPorts; p++) if (in.event_valid[p]) $display("%0d event %p", cycle, in.events[p]);
        for (int d = 0; d < MaxDomains; d++)
          if (in.confirmed[d] != 0) $display("%0d confirmed d%0d %h", cycle, d, in.confirmed[d]);
      end
      exp = model.step(in);
      check_outputs();
      home.observe(cycle, exp);
      checks++;
      if ($test$plusargs("trace") && cycle % 500 == 0) $display("%s cycle %0d init %0d count %0d started %0d refused %0d q0 %0d", name, cycle, model.init_state(), model.init_count, home.n_started, home.n_refused, home.queue[0].size());
      cycle++;
      if (!rst_n) rst_n = 1'b1;
    end
  end

endmodule
