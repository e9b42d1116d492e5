// Coherent reference model and MESI cluster agents

package lc_tb_coh_pkg;
  import lc_pkg::*;
  import lc_tb_pkg::*;

  localparam int SnoopBound = 32;
  localparam bit [15:0] PageCohBase = 16'hB000;
  localparam int CohRegionFirst = 7;
  localparam int LinesPerRegion = 256 * 64;

  // Cluster operations; the first five are the port's request codes
  localparam int OpReadShared = 0;
  localparam int OpReadUnique = 1;
  localparam int OpCleanUnique = 2;
  localparam int OpWriteBack = 3;
  localparam int OpEvict = 4;
  localparam int OpStore = 5;

  function automatic string op_name(int op);
    case (op)
      OpReadShared: return "read-shared";
      OpReadUnique: return "read-unique";
      OpCleanUnique: return "clean-unique";
      OpWriteBack: return "write-back";
      OpEvict: return "evict";
      OpStore: return "store";
      default: return "?";
    endcase
  endfunction

  function automatic string state_name(lc_mesi_e s);
    case (s)
      LC_MESI_I: return "I";
      LC_MESI_S: return "S";
      LC_MESI_E: return "E";
      default: return "M";
    endcase
  endfunction

  // Window page of coherent line `index` of a domain's region homed at `home`
  function automatic bit [15:0] coh_page(int domain, int home, int index);
    return PageCohBase + 16'(domain * 16'h200 + home * 16'h100) + 16'(index / 64);
  endfunction

  function automatic bit [21:0] coh_line(int domain, int home, int index);
    return {coh_page(domain, home, index), 6'(index % 64)};
  endfunction

  // One line of a coherent region, as both dies' clusters and the home see it
  class lc_tb_coh_entry;
    int domain;
    int home;
    bit [21:0] line;
    bit [511:0] initial_data;
    int latest;
    int next_version;
    bit uncertain;
    int choices[$];
    int floor;
    bit local_write_back;
    int kept_answers[$];
    lc_mesi_e state[2];
    int held[2];
    bit busy[2];
    int busy_op[2];
    bit copy_lost[2];
    int snoops[2];
    int snoops_dirty[2];
    int grants[2];
    bit dirty_taken[2];
    bit answer_open[2];
    longint snoop_cycle[2];
    longint grant_cycle[2];
    longint release_cycle[2];
    longint last_change;

    function new(int d, int h, bit [21:0] l, bit [511:0] init);
      domain = d;
      home = h;
      line = l;
      initial_data = init;
      latest = 0;
      next_version = 1;
      state = '{LC_MESI_I, LC_MESI_I};
      held = '{0, 0};
      busy = '{0, 0};
      busy_op = '{-1, -1};
      copy_lost = '{0, 0};
      snoops = '{0, 0};
      snoops_dirty = '{0, 0};
      grants = '{0, 0};
      dirty_taken = '{0, 0};
      answer_open = '{0, 0};
      snoop_cycle = '{-1000, -1000};
      grant_cycle = '{-1000, -1000};
      release_cycle = '{-1000, -1000};
    endfunction

    function bit [511:0] data_of(int version);
      bit [511:0] d;
      if (version == 0) return initial_data;
      for (int w = 0; w < 8; w++)
        d[64*w+:64] = mix64({10'(domain), 22'(line), 16'(version), 16'(w)} ^ 64'hC0C0_0000_0000_0000);
      d[31:0] = 32'(version);
      return d;
    endfunction

    function int version_of(bit [511:0] data);
      for (int v = next_version - 1; v >= 0; v--) if (data_of(v) == data) return v;
      return -1;
    endfunction

    function void add_choice(int version);
      if (!(version inside {choices})) choices.push_back(version);
    endfunction

    function string choice_list();
      string text;
      foreach (choices[i]) begin
        if (i > 0) text = {text, i == choices.size() - 1 ? " or " : ", "};
        text = {text, $sformatf("v%0d", choices[i])};
      end
      return text;
    endfunction

    function string describe();
      return $sformatf("line %06h (d%0d home%0d, die0 %s v%0d%s, die1 %s v%0d%s, latest v%0d)", line,
                       domain, home, state_name(state[0]), held[0], busy[0] ? " busy" : "",
                       state_name(state[1]), held[1], busy[1] ? " busy" : "", latest);
    endfunction
  endclass

  // Reference model of coherent state across the two dies of one system
  class lc_tb_coh_model;
    lc_tb_env env;
    lc_tb_coh_entry entries[bit [21:0]];
    int errors;
    int grants_checked;
    int snoops_seen[2];
    int store_count;
    int snoop_on_busy[6];
    int granted;
    int snoop_behind_grant;
    int grant_to_snoop;
    int snoop_after_release;
    int snoop_kind[2];
    int lost_answers;

    function new(lc_tb_env e);
      env = e;
      grant_to_snoop = 1 << 30;
    endfunction

    function void fail(string msg);
      errors++;
      tb_error($sformatf("%s coherence: %s", env.tag(), msg));
    endfunction

    function bit [47:0] mem_addr(int home, bit [21:0] line);
      return env.model.cfg[home].mem_base + {20'd0, line, 6'd0};
    endfunction

    function bit [511:0] memory_line(int home, bit [21:0] l);
      bit [511:0] line;
      bit [47:0] a;
      a = mem_addr(home, l);
      for (int w = 0; w < 4; w++) line[128*w+:128] = env.mem_word(home, a + 48'(16 * w));
      return line;
    endfunction

    function lc_tb_coh_entry entry(int domain, int home, int index);
      bit [21:0] l;
      l = coh_line(domain, home, index);
      if (!entries.exists(l)) begin
        // A die reset clears the home's tables in this model until they are written again, and
        // a line first named in that window would take its initial data from the wrong address.
        if (env.model.cfg[home].mem_base == '0)
          fail($sformatf("line %06h first used while the memory base of die%0d is not written", l,
                         home));
        entries[l] = new(domain, home, l, memory_line(home, l));
      end
      return entries[l];
    endfunction

    function lc_tb_coh_entry find(bit [21:0] l);
      if (entries.exists(l)) return entries[l];
      return null;
    endfunction

    // Single writer or several readers
    function void check_swmr(lc_tb_coh_entry e, string why);
      int owners;
      int copies;
      owners = 0;
      copies = 0;
      for (int die = 0; die < 2; die++) begin
        if (e.state[die] inside {LC_MESI_E, LC_MESI_M}) owners++;
        if (e.state[die] != LC_MESI_I) copies++;
      end
      if (owners > 1 || (owners == 1 && copies > 1))
        fail($sformatf("%s breaks single writer or several readers: %s", why, e.describe()));
      for (int die = 0; die < 2; die++)
        if (e.state[die] != LC_MESI_I && !e.uncertain && e.held[die] != e.latest)
          fail($sformatf("%s: die%0d holds v%0d, last write v%0d: %s", why, die, e.held[die],
                         e.latest, e.describe()));
      e.last_change = cycle_now;
    endfunction

    // A silent store on E or M
    function void store(int die, lc_tb_coh_entry e);
      if (!(e.state[die] inside {LC_MESI_E, LC_MESI_M}) || e.busy[die]) begin
        fail($sformatf("die%0d store without ownership: %s", die, e.describe()));
        return;
      end
      e.latest = e.next_version++;
      e.uncertain = 1'b0;
      e.choices.delete();
      e.local_write_back = 1'b0;
      e.held[die] = e.latest;
      e.state[die] = LC_MESI_M;
      store_count++;
      check_swmr(e, $sformatf("die%0d store", die));
    endfunction

    // The cluster gives up its copy when it presents a write-back or evict
    function void give_up(int die, lc_tb_coh_entry e, int op);
      e.state[die] = LC_MESI_I;
      e.release_cycle[die] = cycle_now;
      check_swmr(e, $sformatf("die%0d %s", die, op_name(op)));
    endfunction

    // Answer of the cluster to a snoop, from its own copy
    function void snoop(int die, lc_tb_coh_entry e, lc_snp_op_e op, output bit hit,
                        output bit dirty, output bit [511:0] data);
      lc_mesi_e prior;
      prior = e.state[die];
      e.snoops[die]++;
      snoops_seen[die]++;
      snoop_kind[op == LC_SNP_INV]++;
      if (e.busy[die]) snoop_on_busy[e.busy_op[die]]++;
      if (cycle_now - e.grant_cycle[die] <= 40) snoop_behind_grant++;
      if (cycle_now - e.grant_cycle[die] < grant_to_snoop) grant_to_snoop = int'(cycle_now - e.grant_cycle[die]);
      if (prior == LC_MESI_I && cycle_now - e.release_cycle[die] < 150) snoop_after_release++;
      // Dirty data the home may hold unwritten; a kept snoop-shared answer of the peer is never lost
      if (prior == LC_MESI_M && (op == LC_SNP_INV || die == e.home)) e.dirty_taken[die] = 1'b1;
      // A peer's dirty answer dies with the peer until the home has it
      if (prior == LC_MESI_M && die != e.home) e.answer_open[die] = 1'b1;
      // A kept snoop-shared answer is sent again if the home resets before confirming it
      if (prior == LC_MESI_M && die != e.home && op == LC_SNP_SHARED)
        e.kept_answers.push_back(e.held[die]);
      e.snoop_cycle[die] = cycle_now;
      hit = prior != LC_MESI_I;
      dirty = prior == LC_MESI_M;
      data = dirty ? e.data_of(e.held[die]) : '0;
      if (dirty) e.snoops_dirty[die]++;
      if (op == LC_SNP_INV) begin
        e.state[die] = LC_MESI_I;
        if (e.busy[die] && e.busy_op[die] == OpCleanUnique && hit) e.copy_lost[die] = 1'b1;
      end else if (hit) begin
        e.state[die] = LC_MESI_S;
      end
      check_swmr(e, $sformatf("die%0d snoop-%s", die, op == LC_SNP_INV ? "invalidate" : "shared"));
    endfunction

    // A coherent response; returns the state the cluster holds afterwards
    function void grant(int die, lc_tb_coh_entry e, int op, bit [1:0] resp, lc_mesi_e state,
                        bit has_data, bit [511:0] data, string what);
      int version;
      bit remote;
      remote = e.home != die;
      grants_checked++;
      e.grants[die]++;
      e.busy[die] = 1'b0;
      if (!has_data && data != '0) fail($sformatf("%s: data not zero without has_data", what));
      if (resp != RespOkay && op inside {OpWriteBack, OpEvict})
        fail($sformatf("%s: %s answered %s, always OKAY after classification", what, op_name(op),
                       resp_name(resp)));
      if (resp != RespOkay) begin
        if (state != LC_MESI_I || has_data)
          fail($sformatf("%s: error response with state %s, data %0d, expected I without data",
                         what, state_name(state), has_data));
        if (op == OpCleanUnique && e.copy_lost[die]) e.state[die] = LC_MESI_I;
        e.copy_lost[die] = 1'b0;
        check_swmr(e, what);
        return;
      end
      case (op)
        OpWriteBack, OpEvict: begin
          if (state != LC_MESI_I || has_data)
            fail($sformatf("%s: completion with state %s, data %0d, expected I without data", what,
                           state_name(state), has_data));
          if (op == OpWriteBack && !remote && e.held[die] == e.latest) e.local_write_back = 1'b1;
          return;
        end
        OpReadShared: begin
          if (!has_data || state == LC_MESI_I)
            fail($sformatf("%s: grant %s with data %0d", what, state_name(state), has_data));
          if (remote && state != LC_MESI_S)
            fail($sformatf("%s: a peer read-shared is always granted S, got %s", what,
                           state_name(state)));
        end
        OpReadUnique: begin
          if (!has_data || !(state inside {LC_MESI_E, LC_MESI_M}))
            fail($sformatf("%s: grant %s with data %0d, expected E or M with data", what,
                           state_name(state), has_data));
        end
        default: begin
          if (!(state inside {LC_MESI_E, LC_MESI_M}))
            fail($sformatf("%s: grant %s, expected E or M", what, state_name(state)));
          if (!remote && !has_data)
            fail($sformatf("%s: local clean-unique granted without data", what));
          if (!has_data && (e.copy_lost[die] || e.state[die] != LC_MESI_S))
            fail($sformatf("%s: grant without data to a cluster whose copy was taken", what));
          if (!has_data && state != LC_MESI_E)
            fail($sformatf("%s: unique grant without data in state %s", what, state_name(state)));
        end
      endcase
      e.copy_lost[die] = 1'b0;
      e.answer_open = '{0, 0};
      granted++;
      e.grant_cycle[die] = cycle_now;
      if (has_data) begin
        version = e.version_of(data);
        if (version < 0) begin
          fail($sformatf("%s: data matches no write of the line: %s", what, e.describe()));
          version = e.latest;
        end else if (e.uncertain) begin
          if (e.choices.size() > 0 && !(version inside {e.choices}))
            fail($sformatf("%s: data of v%0d, a reset left only %s: %s", what, version,
                           e.choice_list(), e.describe()));
          else if (version < e.floor)
            fail($sformatf("%s: data of v%0d, older than v%0d that memory held at the home's reset: %s",
                           what, version, e.floor, e.describe()));
          e.latest = version;
          e.uncertain = 1'b0;
          e.choices.delete();
        end else if (version != e.latest) begin
          fail($sformatf("%s: data of v%0d, last write v%0d: %s", what, version, e.latest,
                         e.describe()));
        end
        e.held[die] = version;
      end
      e.state[die] = state;
      check_swmr(e, what);
    endfunction

    // Memory holds the last write when no copy is dirty and nothing is in flight
    function int check_memory(bit quiet_only = 1'b1);
      int bad;
      bit [511:0] line;
      int version;
      bad = 0;
      foreach (entries[l]) begin
        lc_tb_coh_entry e;
        e = entries[l];
        if (e.busy[0] || e.busy[1]) continue;
        if (e.state[0] == LC_MESI_M || e.state[1] == LC_MESI_M) continue;
        line = memory_line(e.home, e.line);
        version = e.version_of(line);
        if (e.uncertain && version < e.floor) begin
          bad++;
          if (bad <= 4)
            fail($sformatf("memory of die%0d holds v%0d, older than v%0d that it held at the home's reset: %s",
                           e.home, version, e.floor, e.describe()));
        end else if (e.uncertain && e.choices.size() > 0 && !(version inside {e.choices})) begin
          bad++;
          if (bad <= 4)
            fail($sformatf("memory of die%0d holds v%0d, a reset left only %s: %s", e.home, version,
                           e.choice_list(), e.describe()));
        end else if (!e.uncertain && line != e.data_of(e.latest)) begin
          bad++;
          if (bad <= 4)
            fail($sformatf("memory of die%0d holds v%0d, last write v%0d with no dirty copy: %s",
                           e.home, version, e.latest, e.describe()));
        end
      end
      return bad;
    endfunction

    // A die reset loses that die's copies and its dirty data. Lines the die
    // held dirty, or homes with dirty snoop data unsettled, may come back at
    // any earlier version, but never at one older than what memory holds at
    // a reset of the home, because a resend is never older than a write the
    // home has made.
    function void die_reset(int die);
      foreach (entries[l]) begin
        lc_tb_coh_entry e;
        bit any_version;
        e = entries[l];
        if (e.home == die) e.floor = e.version_of(memory_line(e.home, e.line));
        any_version = e.state[die] == LC_MESI_M || (e.busy[die] && e.busy_op[die] == OpWriteBack) ||
                      (e.home == die && (e.dirty_taken[0] || e.dirty_taken[1]));
        if (any_version) begin
          e.uncertain = 1'b1;
          e.choices.delete();
        end else if (e.home == die && e.local_write_back && !e.uncertain) begin
          lost_write_back(e);
        end else if (e.answer_open[die] && !e.uncertain) begin
          lost_answer(e);
        end
        if (e.home == die) e.local_write_back = 1'b0;
        else e.kept_answers.delete();
        e.state[die] = LC_MESI_I;
        e.busy[die] = 1'b0;
        e.copy_lost[die] = 1'b0;
        e.answer_open[die] = 1'b0;
      end
    endfunction

    // The home's own cluster had written the line back, and memory may not
    // have it yet. The line then holds what memory holds now, or a version that
    // the surviving die sends again in the new session: its write-back still
    // outstanding, or a dirty snoop-shared answer the old home had not
    // confirmed written. A resend older than memory cannot happen.
    function void lost_write_back(lc_tb_coh_entry e);
      int survivor;
      int version;
      survivor = 1 - e.home;
      version = e.floor;
      if (version < 0)
        fail($sformatf("memory of die%0d holds no written version at the reset: %s", e.home,
                       e.describe()));
      e.choices.delete();
      if (version >= 0) e.add_choice(version);
      if (e.busy[survivor] && e.busy_op[survivor] == OpWriteBack && e.held[survivor] >= version)
        e.add_choice(e.held[survivor]);
      foreach (e.kept_answers[i]) if (e.kept_answers[i] >= version) e.add_choice(e.kept_answers[i]);
      if (e.choices.size() == 1 && e.choices[0] == e.latest) begin
        e.choices.delete();
        return;
      end
      e.uncertain = 1'b1;
      if (verbose)
        tb_info($sformatf("%s die%0d reset before its write-back of line %06h reached memory, %s left",
                          env.tag(), e.home, e.line, e.choice_list()));
    endfunction

    // The reset peer had answered a snoop dirty and the home may not have the
    // answer yet. The line then holds either that answer or what memory holds
    // now.
    function void lost_answer(lc_tb_coh_entry e);
      int version;
      version = e.version_of(memory_line(e.home, e.line));
      e.uncertain = 1'b1;
      e.choices = '{e.latest};
      if (version >= 0) e.add_choice(version);
      lost_answers++;
    endfunction

    // After a quiet period no dirty data is still on its way to memory
    function void settled();
      foreach (entries[l]) begin
        lc_tb_coh_entry e;
        e = entries[l];
        e.dirty_taken = '{0, 0};
        e.answer_open = '{0, 0};
        e.local_write_back = 1'b0;
        e.kept_answers.delete();
      end
    endfunction

    function int count(int die, lc_mesi_e s);
      int n = 0;
      foreach (entries[l]) if (entries[l].state[die] == s) n++;
      return n;
    endfunction
  endclass

  // One request or store of a cluster agent
  class lc_tb_coh_step;
    int op;
    lc_tb_coh_entry entry;
    longint not_before;
    bit [3:0] pid;
    bit [7:0] tag;
    bit skip_if_illegal;
    bit skipped;
    bit issued;
    bit done;
    longint present_cycle;
    longint accept_cycle;
    longint done_cycle;
    bit [1:0] resp;
    lc_mesi_e state;
    bit has_data;
    bit [511:0] data;
    lc_mesi_e prior;

    function new(int o, lc_tb_coh_entry e, longint when = 0);
      op = o;
      entry = e;
      not_before = when;
      present_cycle = -1;
      accept_cycle = -1;
      done_cycle = -1;
    endfunction

    function string describe();
      return $sformatf("%s of line %06h", op_name(op), entry.line);
    endfunction
  endclass

  // Snoop answer waiting for its cycle
  typedef struct {
    longint snoop_cycle;
    longint due;
    int domain;
    lc_snp_rsp_t answer;
  } lc_tb_coh_answer_t;

  // MESI cluster of one domain on one die
  class lc_tb_coh_agent;
    lc_tb_coh_model model;
    int die;
    int domain;
    lc_tb_rng rng;
    lc_tb_coh_step steps[$];
    lc_tb_coh_step outstanding[bit [7:0]];
    lc_tb_coh_step log[$];
    bit tag_used[64];
    int tag_next;

    // Random traffic
    int random_left;
    lc_tb_coh_entry pool[$];
    int gap_min;
    int gap_max;
    longint next_random;
    int store_percent;
    int weight[5];
    bit [3:0] pids[$];
    int max_outstanding;

    // Snoop answers
    int delay_min;
    int delay_max;

    // Store to every line a read-unique is granted, in the response cycle
    bit store_on_grant;

    function new(lc_tb_coh_model m, int die_index, int domain_index, bit [63:0] seed);
      model = m;
      die = die_index;
      domain = domain_index;
      rng = new(seed);
      gap_min = 0;
      gap_max = 20;
      store_percent = 50;
      weight = '{30, 20, 20, 15, 15};
      pids.push_back(4'(domain));
      delay_min = 1;
      delay_max = 24;
      max_outstanding = 64;
    endfunction

    function void add(lc_tb_coh_step s);
      if (s.pid == 0 && domain != 0) s.pid = 4'(domain);
      steps.push_back(s);
    endfunction

    function bit idle();
      return steps.size() == 0 && outstanding.size() == 0 && random_left == 0;
    endfunction

    function bit legal(int op, lc_tb_coh_entry e);
      if (e.busy[die]) return 1'b0;
      case (op)
        OpReadShared, OpReadUnique: return e.state[die] == LC_MESI_I;
        OpCleanUnique: return e.state[die] == LC_MESI_S;
        OpWriteBack: return e.state[die] == LC_MESI_M;
        OpEvict: return e.state[die] inside {LC_MESI_S, LC_MESI_E};
        default: return e.state[die] inside {LC_MESI_E, LC_MESI_M};
      endcase
    endfunction

    function int free_tag();
      for (int k = 0; k < 64; k++) begin
        int t;
        t = (tag_next + k) % 64;
        if (!tag_used[t]) begin
          tag_next = (t + 1) % 64;
          return t;
        end
      end
      return -1;
    endfunction

    // Random operation on a line of the pool, legal in the line's state
    function lc_tb_coh_step random_step();
      lc_tb_coh_entry e;
      int op;
      int total;
      int pick;
      lc_tb_coh_step s;
      e = pool[rng.range(0, pool.size() - 1)];
      if (e.busy[die]) return null;
      case (e.state[die])
        LC_MESI_I: op = rng.range(0, weight[0] + weight[1] - 1) < weight[0] ? OpReadShared : OpReadUnique;
        LC_MESI_S: op = rng.range(0, weight[2] + weight[4] - 1) < weight[2] ? OpCleanUnique : OpEvict;
        LC_MESI_E: op = rng.chance(store_percent) ? OpStore : OpEvict;
        default: op = rng.chance(store_percent) ? OpStore : OpWriteBack;
      endcase
      // A snoop may take the line while the step waits for its flag
      s = new(op, e, cycle_now);
      s.pid = pids[rng.range(0, pids.size() - 1)];
      s.skip_if_illegal = 1'b1;
      return s;
    endfunction

    // Next request to present, with stores done on the way
    function lc_tb_coh_step next(bit flag);
      lc_tb_coh_step s;
      int tag;
      for (int guard = 0; guard < 8; guard++) begin
        s = null;
        if (steps.size() > 0) begin
          if (steps[0].not_before > cycle_now) return null;
          s = steps[0];
          if (!legal(s.op, s.entry)) begin
            if (s.entry.busy[die] && !s.skip_if_illegal) return null;
            void'(steps.pop_front());
            s.skipped = 1'b1;
            s.done = 1'b1;
            s.done_cycle = cycle_now;
            log.push_back(s);
            if (!s.skip_if_illegal)
              model.fail($sformatf("die%0d d%0d: %s not legal in state %s: %s", die, domain,
                                   op_name(s.op), state_name(s.entry.state[die]), s.entry.describe()));
            continue;
          end
        end else if (random_left > 0 && cycle_now >= next_random && pool.size() > 0 &&
                     outstanding.size() < max_outstanding) begin
          s = random_step();
          if (s == null) return null;
          random_left--;
          next_random = cycle_now + longint'(rng.range(gap_min, gap_max));
          steps.push_front(s);
        end else begin
          return null;
        end
        if (s.op == OpStore) begin
          void'(steps.pop_front());
          s.prior = s.entry.state[die];
          model.store(die, s.entry);
          s.done = 1'b1;
          s.present_cycle = cycle_now;
          s.accept_cycle = cycle_now;
          s.done_cycle = cycle_now;
          log.push_back(s);
          continue;
        end
        if (!flag) return null;
        tag = free_tag();
        if (tag < 0) return null;
        void'(steps.pop_front());
        s.tag = {2'(domain), 6'(tag)};
        tag_used[tag] = 1'b1;
        s.prior = s.entry.state[die];
        s.entry.busy[die] = 1'b1;
        s.entry.busy_op[die] = s.op;
        s.entry.copy_lost[die] = 1'b0;
        if (s.op == OpWriteBack || s.op == OpEvict) model.give_up(die, s.entry, s.op);
        s.present_cycle = cycle_now;
        s.issued = 1'b1;
        return s;
      end
      return null;
    endfunction

    function void accepted(lc_tb_coh_step s, longint cycle);
      s.accept_cycle = cycle;
      outstanding[s.tag] = s;
    endfunction

    function void response(lc_coh_rsp_t rsp, longint cycle);
      lc_tb_coh_step s;
      string what;
      if (!outstanding.exists(rsp.tag)) begin
        model.fail($sformatf("die%0d: coherent response tag %02h with no request outstanding", die,
                             rsp.tag));
        return;
      end
      s = outstanding[rsp.tag];
      outstanding.delete(rsp.tag);
      tag_used[rsp.tag[5:0]] = 1'b0;
      s.done = 1'b1;
      s.done_cycle = cycle;
      s.resp = rsp.resp;
      s.state = rsp.state;
      s.has_data = rsp.has_data;
      s.data = rsp.data;
      log.push_back(s);
      what = $sformatf("die%0d d%0d %s tag %02h", die, domain, s.describe(), rsp.tag);
      if (cycle - s.accept_cycle < 1)
        model.fail($sformatf("%s answered in its acceptance cycle", what));
      model.grant(die, s.entry, s.op, rsp.resp, rsp.state, rsp.has_data, rsp.data, what);
      if (store_on_grant && s.op == OpReadUnique && rsp.resp == RespOkay &&
          s.entry.state[die] inside {LC_MESI_E, LC_MESI_M})
        model.store(die, s.entry);
      if (verbose)
        tb_info($sformatf("%s %s: %s %s data %0d after %0d cycles", model.env.tag(), what,
                          resp_name(rsp.resp), state_name(rsp.state), rsp.has_data,
                          cycle - s.accept_cycle));
    endfunction

    function lc_snp_rsp_t snoop(lc_snp_t snp, lc_tb_coh_entry e);
      lc_snp_rsp_t a;
      bit hit;
      bit dirty;
      bit [511:0] data;
      model.snoop(die, e, snp.op, hit, dirty, data);
      a.id = snp.id;
      a.hit = hit;
      a.dirty = dirty;
      a.data = data;
      if (verbose)
        tb_info($sformatf("%s die%0d d%0d snoop-%s id %02h of line %06h: hit %0d dirty %0d",
                          model.env.tag(), die, domain, snp.op == LC_SNP_INV ? "inv" : "shared",
                          snp.id, e.line, hit, dirty));
      return a;
    endfunction

    function int delay();
      return int'(rng.range(delay_min, delay_max));
    endfunction
  endclass

  // Coherent side of one two-die system
  class lc_tb_coh_env;
    lc_tb_env env;
    lc_tb_coh_model model;
    lc_tb_coh_agent agents[2][4];
    bit on;
    bit windowed;
    int resets;

    // Ready stalls of the cluster, channel 0 responses and 1 snoops
    bit [63:0] stall_seed;
    int stall_percent;
    int long_stall_percent;
    bit hold_ready[2][2];
    int stall_runs[2][2];
    int stall_cycles[2][2];
    int stalls_long[2][2];
    int held_cycles[2][2];
    int taken_late[2][2];

    function new(lc_tb_env e);
      env = e;
      model = new(e);
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++)
          agents[die][d] = new(model, die, d, mix64(64'(e.sys * 8 + die * 4 + d) ^ 64'h77));
    endfunction

    function void reseed(int seed);
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++)
          agents[die][d].rng = new(mix64(64'(seed) * 64'd7919 + 64'(die * 4 + d)));
    endfunction

    function bit idle();
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++)
          if (!agents[die][d].idle()) return 1'b0;
      return 1'b1;
    endfunction

    function bit stalls_on(int die);
      return stall_percent > 0 || hold_ready[die][0] || hold_ready[die][1];
    endfunction

    // Line of a coherent region from a snoop address
    // A recall in recovery snoops every line of its page, used or not
    function lc_tb_coh_entry snoop_entry(int die, bit [47:0] addr);
      bit [47:0] offset;
      int relative;
      offset = addr - env.model.cfg[die].window_base;
      if (addr < env.model.cfg[die].window_base || offset >= 48'(WindowBytes)) return null;
      if (model.find(offset[27:6]) != null) return model.find(offset[27:6]);
      relative = int'(offset[27:12]) - int'(PageCohBase);
      if (relative < 0 || relative >= 8 * 256) return null;
      return model.entry(relative / 512, (relative % 512) / 256,
                         (relative % 256) * 64 + int'(offset[11:6]));
    endfunction

    function void die_reset(int die);
      resets++;
      for (int d = 0; d < 4; d++) begin
        lc_tb_coh_agent a;
        a = agents[die][d];
        foreach (a.outstanding[t]) a.outstanding[t].done = 1'b1;
        a.outstanding.delete();
        a.tag_used = '{default: 0};
        a.steps.delete();
        a.random_left = 0;
      end
      model.die_reset(die);
    endfunction
  endclass

  lc_tb_coh_env coh_envs[Systems];

  function automatic lc_tb_coh_env coh_env(int sys);
    if (envs[sys] == null) envs[sys] = new(sys);
    if (coh_envs[sys] == null) coh_envs[sys] = new(envs[sys]);
    return coh_envs[sys];
  endfunction

endpackage
