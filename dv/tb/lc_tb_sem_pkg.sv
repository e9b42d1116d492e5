// Semaphore reference model, port latency formula and latency probe

package lc_tb_sem_pkg;

  localparam int NumSems = 64;
  localparam int SemFrameCycles = 80;
  localparam int ResolveLimit = 200000;
  localparam int FaultSemaphore = 7;

  localparam int ReasonLabel = 1;
  localparam int ReasonNotOwner = 2;
  localparam int ReasonPartition = 3;

  // Operation codes as in SEM_OP and FAULT_LINE
  typedef enum int {
    SemAcquire = 0,
    SemRelease = 1,
    SemSubscribe = 2,
    SemUnsubscribe = 3
  } lc_tb_sem_op_e;

  // What the home decided
  typedef enum int {
    SemGranted,
    SemBusy,
    SemReleased,
    SemSubscribeDone,
    SemErrPartition,
    SemErrLabel,
    SemErrNotOwner
  } lc_tb_sem_result_e;

  // What the cluster can see of it
  typedef enum int {
    SeenGranted,
    SeenBusy,
    SeenOkay,
    SeenError
  } lc_tb_sem_seen_e;

  function automatic string sem_op_name(lc_tb_sem_op_e op);
    case (op)
      SemAcquire: return "try-acquire";
      SemRelease: return "release";
      SemSubscribe: return "subscribe";
      default: return "unsubscribe";
    endcase
  endfunction

  function automatic string sem_result_name(lc_tb_sem_result_e result);
    case (result)
      SemGranted: return "granted";
      SemBusy: return "busy";
      SemReleased: return "released";
      SemSubscribeDone: return "done";
      SemErrPartition: return "error (partition)";
      SemErrLabel: return "error (label)";
      default: return "error (not owner)";
    endcase
  endfunction

  function automatic string sem_seen_name(lc_tb_sem_seen_e seen);
    case (seen)
      SeenGranted: return "granted";
      SeenBusy: return "busy";
      SeenOkay: return "OKAY";
      default: return "SLVERR";
    endcase
  endfunction

  function automatic lc_tb_sem_seen_e sem_visible(lc_tb_sem_result_e result);
    case (result)
      SemGranted: return SeenGranted;
      SemBusy: return SeenBusy;
      SemReleased, SemSubscribeDone: return SeenOkay;
      default: return SeenError;
    endcase
  endfunction

  function automatic int sem_reason(lc_tb_sem_result_e result);
    case (result)
      SemErrPartition: return ReasonPartition;
      SemErrLabel: return ReasonLabel;
      SemErrNotOwner: return ReasonNotOwner;
      default: return 0;
    endcase
  endfunction

  function automatic bit sem_subset(bit [15:0] inner, bit [15:0] outer);
    return (inner & ~outer) == 16'd0;
  endfunction

  // A release may notify a subscriber when the semaphore's label flows to its label
  function automatic bit sem_flows(bit [31:0] from_label, bit [31:0] to_label);
    return sem_subset(from_label[31:16], to_label[31:16]) &&
        sem_subset(to_label[15:0], from_label[15:0]);
  endfunction

  function automatic int sem_home(int n);
    return (n >> 5) & 1;
  endfunction

  // FAULT_STATUS and FAULT_LINE of a semaphore fault
  function automatic bit [31:0] sem_fault_status(bit [3:0] pid, int domain, bit overflow);
    return {16'd0, pid, 2'd0, 2'(domain), 1'b0, 3'(FaultSemaphore), 2'd0, overflow, 1'b1};
  endfunction

  function automatic bit [31:0] sem_fault_line(int n, lc_tb_sem_op_e op, int die, int reason);
    return {14'd0, 2'(reason), 3'd0, 1'(die), 2'd0, 2'(op), 2'd0, 6'(n)};
  endfunction

  // Tables the model reads, kept by the testbench's register model
  virtual class lc_tb_sem_tables;
    pure virtual function bit partition_valid(int die, bit [3:0] pid);
    pure virtual function bit [31:0] partition_label(int die, bit [3:0] pid);
    pure virtual function bit [31:0] sem_label(int n);
  endclass

  // One semaphore operation as the cluster saw it
  class lc_tb_sem_rec;
    lc_tb_sem_op_e   op;
    int              sem;
    int              die;
    int              domain;
    bit              [3:0] pid;
    bit              partition_ok;
    bit              label_ok;
    longint          accept_cycle;
    longint          w_cycle;
    longint          done_cycle;
    int              phase;
    lc_tb_sem_seen_e seen;
    lc_tb_sem_result_e result;
    bit              overlapped;
    bit              lost;
    bit              label_from_port;
    string           what;

    function new();
      accept_cycle = -1;
      w_cycle = -1;
      done_cycle = -1;
      phase = -1;
    endfunction

    function int latency();
      return int'(done_cycle - accept_cycle);
    endfunction

    function string describe();
      return $sformatf("%s of sem %0d from die%0d d%0d pid%0d accepted %0d%s", sem_op_name(op),
                       sem, die, domain, pid, accept_cycle, what == "" ? "" : {" (", what, ")"});
    endfunction
  endclass

  // State of one semaphore at its home
  typedef struct {
    bit       held;
    int       owner_die;
    bit [3:0] owner_pid;
    bit [3:0] subscribed[2];
    bit [3:0] subscriber_pid[2][4];
  } lc_tb_sem_state_t;

  // Fault the home logs
  typedef struct {
    int        home;
    bit [31:0] status;
    bit [31:0] line;
    longint    cycle;
  } lc_tb_sem_fault_t;

  class lc_tb_sem_model;
    lc_tb_sem_tables tables;
    lc_tb_sem_state_t state[NumSems];
    bit [NumSems-1:0] pending[2][4];
    int notified[2][4][NumSems];

    // Subscriptions and pending bits whose outcome depends on an order of
    // overlapping operations that the ports do not show
    bit [NumSems-1:0] unsure[2][4];
    bit [3:0] unsure_sub[NumSems][2];
    int unsure_marks;
    lc_tb_sem_fault_t faults[$];
    lc_tb_sem_rec history[$];
    lc_tb_sem_rec open_ops[NumSems][$];
    lc_tb_sem_rec waiting[NumSems][$];
    int releases_open;

    function new();
      for (int n = 0; n < NumSems; n++) clear_sem(n);
      for (int die = 0; die < 2; die++)
      for (int d = 0; d < 4; d++) begin
        pending[die][d] = '0;
        unsure[die][d] = '0;
        for (int n = 0; n < NumSems; n++) notified[die][d][n] = 0;
      end
    endfunction

    function void clear_sem(int n);
      state[n].held = 1'b0;
      state[n].owner_die = 0;
      state[n].owner_pid = '0;
      state[n].subscribed[0] = '0;
      state[n].subscribed[1] = '0;
      unsure_sub[n][0] = '0;
      unsure_sub[n][1] = '0;
      for (int die = 0; die < 2; die++)
      for (int d = 0; d < 4; d++) state[n].subscriber_pid[die][d] = '0;
    endfunction

    // Label and partition checks at the home, with the tables of the moment
    function void check_labels(lc_tb_sem_rec r);
      int home;
      home = sem_home(r.sem);
      r.partition_ok = tables.partition_valid(home, r.pid);
      r.label_ok = tables.partition_label(home, r.pid) == tables.sem_label(r.sem);
    endfunction

    // Decision of one operation, in the order of the errors table
    function lc_tb_sem_result_e step(ref lc_tb_sem_state_t s, input lc_tb_sem_rec r);
      if (!r.partition_ok) return SemErrPartition;
      case (r.op)
        SemAcquire: begin
          if (!r.label_ok) return SemErrLabel;
          if (s.held) return SemBusy;
          s.held = 1'b1;
          s.owner_die = r.die;
          s.owner_pid = r.pid;
          return SemGranted;
        end
        SemRelease: begin
          if (!r.label_ok) return SemErrLabel;
          if (!s.held || s.owner_die != r.die || s.owner_pid != r.pid) return SemErrNotOwner;
          s.held = 1'b0;
          s.owner_die = 0;
          s.owner_pid = '0;
          return SemReleased;
        end
        SemSubscribe: begin
          s.subscribed[r.die][r.domain] = 1'b1;
          s.subscriber_pid[r.die][r.domain] = r.pid;
          return SemSubscribeDone;
        end
        default: begin
          s.subscribed[r.die][r.domain] = 1'b0;
          s.subscriber_pid[r.die][r.domain] = '0;
          return SemSubscribeDone;
        end
      endcase
    endfunction

    // Would a release of n now notify (die, domain)
    function bit reaches(int n, int die, int d);
      if (!state[n].subscribed[die][d]) return 1'b0;
      return sem_flows(tables.sem_label(n), tables.partition_label(
                       sem_home(n), state[n].subscriber_pid[die][d]));
    endfunction

    function void notify(int n);
      for (int die = 0; die < 2; die++) begin
        for (int d = 0; d < 4; d++) begin
          if (unsure_sub[n][die][d]) begin
            unsure[die][d][n] = 1'b1;
            continue;
          end
          if (!reaches(n, die, d)) continue;
          pending[die][d][n] = 1'b1;
          unsure[die][d][n] = 1'b0;
          notified[die][d][n]++;
        end
      end
    endfunction

    // Apply an operation whose place in the order is known
    function void commit(lc_tb_sem_rec r);
      lc_tb_sem_fault_t f;
      r.result = step(state[r.sem], r);
      if (r.result == SemReleased) notify(r.sem);
      if (sem_visible(r.result) == SeenError) begin
        f.home = sem_home(r.sem);
        f.status = sem_fault_status(r.pid, r.domain, 1'b0);
        f.line = sem_fault_line(r.sem, r.op, r.die, sem_reason(r.result));
        f.cycle = r.done_cycle;
        faults.push_back(f);
      end
      history.push_back(r);
    endfunction

    // The cluster's port accepted an operation
    function void open(lc_tb_sem_rec r);
      check_labels(r);
      if (open_ops[r.sem].size() > 0 || waiting[r.sem].size() > 0) begin
        r.overlapped = 1'b1;
        foreach (open_ops[r.sem][i]) open_ops[r.sem][i].overlapped = 1'b1;
      end
      open_ops[r.sem].push_back(r);
      if (r.op == SemRelease) releases_open++;
    endfunction

    function void take_open(lc_tb_sem_rec r);
      foreach (open_ops[r.sem][i]) begin
        if (open_ops[r.sem][i] == r) begin
          open_ops[r.sem].delete(i);
          if (r.op == SemRelease) releases_open--;
          return;
        end
      end
    endfunction

    // The answer arrived. An operation that met no other on its semaphore is
    // checked against the state at once. Overlapping ones wait until the
    // semaphore is quiet and are then checked as a group.
    function bit close(lc_tb_sem_rec r, output string why);
      lc_tb_sem_state_t s;
      lc_tb_sem_result_e expect_result;
      why = "";
      take_open(r);
      // A test that races a label write against the operation checks the
      // label outcome itself, and the model takes it from the answer
      if (r.label_from_port) r.label_ok = r.seen != SeenError;
      if (!r.overlapped && waiting[r.sem].size() == 0) begin
        s = state[r.sem];
        expect_result = step(s, r);
        commit(r);
        if (r.op inside {SemSubscribe, SemUnsubscribe} && r.result == SemSubscribeDone)
          unsure_sub[r.sem][r.die][r.domain] = 1'b0;
        if (sem_visible(expect_result) != r.seen) begin
          why = $sformatf("%s answered %s, the model expects %s", r.describe(), sem_seen_name(r.seen
                          ), sem_result_name(expect_result));
          return 1'b0;
        end
        return 1'b1;
      end
      waiting[r.sem].push_back(r);
      if (open_ops[r.sem].size() == 0) return resolve(r.sem, why);
      return 1'b1;
    endfunction

    // An operation lost with its session: it may or may not have happened
    function void drop(lc_tb_sem_rec r);
      take_open(r);
      r.lost = 1'b1;
    endfunction

    // Find an order of overlapping operations that respects real time (an
    // operation answered before another was accepted comes first) and gives
    // every answer that was seen
    function bit resolve(int n, output string why);
      lc_tb_sem_rec ops[$];
      int order[$];
      bit used[$];
      int budget;
      bit [NumSems-1:0] earlier[2][4];
      why = "";
      ops = waiting[n];
      waiting[n].delete();
      ops.sort(x) with (x.accept_cycle);
      foreach (ops[i]) used.push_back(1'b0);
      budget = ResolveLimit;
      if (!search(ops, used, order, state[n], budget)) begin
        why = $sformatf("no order of %0d overlapping operations on sem %0d gives the answers seen%s",
                        ops.size(), n, budget <= 0 ? " (search limit reached)" : "");
        foreach (ops[i]) begin
          if (i >= 8) break;
          why = {why, $sformatf("; %s answered %s in cycle %0d", ops[i].describe(), sem_seen_name(
                 ops[i].seen), ops[i].done_cycle)};
        end
        foreach (ops[i]) commit(ops[i]);
        return 1'b0;
      end
      earlier = pending;
      foreach (order[i]) commit(ops[order[i]]);
      mark_unsure(ops, earlier);
      return 1'b1;
    endfunction

    // A subscription change that overlaps a release of its semaphore leaves
    // the notification open, and one that overlaps another change of the
    // same subscriber leaves the subscription open
    function void mark_unsure(lc_tb_sem_rec ops[$], bit [NumSems-1:0] earlier[2][4]);
      foreach (ops[i]) begin
        if (!(ops[i].op inside {SemSubscribe, SemUnsubscribe}) || ops[i].result != SemSubscribeDone)
          continue;
        foreach (ops[j]) begin
          if (i == j || ops[j].done_cycle < ops[i].accept_cycle ||
              ops[i].done_cycle < ops[j].accept_cycle)
            continue;
          if (ops[j].result == SemReleased && !earlier[ops[i].die][ops[i].domain][ops[i].sem]) begin
            unsure[ops[i].die][ops[i].domain][ops[i].sem] = 1'b1;
            unsure_marks++;
          end
          if (ops[j].op inside {SemSubscribe, SemUnsubscribe} && ops[j].result == SemSubscribeDone &&
              ops[j].die == ops[i].die && ops[j].domain == ops[i].domain &&
              (ops[j].op != ops[i].op || ops[j].pid != ops[i].pid)) begin
            unsure_sub[ops[i].sem][ops[i].die][ops[i].domain] = 1'b1;
            unsure_marks++;
          end
        end
      end
    endfunction

    // Write 1 to clear
    function void clear_pending(int die, int d, bit [NumSems-1:0] bits);
      pending[die][d] &= ~bits;
      unsure[die][d] &= ~bits;
    endfunction

    function bit search(lc_tb_sem_rec ops[$], ref bit used[$], ref int order[$],
                        input lc_tb_sem_state_t s, ref int budget);
      longint first_done;
      lc_tb_sem_state_t next;
      if (order.size() == ops.size()) return 1'b1;
      budget--;
      if (budget <= 0) return 1'b0;
      first_done = -1;
      foreach (ops[i])
      if (!used[i] && (first_done < 0 || ops[i].done_cycle < first_done))
        first_done = ops[i].done_cycle;
      foreach (ops[i]) begin
        if (used[i] || ops[i].accept_cycle > first_done) continue;
        next = s;
        if (sem_visible(step(next, ops[i])) != ops[i].seen) continue;
        used[i] = 1'b1;
        order.push_back(i);
        if (search(ops, used, order, next, budget)) return 1'b1;
        void'(order.pop_back());
        used[i] = 1'b0;
      end
      return 1'b0;
    endfunction

    function bit quiet();
      for (int n = 0; n < NumSems; n++)
      if (open_ops[n].size() > 0 || waiting[n].size() > 0) return 1'b0;
      return 1'b1;
    endfunction

    // A die reset clears what the die homes. The survivor releases what the
    // reset die held, with notifications, and forgets its subscriptions.
    function void die_reset(int die);
      for (int n = 0; n < NumSems; n++) begin
        lc_tb_sem_rec keep[$];
        foreach (open_ops[n][i]) begin
          if (open_ops[n][i].die != die) keep.push_back(open_ops[n][i]);
          else if (open_ops[n][i].op == SemRelease) releases_open--;
        end
        open_ops[n] = keep;
        keep.delete();
        foreach (waiting[n][i]) if (waiting[n][i].die != die) keep.push_back(waiting[n][i]);
        waiting[n] = keep;
        if (sem_home(n) == die) begin
          clear_sem(n);
          continue;
        end
        state[n].subscribed[die] = '0;
        unsure_sub[n][die] = '0;
        if (state[n].held && state[n].owner_die == die) begin
          state[n].held = 1'b0;
          state[n].owner_die = 0;
          state[n].owner_pid = '0;
          notify(n);
        end
      end
      for (int d = 0; d < 4; d++) begin
        pending[die][d] = '0;
        unsure[die][d] = '0;
      end
    endfunction

    // SEM_STATE register of semaphore n at its home
    function bit [31:0] state_word(int n);
      bit [31:0] w;
      w = '0;
      w[31] = state[n].held;
      w[4] = 1'(state[n].owner_die);
      w[3:0] = state[n].owner_pid;
      for (int e = 0; e < 2; e++) for (int d = 0; d < 4; d++) w[8+4*e+d] = state[n].subscribed[e][d];
      return w;
    endfunction

    function bit [31:0] state_mask(int n);
      bit [31:0] m;
      m = '1;
      for (int e = 0; e < 2; e++) for (int d = 0; d < 4; d++) m[8+4*e+d] = !unsure_sub[n][e][d];
      return m;
    endfunction
  endclass

  // Port latency of an operation of an otherwise idle domain. Frame cycle
  // of die 0 in cycle c is (c - base) mod 80, and die 1 lags by the PHY
  // delay. Beat b of slot s is on phy_tx_data_o in frame cycle 5s + b.
  class lc_tb_sem_timing;
    bit [1:0] slot_owner[2][16];
    bit [1:0] rsp_owner[2][20];
    int phy_delay;
    longint base;

    function int frame_cycle(int die, longint c);
      longint x;
      x = c - base - (die == 1 ? longint'(phy_delay) : 0);
      return int'(((x % SemFrameCycles) + SemFrameCycles) % SemFrameCycles);
    endfunction

    function longint next_turn_cycle(int die, longint from, int d);
      longint c;
      c = from;
      while (frame_cycle(die, c) % 4 != d) c++;
      return c;
    endfunction

    function longint next_rsp_turn(int die, longint from, int d);
      longint c;
      int f;
      c = from;
      forever begin
        f = frame_cycle(die, c);
        if (f % 4 == 0 && rsp_owner[die][f/4] == 2'(d)) return c;
        c++;
      end
    endfunction

    // First cycle at or after from that decides a slot of d, and its slot
    function longint next_slot_decision(int die, longint from, int d, output int slot);
      longint c;
      int f;
      c = from;
      for (int k = 0; k < 2 * SemFrameCycles; k++) begin
        f = frame_cycle(die, c);
        for (int s = 0; s < 16; s++) begin
          if (slot_owner[die][s] == 2'(d) && (5 * s - 8 + SemFrameCycles) % SemFrameCycles == f) begin
            slot = s;
            return c;
          end
        end
        c++;
      end
      slot = -1;
      return -1;
    endfunction

    // Cycle of the R beat or B, and the cycle the home decides the operation
    function longint predict(int die, int home, int d, bit write, longint accept, longint w_accept,
                             output longint decide);
      longint c;
      longint x;
      longint h;
      longint push;
      longint r;
      longint q;
      int slot;
      c = next_turn_cycle(die, (write ? w_accept : accept) + 3, d);
      if (home == die) begin
        decide = c + 7;
        return next_rsp_turn(die, c + (write ? 15 : 11), d);
      end
      x = next_slot_decision(die, c + 5, d, slot);
      if (x < 0) begin
        decide = -1;
        return -1;
      end
      h = x + 8 + longint'(phy_delay) + 6;
      decide = h + 3;
      push = next_turn_cycle(home, h + 5, d);
      x = next_slot_decision(home, push + 1, d, slot);
      if (x < 0) return -1;
      r = x + 8 + longint'(phy_delay) + 6;
      if (!write) return next_rsp_turn(die, r + 4, d);
      q = next_turn_cycle(die, r + 2, d);
      return next_rsp_turn(die, q + 3, d);
    endfunction

    // First cycle in which a remote subscriber of an otherwise idle domain e
    // reads the pending bit of a release decided at the home in cycle decide
    function longint notify_visible(int home, int e, longint decide);
      longint push;
      longint x;
      int slot;
      push = next_turn_cycle(home, decide - 3 + 5, e);
      x = next_slot_decision(home, push + 1, e, slot);
      if (x < 0) return -1;
      return x + 8 + longint'(phy_delay) + 6 + 1;
    endfunction
  endclass

  // Latency of every operation with the frame phase of its acceptance
  class lc_tb_sem_probe;
    lc_tb_sem_rec log[$];

    function void add(lc_tb_sem_rec r);
      log.push_back(r);
    endfunction

    function void clear();
      log.delete();
    endfunction
  endclass

endpackage
