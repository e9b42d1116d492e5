// Snoop filter testbench: reference model and home stimulus

package lc_sf_tb_pkg;

  import lc_pkg::*;
  import lc_sf_pkg::*;

  localparam int unsigned Ways = 16;
  localparam int unsigned Entries = SfEntries;
  localparam int unsigned HoldSlots = SfHoldSlots;
  localparam int unsigned EventPorts = 4;
  localparam int unsigned HoldPorts = 2;
  localparam int unsigned Queries = 2;
  localparam int unsigned SweepSets = 1024;
  localparam int unsigned AnswerBuffers = 2;

  // Cycles after the last sweep turn in which the end of a sweep is not judged
  localparam int unsigned SweepSlack = 8;

  string test_name = "";
  bit failed;

  function automatic void fail(string msg);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED %s: %s", test_name, msg);
    end
    $fatal(1, "%s", msg);
  endfunction

  typedef struct packed {
    logic [11:0]  tag;
    lc_sf_state_e state;
  } way_t;

  // Operation classes
  function automatic bit is_read(lc_sf_op_e op);
    return op inside {LC_SF_OP_READ_SHARED, LC_SF_OP_READ_UNIQUE, LC_SF_OP_CLEAN_UNIQUE};
  endfunction

  function automatic bit is_peer_read(lc_sf_req_t req);
    return is_read(req.op) && req.source == LC_SF_SRC_PEER;
  endfunction

  function automatic bit has_label(lc_sf_op_e op);
    return is_read(op) || op == LC_SF_OP_WRITE_BACK;
  endfunction

  function automatic bit reads_filter(lc_sf_req_t req);
    if (is_read(req.op) || req.op == LC_SF_OP_RECALL) return 1'b1;
    if (req.op inside {LC_SF_OP_WRITE_BACK, LC_SF_OP_EVICT}) return req.source == LC_SF_SRC_PEER;
    return 1'b0;
  endfunction

  function automatic lc_sf_kind_e kind_of(lc_sf_req_t req);
    case (req.op)
      LC_SF_OP_WRITE_BACK: return LC_SF_KIND_WRITE_BACK;
      LC_SF_OP_EVICT: return LC_SF_KIND_EVICT;
      LC_SF_OP_RECALL: return LC_SF_KIND_RECALL;
      default: return req.source == LC_SF_SRC_PEER ? LC_SF_KIND_PEER_READ : LC_SF_KIND_LOCAL_READ;
    endcase
  endfunction

  function automatic int unsigned turn_cycle_of(lc_sf_op_e op);
    if (is_read(op)) return 0;
    if (op inside {LC_SF_OP_WRITE_BACK, LC_SF_OP_DIRTY_WRITE}) return 1;
    return 2;
  endfunction

  function automatic int unsigned set_of(line_offset_t line);
    return int'(line[9:0]);
  endfunction

  function automatic string op_name(lc_sf_req_t req);
    string src;
    src = req.source == LC_SF_SRC_LOCAL ? "local" : req.source == LC_SF_SRC_PEER ? "peer" : "orphan";
    return $sformatf("%s %s d%0d line %h", src, req.op.name(), req.domain, req.line);
  endfunction

  // One operation in the pipeline
  typedef struct {
    bit           valid;
    lc_sf_req_t   req;
    int           htn;
    bit           recovery;
    bit           drop;
    lc_sf_state_e x;
    int           way;
    bit           write_pre;
    lc_sf_state_e filter_new;
    lc_sf_snoop_e snoop_local;
    lc_sf_snoop_e snoop_peer;
    bit           mem_data;
    bit           mem_write;
    lc_sf_grant_e grant_writable;
    lc_sf_grant_e grant_read_only;
    bit           untracked;
    bit           shared;
    bit           victim;
    bit           victim_behind;
    line_offset_t victim_line;
    int           victim_htn;
    bit           drain;
    int           drain_set;
    bit [Ways-1:0] drain_ways;
    bit           drain_last;
    longint       start;
  } op_t;

  function automatic op_t no_op();
    op_t o;
    o.valid = 1'b0;
    o.req = '0;
    o.htn = 0;
    o.recovery = 1'b0;
    o.drop = 1'b0;
    o.x = LC_SF_I;
    o.way = -1;
    o.write_pre = 1'b0;
    o.filter_new = LC_SF_I;
    o.snoop_local = LC_SF_SNP_NONE;
    o.snoop_peer = LC_SF_SNP_NONE;
    o.mem_data = 1'b0;
    o.mem_write = 1'b0;
    o.grant_writable = LC_SF_GRANT_NONE;
    o.grant_read_only = LC_SF_GRANT_NONE;
    o.untracked = 1'b0;
    o.shared = 1'b0;
    o.victim = 1'b0;
    o.victim_behind = 1'b0;
    o.victim_line = '0;
    o.victim_htn = 0;
    o.drain = 1'b0;
    o.drain_set = 0;
    o.drain_ways = '0;
    o.drain_last = 1'b0;
    o.start = 0;
    return o;
  endfunction

  // Inputs of one cycle
  typedef struct {
    lc_time_t                               time_now;
    logic [MaxDomains-1:0]                  recovery;
    logic [MaxDomains-1:0]                  sweep_start;
    logic                                   req_valid;
    lc_sf_req_t                             req;
    lc_sf_label_t                           label;
    logic [EventPorts-1:0]                  event_valid;
    lc_sf_event_t [EventPorts-1:0]          events;
    logic [MaxDomains-1:0][Entries-1:0]     confirmed;
    logic [HoldPorts-1:0]                   hold_valid;
    lc_sf_hold_t [HoldPorts-1:0]            holds;
    logic [HoldPorts-1:0]                   release_valid;
    hold_slot_t [HoldPorts-1:0]             release_slot;
    domain_t [Queries-1:0]                  query_domain;
    line_offset_t [Queries-1:0]             query_line;
    logic [MaxDomains-1:0]                  back_inv_take;
  } inputs_t;

  // Expected outputs of one cycle, with the fields the contract fixes
  typedef struct {
    bit           start_check;
    bit           started;
    bit           busy_care;
    bit           busy;
    bit           full_care;
    bit           full;
    bit           htn_care;
    htn_t         htn;
    bit           cancel_valid;
    lc_sf_cancel_t cancel;
    bit           act_valid;
    lc_sf_act_t   act;
    bit           old_care;
    bit           write_care;
    bit           new_care;
    bit           victim_care;
    bit [MaxDomains-1:0] back_inv_valid;
    lc_sf_back_inv_t back_inv[MaxDomains];
  } expect_t;

  class lc_sf_tb_model;
    lc_tables_t tables;
    way_t filt[int];
    lc_sf_entry_t entry[MaxDomains][Entries];
    bit hold_valid[HoldSlots];
    domain_t hold_domain[HoldSlots];
    line_offset_t hold_line[HoldSlots];
    int victim_ptr[MaxDomains];
    int answers[MaxDomains];
    op_t pipe[4];
    op_t last_write;
    longint cycle;

    // Sweeps: counted turn cycles 3 and the cycle of the last one
    int init_count;
    longint init_end;
    bit sweep_on[MaxDomains];
    int sweep_count[MaxDomains];
    longint sweep_end[MaxDomains];

    // Drain walks: draining ways of each domain, the set reached and the ways drained
    bit [Ways-1:0] walk_ways[MaxDomains];
    int walk_set[MaxDomains];
    bit walking[MaxDomains];
    bit [Ways-1:0] drained;

    // Coverage
    int cov[string];

    // Fates of recent operations on the filter, for the packed-word cases
    typedef struct {
      longint start;
      int     domain;
      int     set;
      int     way;
      string  fate;
    } fate_t;
    fate_t fates[$];

    function new(lc_tables_t t);
      tables = t;
      reset();
    endfunction

    function void reset();
      filt.delete();
      foreach (entry[d, e]) entry[d][e] = '0;
      foreach (hold_valid[s]) hold_valid[s] = 1'b0;
      foreach (victim_ptr[d]) victim_ptr[d] = 0;
      foreach (answers[d]) answers[d] = 0;
      foreach (pipe[i]) pipe[i] = no_op();
      last_write = no_op();
      cycle = 0;
      init_count = 0;
      init_end = -1;
      foreach (sweep_on[d]) begin
        sweep_on[d] = 1'b0;
        sweep_count[d] = 0;
        sweep_end[d] = -1;
      end
      foreach (walk_ways[d]) begin
        walk_ways[d] = '0;
        walk_set[d] = 0;
        walking[d] = 1'b0;
      end
      drained = '0;
    endfunction

    // Ways that read drained now
    function bit [Ways-1:0] drained_now();
      return drained & tables.sf_way_drain[Ways-1:0];
    endfunction

    function bit [Ways-1:0] draining(int d);
      bit [Ways-1:0] m;
      for (int w = 0; w < Ways; w++) m[w] = owns(d, w) && tables.sf_way_drain[w];
      return m;
    endfunction

    function void hit(string key);
      if (cov.exists(key)) cov[key]++;
      else cov[key] = 1;
    endfunction

    // Two operations of one domain on different sets of one bank word of
    // one way, started 1 to 3 cycles apart, named in start order
    function void note_fate(op_t o, string fate);
      fate_t f;
      f.start = o.start;
      f.domain = int'(o.req.domain);
      f.set = o.drain ? o.drain_set : int'(set_of(o.req.line));
      f.way = o.way;
      f.fate = fate;
      foreach (fates[i]) begin
        fate_t e = fates[i];
        longint distance = (f.start > e.start) ? f.start - e.start : e.start - f.start;
        if (e.domain == f.domain && e.set / 4 == f.set / 4 && e.set != f.set && e.way == f.way &&
            e.way >= 0 && distance >= 1 && distance <= 3) begin
          if (e.start < f.start) hit($sformatf("same word d=%0d %s then %s", distance, e.fate, f.fate));
          else hit($sformatf("same word d=%0d %s then %s", distance, f.fate, e.fate));
        end
      end
      fates.push_back(f);
      if (fates.size() > 16) void'(fates.pop_front());
    endfunction

    function int count(string key);
      return cov.exists(key) ? cov[key] : 0;
    endfunction

    function way_t way_at(int unsigned set, int unsigned way);
      int key = int'(set * Ways + way);
      return filt.exists(key) ? filt[key] : '0;
    endfunction

    // 0 not done, 1 not judged, 2 done
    function int init_state();
      if (init_count < SweepSets - 1) return 0;
      if (init_end >= 0 && cycle > init_end + SweepSlack) return 2;
      return 1;
    endfunction

    // 0 idle, 1 not judged, 2 running
    function int sweep_state(int d);
      if (!sweep_on[d]) return 0;
      if (sweep_count[d] < SweepSets - 1) return 2;
      if (sweep_end[d] >= 0 && cycle > sweep_end[d] + SweepSlack) return 0;
      return 1;
    endfunction

    function int free_count(int d);
      int n = 0;
      for (int e = 0; e < Entries; e++) if (!entry[d][e].valid) n++;
      return n;
    endfunction

    function int line_entry(int d, line_offset_t line);
      for (int e = 0; e < Entries; e++) if (entry[d][e].valid && entry[d][e].line == line) return e;
      return -1;
    endfunction

    // A busy victim goes behind its own peer read when that read is past
    // stage 3 and still has something outstanding
    function bit behind_ok(lc_sf_entry_t c);
      return c.kind == LC_SF_KIND_PEER_READ && !c.in_pipe && !c.back_inv_wait && !c.back_inv_next &&
          (c.rsp_pending || c.local_snoop || c.write_needed || c.write_busy);
    endfunction

    function bit idle_entry(lc_sf_entry_t c);
      return !(c.in_pipe | c.local_snoop | c.peer_snoop | c.write_needed | c.write_busy | c.rsp_pending |
               c.back_inv_wait | c.back_inv_next | c.confirm);
    endfunction

    // Open only because the peer has not yet dropped its copy
    function bit confirm_alone(lc_sf_entry_t c);
      lc_sf_entry_t rest = c;
      rest.confirm = 1'b0;
      return c.valid && c.confirm && idle_entry(rest);
    endfunction

    // Lowest entry of the domain whose back-invalidation may leave now
    function int back_inv_ready(int d);
      for (int e = 0; e < Entries; e++) begin
        lc_sf_entry_t c = entry[d][e];
        if (c.valid && c.back_inv_next && !(c.in_pipe | c.local_snoop | c.peer_snoop | c.write_needed |
                                            c.write_busy | c.rsp_pending | c.back_inv_wait))
          return e;
      end
      return -1;
    endfunction

    function int line_hold(int d, line_offset_t line);
      for (int s = 0; s < HoldSlots; s++)
        if (hold_valid[s] && hold_domain[s] == d && hold_line[s] == line) return s;
      return -1;
    endfunction

    // Held write-back or evict from the peer, in a tracker slot
    function int peer_hold(int d, line_offset_t line);
      for (int s = 0; s < 128; s++)
        if (hold_valid[s] && hold_domain[s] == d && hold_line[s] == line) return s;
      return -1;
    endfunction

    function bit table_idle(int d);
      for (int e = 0; e < Entries; e++) if (entry[d][e].valid) return 0;
      for (int i = 0; i < 4; i++) if (pipe[i].valid && pipe[i].req.domain == d) return 0;
      return 1;
    endfunction

    function lc_sf_query_t query(domain_t d, line_offset_t line);
      lc_sf_query_t q = '0;
      int e = line_entry(d, line);
      int s = line_hold(d, line);
      if (e >= 0) begin
        q.entry_hit = 1'b1;
        q.htn = htn_t'(e);
      end
      if (s >= 0) begin
        q.hold_hit = 1'b1;
        q.hold_slot = hold_slot_t'(s);
      end
      return q;
    endfunction

    // The home gives an entry one confirm event at most, so a confirmation
    // never meets a second event in one cycle
    function void confirm_event(int d, int e);
      if (entry[d][e].confirm) fail($sformatf("test sent a second confirm event to entry d%0d htn %0d", d, e));
      hit("confirm set");
    endfunction

    // Decision table
    function void decide(ref op_t o, input lc_sf_state_e x, input bit hit_way);
      bit snoop;
      o.x = x;
      o.write_pre = 1'b0;
      o.filter_new = LC_SF_I;
      o.snoop_local = LC_SF_SNP_NONE;
      o.snoop_peer = LC_SF_SNP_NONE;
      o.mem_data = 1'b0;
      o.mem_write = 1'b0;
      o.grant_writable = LC_SF_GRANT_NONE;
      o.grant_read_only = LC_SF_GRANT_NONE;
      o.untracked = 1'b0;
      case (o.req.op)
        LC_SF_OP_READ_SHARED, LC_SF_OP_READ_UNIQUE, LC_SF_OP_CLEAN_UNIQUE: begin
          o.mem_data = 1'b1;
          if (o.req.source == LC_SF_SRC_LOCAL && o.req.op == LC_SF_OP_READ_SHARED && x == LC_SF_U &&
              !o.recovery && answers[o.req.domain] < AnswerBuffers) begin
            o.shared = 1'b1;
            o.snoop_peer = LC_SF_SNP_SHARED;
            o.write_pre = hit_way;
            o.filter_new = LC_SF_S;
            o.grant_writable = LC_SF_GRANT_S;
            o.grant_read_only = LC_SF_GRANT_S;
          end else if (o.req.source == LC_SF_SRC_LOCAL) begin
            if (o.req.op == LC_SF_OP_READ_SHARED) snoop = x == LC_SF_U || o.recovery;
            else snoop = x != LC_SF_I || o.recovery;
            if (snoop) begin
              o.snoop_peer = LC_SF_SNP_INV;
              o.write_pre = hit_way;
            end
            if (o.req.op == LC_SF_OP_READ_SHARED) begin
              o.grant_writable = (x == LC_SF_S && !snoop) ? LC_SF_GRANT_S : LC_SF_GRANT_E;
              o.grant_read_only = LC_SF_GRANT_S;
            end else begin
              o.grant_writable = LC_SF_GRANT_E;
              o.grant_read_only = LC_SF_GRANT_E;
            end
          end else begin
            o.untracked = x == LC_SF_U && o.req.op != LC_SF_OP_CLEAN_UNIQUE;
            o.write_pre = 1'b1;
            if (o.req.op == LC_SF_OP_READ_SHARED) begin
              o.snoop_local = LC_SF_SNP_SHARED;
              o.filter_new = LC_SF_S;
              o.grant_writable = LC_SF_GRANT_S;
            end else begin
              o.snoop_local = LC_SF_SNP_INV;
              o.filter_new = LC_SF_U;
              o.grant_writable = LC_SF_GRANT_E;
              if (o.req.op == LC_SF_OP_CLEAN_UNIQUE && x != LC_SF_I) begin
                o.grant_writable = LC_SF_GRANT_UNIQUE_ONLY;
                o.mem_data = 1'b0;
              end
            end
            o.grant_read_only = o.grant_writable;
          end
        end
        LC_SF_OP_WRITE_BACK: begin
          o.mem_write = 1'b1;
          if (o.req.source == LC_SF_SRC_PEER) begin
            o.write_pre = hit_way;
            o.untracked = x != LC_SF_U;
          end
        end
        LC_SF_OP_EVICT: begin
          o.write_pre = hit_way;
          o.untracked = x == LC_SF_I;
        end
        LC_SF_OP_RECALL: begin
          o.snoop_local = LC_SF_SNP_INV;
          if (x != LC_SF_I || o.recovery) o.snoop_peer = LC_SF_SNP_INV;
          o.write_pre = hit_way;
        end
        default: o.mem_write = 1'b1;
      endcase
    endfunction

    function bit owns(int d, int way);
      return tables.sf_way_owner[way] == domain_t'(d);
    endfunction

    // A way that may take a new line
    function bit allocates(int d, int way);
      return owns(d, way) && !tables.sf_way_drain[way];
    endfunction

    // One cycle: expected outputs from the state of this cycle, then the next state
    function expect_t step(inputs_t in);
      expect_t exp = '{default: 0};
      op_t s0 = no_op();
      op_t s1 = pipe[1];
      op_t s3 = pipe[3];
      lc_sf_entry_t next[MaxDomains][Entries];
      bit run = in.time_now.run;
      int tc = int'(in.time_now.turn_cycle);
      int owner = int'(tables.home_owner[in.time_now.turn]);
      bit cancel_now = 1'b0;
      int victim_entry = -1;
      op_t prev_write = last_write;
      int answer_delta[MaxDomains] = '{default: 0};
      bit answer_reset[MaxDomains] = '{default: 0};

      next = entry;

      // Back-invalidations ready in this cycle
      for (int d = 0; d < MaxDomains; d++) begin
        int e = back_inv_ready(d);
        exp.back_inv[d] = '0;
        if (e >= 0) begin
          exp.back_inv_valid[d] = 1'b1;
          exp.back_inv[d].htn = htn_t'(e);
          exp.back_inv[d].line = entry[d][e].line;
          exp.back_inv[d].probe = entry[d][e].back_inv_probe;
        end else if (in.back_inv_take[d]) begin
          fail($sformatf("test took a back-invalidation of domain %0d with none ready", d));
        end
      end

      // Sweep starts drop the filter writes in flight
      for (int d = 0; d < MaxDomains; d++) begin
        if (in.sweep_start[d] && init_state() == 0) hit("sweep start ignored before init");
        if (in.sweep_start[d] && init_state() == 1) fail("test started a sweep at the end of the initialization");
        if (in.sweep_start[d] && init_state() == 2) begin
          for (int i = 1; i < 4; i++) if (pipe[i].valid && pipe[i].req.domain == d) pipe[i].drop = 1'b1;
          s1 = pipe[1];
          s3 = pipe[3];
          if (in.req_valid && in.req.domain == d) fail("test offered an operation in its domain's sweep start cycle");
          if (pipe[1].valid && pipe[1].req.domain == d && pipe[1].req.op == LC_SF_OP_READ_SHARED)
            fail("test started a sweep with a read-shared in stage 1");
        end
      end

      // Stage 3 of a drain walk: the back-invalidation of the line found, if any
      if (s3.valid && s3.drain) begin
        int d = int'(s3.req.domain);
        if (s3.victim) begin
          lc_sf_act_t a = '0;
          a.domain = s3.req.domain;
          a.op = LC_SF_OP_DRAIN;
          a.source = LC_SF_SRC_PEER;
          a.line = line_offset_t'(s3.drain_set);
          a.recovery = s3.recovery;
          a.filter_write = !s3.drop;
          a.victim = 1'b1;
          a.victim_line = s3.victim_line;
          a.victim_htn = htn_t'(s3.victim_htn);
          a.victim_snoop = LC_SF_SNP_INV;
          exp.act_valid = 1'b1;
          exp.act = a;
          exp.write_care = 1'b1;
          exp.new_care = a.filter_write;
          exp.victim_care = 1'b1;
          if (a.filter_write) filt[s3.drain_set * Ways + s3.way] = '0;
          next[d][s3.victim_htn].in_pipe = 1'b0;
          next[d][s3.victim_htn].peer_snoop = 1'b1;
          hit("drain back-invalidation");
        end
        if (s3.victim) note_fate(s3, s3.drop ? "dropped" : "written");
        if (s3.drain_last) begin
          drained |= s3.drain_ways;
          hit("drain walk done");
        end
        last_write = (s3.victim && !s3.drop) ? s3 : no_op();
        s3.valid = 1'b0;
      end

      // Stage 3
      if (s3.valid) begin
        lc_sf_act_t a = '0;
        bit denied = has_label(s3.req.op) && !in.label.allow;
        a.domain = s3.req.domain;
        a.op = s3.req.op;
        a.source = s3.req.source;
        a.line = s3.req.line;
        a.htn = s3.req.op == LC_SF_OP_DIRTY_WRITE ? s3.req.htn : htn_t'(s3.htn);
        a.id = s3.req.id;
        a.denied = denied;
        a.recovery = s3.recovery;
        a.untracked = s3.untracked;
        a.filter_old = s3.x;
        a.filter_write = s3.write_pre && !denied && !s3.drop;
        a.filter_new = s3.filter_new;
        a.snoop_local = (denied && s3.snoop_local != LC_SF_SNP_NONE) ? LC_SF_SNP_PROBE : s3.snoop_local;
        a.snoop_peer = (denied && s3.snoop_peer != LC_SF_SNP_NONE) ? LC_SF_SNP_PROBE : s3.snoop_peer;
        a.mem_data = s3.mem_data;
        a.mem_write = s3.mem_write;
        a.grant = in.label.write_allow ? s3.grant_writable : s3.grant_read_only;
        a.victim = s3.victim;
        a.victim_line = s3.victim_line;
        a.victim_htn = htn_t'(s3.victim_htn);
        a.victim_snoop = s3.victim ? (denied ? LC_SF_SNP_PROBE : LC_SF_SNP_INV) : LC_SF_SNP_NONE;
        exp.act_valid = 1'b1;
        exp.act = a;
        exp.old_care = reads_filter(s3.req);
        exp.write_care = 1'b1;
        exp.new_care = a.filter_write;
        exp.victim_care = s3.victim;

        if (reads_filter(s3.req) && s3.write_pre) begin
          note_fate(s3, a.filter_write ? "written" : (denied ? "denied" : "dropped"));
        end
        last_write = a.filter_write ? s3 : no_op();
        if (a.filter_write) begin
          int key = int'(set_of(s3.req.line) * Ways + s3.way);
          filt[key] = '{tag: s3.req.line[21:10], state: s3.filter_new};
        end

        // Table flags of stage 3
        if (s3.req.op != LC_SF_OP_DIRTY_WRITE) begin
          int d = int'(s3.req.domain);
          next[d][s3.htn].in_pipe = 1'b0;
          if (has_label(s3.req.op)) begin
            next[d][s3.htn].denied = denied;
            next[d][s3.htn].writable = in.label.write_allow;
          end
          next[d][s3.htn].local_snoop = a.snoop_local != LC_SF_SNP_NONE;
          next[d][s3.htn].peer_snoop = a.snoop_peer != LC_SF_SNP_NONE;
          if (s3.req.op == LC_SF_OP_WRITE_BACK) next[d][s3.htn].write_busy = 1'b1;
          next[d][s3.htn].snoop_shared = a.snoop_peer == LC_SF_SNP_SHARED;
          if (s3.shared && (denied || s3.drop)) answer_delta[d]--;
          else if (s3.shared) next[d][s3.htn].answer_buffer = 1'b1;
          if (is_read(s3.req.op)) next[d][s3.htn].rsp_pending = 1'b1;
          if (s3.victim) begin
            next[d][s3.victim_htn].in_pipe = 1'b0;
            next[d][s3.victim_htn].peer_snoop = 1'b1;
          end
          if (s3.victim_behind) begin
            next[d][s3.victim_htn].back_inv_wait = 1'b0;
            next[d][s3.victim_htn].back_inv_next = 1'b1;
            next[d][s3.victim_htn].back_inv_probe = denied;
          end
        end
        hit($sformatf("act %s %s x=%s den=%0d rec=%0d", s3.req.source.name(), s3.req.op.name(),
                      s3.x.name(), denied, s3.recovery));
        if (s3.shared) hit($sformatf("snoop-shared den=%0d", denied));
        if (s3.req.op == LC_SF_OP_READ_SHARED && s3.req.source == LC_SF_SRC_LOCAL && s3.x == LC_SF_U &&
            !s3.recovery && !s3.shared)
          hit("snoop-invalidate with no answer buffer free");
        if (s3.victim) hit("victim");
        if (s3.victim_behind) hit($sformatf("victim behind its peer read den=%0d", denied));
        if (s3.drop) hit("dropped write");
      end

      if (!s3.valid && !pipe[3].drain) last_write = no_op();

      // Stage 0
      if (in.req_valid) begin
        int d = int'(in.req.domain);
        exp.start_check = 1'b1;
        if (!run || tc == 3 || owner != d || turn_cycle_of(in.req.op) != tc)
          fail($sformatf("test offered %s outside its turn cycle", op_name(in.req)));
        if (init_state() == 1 || (in.req.source == LC_SF_SRC_PEER && sweep_state(d) == 1))
          fail($sformatf("test offered %s where the contract gives no result", op_name(in.req)));
        if (init_state() == 0 || (in.req.source == LC_SF_SRC_PEER && sweep_state(d) == 2)) begin
          hit(init_state() == 0 ? "refused before init" : "refused in sweep");
        end else if (in.req.op == LC_SF_OP_DIRTY_WRITE) begin
          exp.started = 1'b1;
          exp.busy_care = 1'b1;
          exp.full_care = 1'b1;
        end else begin
          int need = 1;
          bit busy = line_entry(d, in.req.line) >= 0;
          if (!(in.req.op inside {LC_SF_OP_WRITE_BACK, LC_SF_OP_EVICT}) && line_hold(d, in.req.line) >= 0)
            busy = 1'b1;
          if (in.req.after_peer && peer_hold(d, in.req.line) >= 0) begin
            if (!busy) hit("refused after a peer hold");
            busy = 1'b1;
          end else if (in.req.op == LC_SF_OP_WRITE_BACK && in.req.source == LC_SF_SRC_LOCAL &&
                       peer_hold(d, in.req.line) >= 0 && !busy) begin
            hit("local write-back beside a peer hold");
          end
          if (is_peer_read(in.req)) need++;
          if (pipe[1].valid && pipe[1].req.domain == d && (is_peer_read(pipe[1].req) || pipe[1].drain)) need++;
          exp.busy_care = 1'b1;
          exp.busy = busy;
          if (!busy) begin
            exp.full_care = 1'b1;
            exp.full = free_count(d) < need;
          end
          exp.started = !busy && !exp.full;
          if (busy) hit("refused busy");
          else if (exp.full) hit(is_peer_read(in.req) ? "refused full peer read" : "refused full");
          if (exp.full && need == 2 && !is_peer_read(in.req)) hit("refused full behind a peer read");
          if (exp.started) begin
            for (int e = 0; e < Entries; e++) begin
              if (!entry[d][e].valid) begin
                s0.htn = e;
                break;
              end
            end
            exp.htn_care = 1'b1;
            exp.htn = htn_t'(s0.htn);
          end
        end
        if (exp.started) begin
          s0.valid = 1'b1;
          s0.req = in.req;
          s0.recovery = in.recovery[d];
          if (in.req.op == LC_SF_OP_DIRTY_WRITE) begin
            next[d][in.req.htn].write_busy = 1'b1;
            next[d][in.req.htn].write_needed = 1'b0;
          end else begin
            lc_sf_entry_t n = '0;
            n.valid = 1'b1;
            n.line = in.req.line;
            n.kind = kind_of(in.req);
            n.op = in.req.op;
            n.source = in.req.source;
            n.recovery = in.recovery[d];
            n.in_pipe = 1'b1;
            next[d][s0.htn] = n;
          end
        end
      end

      // Stage 1 of a drain walk: the first line left in the draining ways
      if (s1.valid && s1.drain) begin
        int d = int'(s1.req.domain);
        int found = -1;
        bit more = 1'b0;
        bit take = 1'b0;
        bit changed = draining(d) != walk_ways[d];
        for (int w = 0; w < Ways; w++) begin
          if (!s1.drain_ways[w] || way_at(s1.drain_set, w).state == LC_SF_I) continue;
          if (found < 0) found = w;
          else more = 1'b1;
        end
        if (found >= 0) begin
          line_offset_t line = {way_at(s1.drain_set, found).tag, 10'(s1.drain_set)};
          bit busy = line_entry(d, line) >= 0 || line_hold(d, line) >= 0 ||
              (s0.valid && s0.req.domain == d && s0.req.op != LC_SF_OP_DIRTY_WRITE && s0.req.line == line);
          if (busy) hit("drain line busy");
          for (int e = Entries - 1; e >= 0 && !busy; e--) begin
            if (!entry[d][e].valid) begin
              victim_entry = e;
              break;
            end
          end
          if (!busy && victim_entry < 0) hit("drain table full");
          if (victim_entry >= 0) begin
            lc_sf_entry_t n = '0;
            n.valid = 1'b1;
            n.line = line;
            n.kind = LC_SF_KIND_BACK_INV;
            n.op = LC_SF_OP_DRAIN;
            n.source = LC_SF_SRC_PEER;
            n.recovery = s1.recovery;
            n.in_pipe = 1'b1;
            next[d][victim_entry] = n;
            take = 1'b1;
            s1.victim = 1'b1;
            s1.victim_line = line;
            s1.victim_htn = victim_entry;
            s1.way = found;
          end
        end
        if (more && take) hit("drain second line in a set");
        if (!changed && (found < 0 || (take && !more))) begin
          if (s1.drain_set == int'(SweepSets) - 1) begin
            walking[d] = 1'b0;
            s1.drain_last = 1'b1;
          end else begin
            walk_set[d] = s1.drain_set + 1;
          end
        end
      end else if (s1.valid) begin
        int d = int'(s1.req.domain);
        int unsigned set = set_of(s1.req.line);
        lc_sf_state_e x = LC_SF_I;
        int hit_way = -1;
        int free_way = -1;
        if (reads_filter(s1.req)) begin
          for (int w = 0; w < Ways; w++) begin
            way_t v;
            if (!owns(d, w)) continue;
            v = way_at(set, w);
            if (v.state != LC_SF_I && v.tag == s1.req.line[21:10]) begin
              x = v.state;
              hit_way = w;
            end else if (v.state == LC_SF_I && free_way < 0 && allocates(d, w)) begin
              free_way = w;
            end
          end
        end
        decide(s1, x, hit_way >= 0);
        if (s1.shared) answer_delta[d]++;
        s1.way = hit_way;
        if (is_peer_read(s1.req) && hit_way < 0) begin
          if (free_way >= 0) begin
            s1.way = free_way;
          end else begin
            int v = -1;
            for (int i = 0; i < Ways; i++) begin
              int w = (victim_ptr[d] + i) % Ways;
              if (allocates(d, w)) begin
                v = w;
                break;
              end
            end
            if (v >= 0) begin
              victim_ptr[d] = (v + 1) % Ways;
              s1.way = v;
              s1.victim_line = {way_at(set, v).tag, set[9:0]};
            end else begin
              hit("peer read with no way to allocate");
            end
            s1.victim = 1'b1;
            if (v >= 0 && line_entry(d, s1.victim_line) >= 0 && line_hold(d, s1.victim_line) < 0 &&
                behind_ok(entry[d][line_entry(d, s1.victim_line)])) begin
              s1.victim = 1'b0;
              s1.victim_behind = 1'b1;
              s1.victim_htn = line_entry(d, s1.victim_line);
              next[d][s1.victim_htn].back_inv_wait = 1'b1;
            end else if (v < 0 || line_entry(d, s1.victim_line) >= 0 ||
                         line_hold(d, s1.victim_line) >= 0) begin
              cancel_now = 1'b1;
            end else if (s0.valid && s0.req.domain == d && s0.req.op != LC_SF_OP_DIRTY_WRITE &&
                         s0.req.line == s1.victim_line) begin
              cancel_now = 1'b1;
              hit("victim started in stage 0");
            end else begin
              for (int e = Entries - 1; e >= 0; e--) begin
                if (!entry[d][e].valid) begin
                  victim_entry = e;
                  break;
                end
              end
              if (victim_entry < 0) fail("model: no entry for a victim");
              s1.victim_htn = victim_entry;
            end
          end
        end

        // Forwarding cases seen
        if (pipe[2].valid && pipe[2].req.domain == d && set_of(pipe[2].req.line) == set)
          hit("same set one cycle apart");
        if (s3.valid && s3.req.domain == d && set_of(s3.req.line) == set && s3.write_pre)
          hit("same set two cycles apart");
        if (prev_write.valid && prev_write.req.domain == d && set_of(prev_write.req.line) == set)
          hit("same set three cycles apart");

        if (cancel_now) begin
          exp.cancel_valid = 1'b1;
          exp.cancel.domain = s1.req.domain;
          exp.cancel.op = s1.req.op;
          exp.cancel.source = s1.req.source;
          exp.cancel.line = s1.req.line;
          exp.cancel.id = s1.req.id;
          next[d][s1.htn] = '0;
          note_fate(s1, "cancelled");
          s1.valid = 1'b0;
          hit("cancel");
        end else if (victim_entry >= 0) begin
          lc_sf_entry_t n = '0;
          n.valid = 1'b1;
          n.line = s1.victim_line;
          n.kind = LC_SF_KIND_BACK_INV;
          n.in_pipe = 1'b1;
          next[d][victim_entry] = n;
        end
      end

      // Events take effect in the next cycle
      for (int p = 0; p < EventPorts; p++) begin
        if (in.event_valid[p]) begin
          int d = int'(in.events[p].domain);
          int e = int'(in.events[p].htn);
          case (in.events[p].kind)
            LC_SF_EV_PEER_ANSWER: begin
              next[d][e].peer_snoop = 1'b0;
              if (in.events[p].dirty && !(entry[d][e].kind == LC_SF_KIND_LOCAL_READ && entry[d][e].writable &&
                                          !entry[d][e].snoop_shared)) begin
                next[d][e].write_needed = 1'b1;
                hit("dirty peer answer written");
              end else if (in.events[p].dirty) begin
                hit("dirty peer answer taken as M");
              end
              if (in.events[p].confirm) begin
                confirm_event(d, e);
                next[d][e].confirm = 1'b1;
              end
              if (entry[d][e].answer_buffer && (!in.events[p].dirty || in.events[p].miss)) begin
                next[d][e].answer_buffer = 1'b0;
                answer_delta[d]--;
                hit(in.events[p].dirty ? "answer buffer back on a miss" : "answer buffer back on a clean answer");
              end
            end
            LC_SF_EV_LOCAL_ANSWER: begin
              next[d][e].local_snoop = 1'b0;
              if (in.events[p].dirty) next[d][e].write_needed = 1'b1;
            end
            LC_SF_EV_DONE: next[d][e].rsp_pending = 1'b0;
            default: begin
              next[d][e].write_busy = 1'b0;
              if (in.events[p].confirm) begin
                confirm_event(d, e);
                next[d][e].confirm = 1'b1;
              end
              if (entry[d][e].answer_buffer) begin
                next[d][e].answer_buffer = 1'b0;
                answer_delta[d]--;
                hit("answer buffer back on write done");
              end
            end
          endcase
        end
      end

      // Confirmations
      for (int d = 0; d < MaxDomains; d++) begin
        for (int e = 0; e < Entries; e++) begin
          if (!in.confirmed[d][e]) continue;
          if (!entry[d][e].confirm) fail($sformatf("test confirmed entry d%0d htn %0d, which waits for none", d, e));
          next[d][e].confirm = 1'b0;
          hit(confirm_alone(entry[d][e]) ? "confirmed_i closes an entry" : "confirmed_i with more outstanding");
        end
      end

      // Entries with nothing outstanding close
      for (int d = 0; d < MaxDomains; d++) begin
        for (int e = 0; e < Entries; e++) begin
          lc_sf_entry_t c = entry[d][e];
          if (c.valid && idle_entry(c)) next[d][e] = '0;
        end
      end

      // A taken back-invalidation turns its peer read's entry into one
      for (int d = 0; d < MaxDomains; d++) begin
        if (in.back_inv_take[d] && exp.back_inv_valid[d]) begin
          int e = int'(exp.back_inv[d].htn);
          next[d][e].kind = LC_SF_KIND_BACK_INV;
          next[d][e].denied = 1'b0;
          next[d][e].writable = 1'b0;
          next[d][e].back_inv_next = 1'b0;
          next[d][e].back_inv_probe = 1'b0;
          next[d][e].peer_snoop = 1'b1;
          hit(exp.back_inv[d].probe ? "back-invalidation probe behind a peer read" :
                                      "back-invalidation behind a peer read");
        end
      end

      // Holds
      for (int p = 0; p < HoldPorts; p++)
        if (in.hold_valid[p] && s0.valid && in.holds[p].domain == s0.req.domain && in.holds[p].line == s0.req.line)
          hit("hold in the start cycle");
      for (int p = 0; p < HoldPorts; p++) if (in.release_valid[p]) hold_valid[in.release_slot[p]] = 1'b0;
      for (int p = 0; p < HoldPorts; p++) begin
        if (in.hold_valid[p]) begin
          hold_valid[in.holds[p].slot] = 1'b1;
          hold_domain[in.holds[p].slot] = in.holds[p].domain;
          hold_line[in.holds[p].slot] = in.holds[p].line;
        end
      end

      // Sweeps
      if (run && tc == 3) begin
        if (init_count < SweepSets) begin
          init_count++;
          if (init_count == SweepSets) init_end = cycle;
        end
        if (sweep_on[owner] && sweep_count[owner] < SweepSets) begin
          for (int w = 0; w < Ways; w++) if (owns(owner, w)) filt[sweep_count[owner] * Ways + w] = '0;
          sweep_count[owner]++;
          if (sweep_count[owner] == SweepSets) sweep_end[owner] = cycle;
        end
      end
      for (int d = 0; d < MaxDomains; d++) begin
        if (sweep_on[d] && sweep_state(d) == 0 && sweep_count[d] == SweepSets) sweep_on[d] = 1'b0;
        if (in.sweep_start[d] && init_state() == 2) begin
          sweep_on[d] = 1'b1;
          sweep_count[d] = 0;
          sweep_end[d] = -1;
          foreach (filt[key]) if (owns(d, key % Ways)) filt[key] = '0;
          answer_reset[d] = 1'b1;
          for (int e = 0; e < Entries; e++) begin
            if (next[d][e].confirm && !entry[d][e].confirm)
              fail($sformatf("test gave a confirm event of domain %0d in its sweep start cycle", d));
            if (entry[d][e].confirm) hit("confirm cleared by a sweep start");
            next[d][e].answer_buffer = 1'b0;
            next[d][e].confirm = 1'b0;
          end
          hit("sweep start");
        end
      end

      // Drain walks: one set per turn cycle 3 of the domain's turns that no
      // sweep takes, and a restart from set 0 when the draining ways change
      if (run && tc == 3 && init_state() == 2 && walking[owner] && draining(owner) == walk_ways[owner]) begin
        if (sweep_state(owner) == 1) fail("test runs a drain walk at the end of a sweep");
        if (sweep_state(owner) == 0) begin
          if (s0.valid) fail("model: drain walk and an operation in one cycle");
          s0 = no_op();
          s0.valid = 1'b1;
          s0.drain = 1'b1;
          s0.req.domain = domain_t'(owner);
          s0.req.op = LC_SF_OP_DRAIN;
          s0.req.source = LC_SF_SRC_PEER;
          s0.recovery = in.recovery[owner];
          s0.drain_set = walk_set[owner];
          s0.drain_ways = walk_ways[owner];
        end
      end
      for (int d = 0; d < MaxDomains; d++) begin
        if (draining(d) != walk_ways[d]) begin
          walk_ways[d] = draining(d);
          walk_set[d] = 0;
          walking[d] = |draining(d);
          hit("drain walk start");
        end
      end
      drained &= tables.sf_way_drain[Ways-1:0];

      // Answer buffers: a count that a peer reset clears and a late give-back cannot take below zero
      for (int d = 0; d < MaxDomains; d++) begin
        answers[d] = answer_reset[d] ? 0 : answers[d] + answer_delta[d];
        if (answers[d] < 0) begin
          answers[d] = 0;
          hit("answer buffer given back after a peer reset");
        end
        if (answers[d] > int'(AnswerBuffers)) fail("model: answer buffers over the count");
      end

      entry = next;
      pipe[3] = pipe[2];
      pipe[2] = s1;
      s0.start = cycle;
      pipe[1] = s0;
      cycle++;
      return exp;
    endfunction
  endclass

  // Home side: queues of operations per domain, labels, events and holds
  typedef struct {
    lc_sf_req_t req;
    bit         allow;
    bit         write_allow;
    int         hold_slot;
    longint     hold_cycle;
    int         serial;
  } spec_t;

  typedef struct {
    int           slot;
    line_offset_t line;
    int           serial;
  } hold_todo_t;

  class lc_sf_tb_home;
    lc_tables_t tables;
    int unsigned rng[MaxDomains];
    spec_t queue[MaxDomains][$];
    hold_todo_t hold_todo[MaxDomains][$];
    int release_todo[MaxDomains][$];
    bit slot_used[HoldSlots];
    int serial;
    int next_id[MaxDomains];
    int sync_slot[MaxDomains];
    line_offset_t sync_line[MaxDomains];

    // Per domain controls
    bit frozen[MaxDomains];
    bit shared_ports;
    bit offer_on[MaxDomains];
    bit recovery[MaxDomains];
    int rate[MaxDomains];
    int recovery_rate[MaxDomains];
    int deny_rate[MaxDomains];
    int dirty_rate[MaxDomains];
    int delay_max[MaxDomains];
    int set_pool[MaxDomains][$];
    int tag_count[MaxDomains];

    // Confirmations and after_peer
    int confirm_rate[MaxDomains];
    int confirm_wait[MaxDomains];
    bit confirm_release[MaxDomains];
    int confirm_delay[MaxDomains];
    int after_peer_rate[MaxDomains];
    int pair_rate[MaxDomains];

    // Per entry bookkeeping
    longint due_local[MaxDomains][Entries];
    longint due_peer[MaxDomains][Entries];
    longint due_done[MaxDomains][Entries];
    longint due_write[MaxDomains][Entries];
    longint due_confirm[MaxDomains][Entries];
    bit dirty_given[MaxDomains][Entries];
    bit dirty_queued[MaxDomains][Entries];
    lc_sf_snoop_e snoop_local_kind[MaxDomains][Entries];
    lc_sf_snoop_e snoop_peer_kind[MaxDomains][Entries];
    int entry_slot[MaxDomains][Entries];

    // Offered and started operations by cycle
    spec_t offered;
    bit offered_valid;
    spec_t started[longint];
    int label_rng;

    // Counters
    int n_started;
    int n_refused;
    int n_cancelled;
    int n_acts;

    function new(lc_tables_t t, int unsigned seed);
      tables = t;
      for (int d = 0; d < MaxDomains; d++) begin
        rng[d] = seed * 32'h9E37_79B9 + d * 32'h85EB_CA6B + 1;
        frozen[d] = 1'b0;
        offer_on[d] = 1'b1;
        recovery[d] = 1'b0;
        rate[d] = 0;
        recovery_rate[d] = 0;
        deny_rate[d] = 0;
        dirty_rate[d] = 25;
        delay_max[d] = 12;
        tag_count[d] = 4;
        confirm_rate[d] = 0;
        confirm_wait[d] = 0;
        confirm_release[d] = 1'b0;
        confirm_delay[d] = 160;
        after_peer_rate[d] = 0;
        pair_rate[d] = 0;
        next_id[d] = 0;
        sync_slot[d] = -1;
        for (int e = 0; e < Entries; e++) begin
          due_local[d][e] = -1;
          due_peer[d][e] = -1;
          due_done[d][e] = -1;
          due_write[d][e] = -1;
          due_confirm[d][e] = -1;
          dirty_given[d][e] = 1'b0;
          dirty_queued[d][e] = 1'b0;
          entry_slot[d][e] = -1;
        end
      end
      foreach (slot_used[s]) slot_used[s] = 1'b0;
      serial = 0;
      shared_ports = 1'b1;
      label_rng = int'(seed) + 7;
      n_started = 0;
      n_refused = 0;
      n_cancelled = 0;
      n_acts = 0;
    endfunction

    // Per domain generator, so one domain's stimulus never depends on another's
    function int unsigned draw(int d, int unsigned range);
      int unsigned x = rng[d];
      x ^= x << 13;
      x ^= x >> 17;
      x ^= x << 5;
      rng[d] = x;
      return range == 0 ? 0 : x % range;
    endfunction

    function int free_slot(int d, lc_sf_src_e source);
      if (source == LC_SF_SRC_PEER) begin
        for (int g = 0; g < MaxGroups; g++) begin
          if (tables.group_owner[g] != domain_t'(d)) continue;
          for (int s = 8 * g; s < 8 * g + 8; s++) if (!slot_used[s]) return s;
        end
      end else begin
        int base = source == LC_SF_SRC_LOCAL ? 128 : 144;
        for (int s = base + 4 * d; s < base + 4 * d + 4; s++) if (!slot_used[s]) return s;
      end
      return -1;
    endfunction

    function bit line_held(int d, line_offset_t line);
      foreach (hold_todo[d][i]) if (hold_todo[d][i].line == line) return 1'b1;
      foreach (queue[d][i]) if (queue[d][i].hold_slot >= 0 && queue[d][i].req.line == line) return 1'b1;
      return 1'b0;
    endfunction

    // Queue an operation, placing its hold first for a write-back or evict
    function int push(int d, lc_sf_op_e op, lc_sf_src_e source, line_offset_t line, bit allow = 1'b1,
                      bit write_allow = 1'b1, bit with_hold = 1'b1, bit after_peer = 1'b0);
      spec_t s;
      s.req = '0;
      s.req.domain = domain_t'(d);
      s.req.op = op;
      s.req.source = source;
      s.req.line = line;
      s.req.id = AxiIdWidth'(next_id[d]++);
      s.req.after_peer = after_peer;
      s.allow = allow;
      s.write_allow = allow && write_allow;
      s.hold_slot = -1;
      s.hold_cycle = -1;
      s.serial = serial++;
      if (with_hold && op inside {LC_SF_OP_WRITE_BACK, LC_SF_OP_EVICT}) begin
        s.hold_slot = free_slot(d, source);
        if (s.hold_slot < 0) return -1;
        slot_used[s.hold_slot] = 1'b1;
        hold_todo[d].push_back('{slot: s.hold_slot, line: line, serial: s.serial});
      end
      queue[d].push_back(s);
      return s.serial;
    endfunction

    function void push_hold(int d, int slot, line_offset_t line);
      slot_used[slot] = 1'b1;
      hold_todo[d].push_back('{slot: slot, line: line, serial: -1});
    endfunction

    function void push_release(int d, int slot);
      release_todo[d].push_back(slot);
    endfunction

    // A peer write-back of the line is held first, and the local write-back
    // is queued ahead of it, so it is offered while only the peer hold exists
    function void push_behind_peer(int d, line_offset_t line, bit allow, bit write_allow, bit after_peer);
      spec_t local_wb;
      if (push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER, line, allow, write_allow) < 0) return;
      if (push(d, LC_SF_OP_WRITE_BACK, LC_SF_SRC_LOCAL, line, allow, write_allow, 1'b1, after_peer) < 0) return;
      local_wb = queue[d].pop_back();
      queue[d].insert(queue[d].size() - 1, local_wb);
    endfunction

    // Random operation on the domain's set pool
    function void generate_op(int d);
      int unsigned pick;
      line_offset_t line;
      lc_sf_op_e op;
      lc_sf_src_e source;
      bit allow;
      if (set_pool[d].size() == 0) return;
      line[9:0] = 10'(set_pool[d][draw(d, set_pool[d].size())]);
      line[21:10] = 12'(draw(d, tag_count[d]) + 1);
      pick = draw(d, 100);
      allow = draw(d, 100) >= deny_rate[d];
      if (pick < 10) {op, source} = {LC_SF_OP_READ_SHARED, LC_SF_SRC_LOCAL};
      else if (pick < 18) {op, source} = {LC_SF_OP_READ_UNIQUE, LC_SF_SRC_LOCAL};
      else if (pick < 24) {op, source} = {LC_SF_OP_CLEAN_UNIQUE, LC_SF_SRC_LOCAL};
      else if (pick < 40) {op, source} = {LC_SF_OP_READ_SHARED, LC_SF_SRC_PEER};
      else if (pick < 54) {op, source} = {LC_SF_OP_READ_UNIQUE, LC_SF_SRC_PEER};
      else if (pick < 62) {op, source} = {LC_SF_OP_CLEAN_UNIQUE, LC_SF_SRC_PEER};
      else if (pick < 74) {op, source} = {LC_SF_OP_WRITE_BACK, LC_SF_SRC_PEER};
      else if (pick < 84) {op, source} = {LC_SF_OP_EVICT, LC_SF_SRC_PEER};
      else if (pick < 90) {op, source} = {LC_SF_OP_WRITE_BACK, LC_SF_SRC_LOCAL};
      else if (pick < 94) {op, source} = {LC_SF_OP_WRITE_BACK, LC_SF_SRC_ORPHAN};
      else {op, source} = {LC_SF_OP_RECALL, LC_SF_SRC_LOCAL};
      if (op inside {LC_SF_OP_WRITE_BACK, LC_SF_OP_EVICT} && line_held(d, line)) return;
      if (op == LC_SF_OP_WRITE_BACK && source == LC_SF_SRC_LOCAL && (after_peer_rate[d] > 0 || pair_rate[d] > 0)) begin
        bit after_peer = draw(d, 100) < after_peer_rate[d];
        if (draw(d, 100) < pair_rate[d]) begin
          push_behind_peer(d, line, allow, draw(d, 2) == 1, after_peer);
          return;
        end
        void'(push(d, op, source, line, allow, draw(d, 2) == 1, 1'b1, after_peer));
        return;
      end
      void'(push(d, op, source, line, allow, draw(d, 2) == 1));
    endfunction

    // Inputs driven by the home in this cycle
    function void drive(ref inputs_t in, input longint cycle, input lc_sf_tb_model m);
      int owner = int'(tables.home_owner[in.time_now.turn]);
      int tc = int'(in.time_now.turn_cycle);

      int ports_used = 0;

      in.req_valid = 1'b0;
      in.req = '0;
      in.event_valid = '0;
      in.events = '0;
      in.confirmed = '0;
      in.hold_valid = '0;
      in.holds = '0;
      in.release_valid = '0;
      in.release_slot = '0;
      offered_valid = 1'b0;

      for (int d = 0; d < MaxDomains; d++) begin
        int port = int'((d + cycle / 2) % 2);
        lc_sf_event_t ev;

        // Traffic and recovery mode
        if (rate[d] > 0 && draw(d, 1000) < rate[d] && queue[d].size() < 8) generate_op(d);
        if (recovery_rate[d] > 0 && draw(d, 10000) < recovery_rate[d]) recovery[d] = !recovery[d];
        in.recovery[d] = recovery[d];

        // Holds and releases, each domain on its own port every other cycle
        if (cycle % 2 == longint'(d / 2)) begin
          if (release_todo[d].size() > 0) begin
            int s = release_todo[d].pop_front();
            in.release_valid[port] = 1'b1;
            in.release_slot[port] = hold_slot_t'(s);
            slot_used[s] = 1'b0;
          end else if (hold_todo[d].size() > 0) begin
            hold_todo_t h = hold_todo[d].pop_front();
            in.hold_valid[port] = 1'b1;
            in.holds[port].slot = hold_slot_t'(h.slot);
            in.holds[port].domain = domain_t'(d);
            in.holds[port].line = h.line;
            foreach (queue[d][i]) if (queue[d][i].serial == h.serial) queue[d][i].hold_cycle = cycle;
          end
        end

        // Events from the table as the model holds it, one per domain on its own port
        begin
          bit sent = 1'b0;
          for (int e = 0; e < Entries; e++) begin
            lc_sf_entry_t c = m.entry[d][e];
            if (!c.valid) begin
              due_local[d][e] = -1;
              due_peer[d][e] = -1;
              due_done[d][e] = -1;
              due_write[d][e] = -1;
              due_confirm[d][e] = -1;
              continue;
            end
            if (c.write_needed && !dirty_queued[d][e]) begin
              spec_t s;
              s.req = '0;
              s.req.domain = domain_t'(d);
              s.req.op = LC_SF_OP_DIRTY_WRITE;
              s.req.source = LC_SF_SRC_LOCAL;
              s.req.line = c.line;
              s.req.htn = htn_t'(e);
              s.req.id = AxiIdWidth'(next_id[d]++);
              s.allow = 1'b1;
              s.write_allow = 1'b1;
              s.hold_slot = -1;
              s.hold_cycle = -1;
              s.serial = serial++;
              queue[d].push_back(s);
              dirty_queued[d][e] = 1'b1;
            end
            if (!c.local_snoop) due_local[d][e] = -1;
            else if (due_local[d][e] < 0) due_local[d][e] = cycle + draw(d, delay_max[d]);
            if (!c.peer_snoop) due_peer[d][e] = -1;
            else if (due_peer[d][e] < 0) due_peer[d][e] = cycle + draw(d, 3 * delay_max[d]);
            if (!c.rsp_pending) due_done[d][e] = -1;
            else if (due_done[d][e] < 0) due_done[d][e] = cycle + draw(d, 2 * delay_max[d]);
            if (!c.write_busy) due_write[d][e] = -1;
            else if (due_write[d][e] < 0) due_write[d][e] = cycle + draw(d, 2 * delay_max[d]);

            // Confirmations, some held back until a sweep start (-2)
            if (!c.confirm) due_confirm[d][e] = -1;
            else if (due_confirm[d][e] == -1)
              due_confirm[d][e] = draw(d, 100) < confirm_wait[d] ? -2 : cycle + draw(d, confirm_delay[d]);
            else if (due_confirm[d][e] == -2 && confirm_release[d])
              due_confirm[d][e] = cycle + draw(d, confirm_delay[d]);
            if (c.confirm && !frozen[d] && due_confirm[d][e] >= 0 && due_confirm[d][e] <= cycle)
              in.confirmed[d][e] = 1'b1;

            if (frozen[d] || (shared_ports ? ports_used == EventPorts : sent)) continue;
            ev = '0;
            if (c.local_snoop && due_local[d][e] <= cycle) begin
              ev.kind = LC_SF_EV_LOCAL_ANSWER;
              ev.dirty = snoop_local_kind[d][e] != LC_SF_SNP_PROBE && !dirty_given[d][e] &&
                  draw(d, 100) < dirty_rate[d];
            end else if (c.peer_snoop && due_peer[d][e] <= cycle) begin
              ev.kind = LC_SF_EV_PEER_ANSWER;
              ev.dirty = snoop_peer_kind[d][e] != LC_SF_SNP_PROBE && !dirty_given[d][e] &&
                  draw(d, 100) < dirty_rate[d];
              ev.miss = snoop_peer_kind[d][e] != LC_SF_SNP_PROBE && draw(d, 3) == 0;
              ev.confirm = confirm_rate[d] > 0 && ev.dirty && !c.confirm && !in.sweep_start[d] &&
                  draw(d, 100) < confirm_rate[d];
            end else if (c.rsp_pending && !c.local_snoop && !c.peer_snoop && due_done[d][e] <= cycle) begin
              ev.kind = LC_SF_EV_DONE;
            end else if (c.write_busy && due_write[d][e] <= cycle) begin
              ev.kind = LC_SF_EV_WRITE_DONE;
              ev.confirm = confirm_rate[d] > 0 && c.kind == LC_SF_KIND_WRITE_BACK && c.source == LC_SF_SRC_PEER &&
                  !c.confirm && !in.sweep_start[d] && draw(d, 100) < confirm_rate[d];
              if (entry_slot[d][e] >= 0) begin
                release_todo[d].push_back(entry_slot[d][e]);
                entry_slot[d][e] = -1;
              end
            end else begin
              continue;
            end
            ev.domain = domain_t'(d);
            ev.htn = htn_t'(e);
            if (ev.dirty) dirty_given[d][e] = 1'b1;
            port = shared_ports ? int'((cycle + ports_used) % EventPorts) : int'((cycle + d) % EventPorts);
            in.event_valid[port] = 1'b1;
            in.events[port] = ev;
            ports_used++;
            sent = 1'b1;
          end
        end
      end

      // Offer one operation of the turn's owner
      if (in.time_now.run && tc < 3 && offer_on[owner] && m.init_state() != 1 &&
          !(m.sweep_state(owner) == 1)) begin
        for (int i = 0; i < queue[owner].size(); i++) begin
          spec_t s = queue[owner][i];
          if (turn_cycle_of(s.req.op) != tc) continue;
          if (s.hold_slot >= 0 && (s.hold_cycle < 0 || s.hold_cycle >= cycle)) continue;
          in.req_valid = 1'b1;
          in.req = s.req;
          offered = s;
          offered_valid = 1'b1;
          queue[owner].delete(i);
          break;
        end
      end

      // A hold placed in the cycle its line starts, on the domain's port whatever the cycle
      if (in.req_valid && sync_slot[owner] >= 0 && in.req.line == sync_line[owner]) begin
        int port = in.hold_valid[0] || in.release_valid[0] ? 1 : 0;
        if (in.hold_valid[port] || in.release_valid[port]) fail("no hold port free for a hold in the start cycle");
        in.hold_valid[port] = 1'b1;
        in.holds[port].slot = hold_slot_t'(sync_slot[owner]);
        in.holds[port].domain = domain_t'(owner);
        in.holds[port].line = sync_line[owner];
        slot_used[sync_slot[owner]] = 1'b1;
        sync_slot[owner] = -1;
      end

      // Label result of the operation started three cycles ago, anything otherwise
      if (started.exists(cycle - 3)) begin
        in.label.allow = started[cycle - 3].allow;
        in.label.write_allow = started[cycle - 3].write_allow;
        started.delete(cycle - 3);
      end else begin
        label_rng = label_rng * 1103515245 + 12345;
        in.label = label_rng[17:16];
      end
    endfunction

    // Results seen in this cycle
    function void observe(longint cycle, expect_t exp);
      if (offered_valid) begin
        int d = int'(offered.req.domain);
        if (exp.started) begin
          n_started++;
          started[cycle] = offered;
          if (offered.req.op == LC_SF_OP_DIRTY_WRITE) begin
            dirty_queued[d][offered.req.htn] = 1'b0;
          end else begin
            dirty_given[d][exp.htn] = 1'b0;
            entry_slot[d][exp.htn] = offered.hold_slot;
          end
        end else begin
          n_refused++;
          queue[d].push_back(offered);
        end
      end
      if (exp.cancel_valid) begin
        spec_t s;
        if (!started.exists(cycle - 1)) fail("model: cancel of an operation not started");
        s = started[cycle - 1];
        started.delete(cycle - 1);
        queue[int'(s.req.domain)].push_front(s);
        n_cancelled++;
      end
      if (exp.act_valid) begin
        int d = int'(exp.act.domain);
        n_acts++;
        if (!(exp.act.op inside {LC_SF_OP_DIRTY_WRITE, LC_SF_OP_DRAIN})) begin
          snoop_local_kind[d][exp.act.htn] = exp.act.snoop_local;
          snoop_peer_kind[d][exp.act.htn] = exp.act.snoop_peer;
        end
        if (exp.act.victim) begin
          snoop_local_kind[d][exp.act.victim_htn] = LC_SF_SNP_NONE;
          snoop_peer_kind[d][exp.act.victim_htn] = exp.act.victim_snoop;
          dirty_given[d][exp.act.victim_htn] = 1'b0;
          entry_slot[d][exp.act.victim_htn] = -1;
        end
        if (exp.act.op == LC_SF_OP_EVICT && entry_slot[d][exp.act.htn] >= 0) begin
          release_todo[d].push_back(entry_slot[d][exp.act.htn]);
          entry_slot[d][exp.act.htn] = -1;
        end
      end
    endfunction

    function bit idle(int d);
      return queue[d].size() == 0 && hold_todo[d].size() == 0 && release_todo[d].size() == 0;
    endfunction
  endclass

endpackage
