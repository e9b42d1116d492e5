// Cluster model: per-domain request queues on the AXI4 port

module lc_tb_axi_master
  import lc_pkg::*;
  import lc_tb_pkg::*;
#(
    parameter int Sys = 0,
    parameter int Die = 0
) (
    input logic clk_i,
    input logic rst_ni,

    output logic         awvalid_o,
    input  logic         awready_i,
    output logic [  7:0] awid_o,
    output logic [ 47:0] awaddr_o,
    output logic [  7:0] awlen_o,
    output logic [  2:0] awsize_o,
    output logic [  1:0] awburst_o,
    output logic [  2:0] awprot_o,
    output logic [  3:0] awuser_o,
    output logic         wvalid_o,
    input  logic         wready_i,
    output logic [127:0] wdata_o,
    output logic [ 15:0] wstrb_o,
    output logic         wlast_o,
    input  logic         bvalid_i,
    output logic         bready_o,
    input  logic [  7:0] bid_i,
    input  logic [  1:0] bresp_i,
    output logic         arvalid_o,
    input  logic         arready_i,
    output logic [  7:0] arid_o,
    output logic [ 47:0] araddr_o,
    output logic [  7:0] arlen_o,
    output logic [  2:0] arsize_o,
    output logic [  1:0] arburst_o,
    output logic [  2:0] arprot_o,
    output logic [  3:0] aruser_o,
    input  logic         rvalid_i,
    output logic         rready_o,
    input  logic [  7:0] rid_i,
    input  logic [127:0] rdata_i,
    input  logic [  1:0] rresp_i,
    input  logic         rlast_i,
    input  logic [  3:0] ar_can_accept_i,
    input  logic [  3:0] aw_can_accept_i,

    // Domain of each presented transfer, for the port trace
    output logic [1:0] ar_domain_o,
    output logic [1:0] aw_domain_o,
    output logic [1:0] w_domain_o
);

  typedef struct {
    lc_tb_txn txn;
    int       beat;
  } wbeat_t;

  bit       ar_forced;
  bit       aw_forced;
  lc_tb_txn ar_current;
  lc_tb_txn aw_current;
  wbeat_t   wbeats[$];
  int       ar_turn;
  int       aw_turn;
  bit       was_reset;
  int       reported;
  bit       aw_early;
  longint   aw_release;
  bit       w_early_beat;
  lc_tb_rng ready_rng;
  int       stall_left     [2];
  bit       stalls_on;
  bit       r_waiting;
  bit       b_waiting;
  bit       stalled        [2];
  logic     [137:0] r_held;
  logic     [9:0] b_held;

  function automatic lc_tb_env env();
    if (envs[Sys] == null) envs[Sys] = new(Sys);
    return envs[Sys];
  endfunction

  function automatic void complain(string msg);
    if (reported < 10) tb_error($sformatf("sys%0d cluster%0d: %s", Sys, Die, msg));
    reported++;
  endfunction

  initial begin
    reported = 0;
    ar_turn = 0;
    aw_turn = 0;
    was_reset = 1'b0;
    arvalid_o = 1'b0;
    awvalid_o = 1'b0;
    wvalid_o = 1'b0;
    rready_o = 1'b1;
    bready_o = 1'b1;
    stalls_on = 1'b0;
    stall_left = '{0, 0};
    aw_early = 1'b0;
    w_early_beat = 1'b0;
    r_waiting = 1'b0;
    b_waiting = 1'b0;
    stalled = '{0, 0};
  end

  // Head request of a domain that may go now
  function automatic lc_tb_txn head(int kind, int d);
    lc_tb_txn t;
    if (kind == 0) begin
      if (env().ar_q[Die][d].size() == 0) return null;
      t = env().ar_q[Die][d][0];
    end else if (kind == 1) begin
      if (env().aw_q[Die][d].size() == 0) return null;
      t = env().aw_q[Die][d][0];
    end else begin
      if (env().coh_q[Die][d].size() == 0) return null;
      t = env().coh_q[Die][d][0];
    end
    if (t.not_before > cycle_now) return null;
    if (!env().can_present(t)) return null;
    return t;
  endfunction

  // Windowed mode gives the write channels to one domain at a time so that
  // W beats of one domain never wait behind another domain's burst.
  function automatic bit aw_fits(lc_tb_txn t);
    longint offset;
    if (!env().windowed) return 1'b1;
    offset = cycle_now % longint'(env().window_len);
    return offset + longint'(t.beats()) + 2 <= longint'(env().window_len) && wbeats.size() == 0;
  endfunction

  function automatic lc_tb_txn choose(int kind, logic [3:0] flags, ref int turn);
    lc_tb_txn t;
    int d;
    for (int k = 0; k < 4; k++) begin
      t = head(kind, k);
      if (t != null && t.force_present) return t;
    end
    if (env().windowed) begin
      if (kind == 1) d = int'((cycle_now / longint'(env().window_len)) % 4);
      else d = int'(cycle_now % 4);
      if (!flags[d]) return null;
      t = head(kind, d);
      if (t != null && kind == 1 && !aw_fits(t)) return null;
      return t;
    end
    for (int i = 0; i < 4; i++) begin
      d = (turn + i) % 4;
      if (!flags[d]) continue;
      t = head(kind, d);
      if (t != null) begin
        turn = (d + 1) % 4;
        return t;
      end
    end
    return null;
  endfunction

  // Write of a domain in w_early chosen ahead of its flag, with its first W
  // beat presented at once. In windowed mode the flag must already be set so
  // that the burst still ends inside its window.
  function automatic lc_tb_txn choose_early(logic [3:0] flags);
    lc_tb_txn t;
    int d;
    if (env().windowed) begin
      d = int'((cycle_now / longint'(env().window_len)) % 4);
      if (!env().w_early[d] || !flags[d]) return null;
      t = head(1, d);
      if (t == null) return null;
      if (cycle_now % longint'(env().window_len) + longint'(env().aw_delay_max) +
          longint'(t.beats()) + 2 > longint'(env().window_len))
        return null;
      return t;
    end
    for (int i = 0; i < 4; i++) begin
      d = (aw_turn + i) % 4;
      if (!env().w_early[d]) continue;
      t = head(1, d);
      if (t != null) begin
        aw_turn = (d + 1) % 4;
        return t;
      end
    end
    return null;
  endfunction

  // Ready of one response channel: high, or low for a short or long stall
  function automatic logic stall_ready(int channel);
    lc_tb_env e;
    e = env();
    if (ready_rng == null) ready_rng = new(env().stall_seed ^ 64'(Sys * 4 + Die * 2 + 1));
    if (stall_left[channel] == 0 && ready_rng.chance(env().stall_percent)) begin
      if (ready_rng.chance(env().long_stall_percent)) begin
        stall_left[channel] = int'(ready_rng.range(50, 500));
        e.stalls_long[Die][channel]++;
      end else begin
        stall_left[channel] = int'(ready_rng.range(1, 3));
      end
    end
    if (stall_left[channel] == 0) return 1'b1;
    stall_left[channel]--;
    e.stall_cycles[Die][channel]++;
    return 1'b0;
  endfunction

  // Present requests and write data
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      arvalid_o = 1'b0;
      awvalid_o = 1'b0;
      wvalid_o = 1'b0;
      if (ar_current != null) env().release_lines(ar_current);
      if (aw_current != null) env().release_lines(aw_current);
      ar_current = null;
      aw_current = null;
      wbeats.delete();
      aw_early = 1'b0;
      w_early_beat = 1'b0;
      rready_o = 1'b1;
      bready_o = 1'b1;
      stall_left = '{0, 0};
    end else begin
      stalls_on = env().stall_percent > 0 || env().hold_ready[Die][0] || env().hold_ready[Die][1];
      if (env().stall_percent > 0) begin
        rready_o = stall_ready(0);
        bready_o = stall_ready(1);
      end else begin
        rready_o = 1'b1;
        bready_o = 1'b1;
      end
      if (env().hold_ready[Die][0]) rready_o = 1'b0;
      if (env().hold_ready[Die][1]) bready_o = 1'b0;

      if (ar_current == null) begin
        ar_current = choose(0, ar_can_accept_i, ar_turn);
        if (ar_current != null) begin
          ar_current.present_cycle = cycle_now;
          env().hold_lines(ar_current);
        end
      end
      arvalid_o = ar_current != null;
      ar_forced = ar_current != null && ar_current.force_present;
      if (ar_current != null) begin
        arid_o = ar_current.id;
        araddr_o = ar_current.addr;
        arlen_o = ar_current.len;
        arsize_o = ar_current.size;
        arburst_o = ar_current.burst;
        arprot_o = ar_current.prot;
        aruser_o = ar_current.pid;
        ar_domain_o = 2'(ar_current.domain);
      end

      if (aw_current == null) begin
        aw_early = 1'b0;
        if (env().w_early != 0 && wbeats.size() == 0) begin
          aw_current = choose_early(aw_can_accept_i);
          aw_early   = aw_current != null;
        end
        if (aw_current == null) aw_current = choose(1, aw_can_accept_i, aw_turn);
        if (aw_current != null) begin
          aw_current.present_cycle = cycle_now;
          aw_release = cycle_now;
          if (aw_early) begin
            if (ready_rng == null) ready_rng = new(env().stall_seed ^ 64'(Sys * 4 + Die * 2 + 1));
            aw_release += longint'(ready_rng.range(0, env().aw_delay_max));
            begin
              lc_tb_env e;
              e = env();
              e.w_early_bursts[Die]++;
            end
          end
          env().hold_lines(aw_current);
        end
      end
      // An early burst raises AWVALID after its delay and only under its flag
      awvalid_o = aw_current != null &&
          (!aw_early || (cycle_now >= aw_release && aw_can_accept_i[aw_current.domain]));
      aw_forced = aw_current != null && aw_current.force_present;
      if (aw_current != null) begin
        awid_o = aw_current.id;
        awaddr_o = aw_current.addr;
        awlen_o = aw_current.len;
        awsize_o = aw_current.size;
        awburst_o = aw_current.burst;
        awprot_o = aw_current.prot;
        awuser_o = aw_current.pid;
        aw_domain_o = 2'(aw_current.domain);
      end

      w_early_beat = wbeats.size() == 0 && aw_early && aw_current != null;
      wvalid_o = wbeats.size() > 0 || w_early_beat;
      if (wbeats.size() > 0) begin
        wdata_o = wbeats[0].txn.wdata[wbeats[0].beat];
        wstrb_o = wbeats[0].txn.wstrb[wbeats[0].beat];
        wlast_o = wbeats[0].beat == wbeats[0].txn.beats() - 1;
        w_domain_o = 2'(wbeats[0].txn.domain);
      end else if (w_early_beat) begin
        wdata_o = aw_current.wdata[0];
        wstrb_o = aw_current.wstrb[0];
        wlast_o = aw_current.beats() == 1;
        w_domain_o = 2'(aw_current.domain);
      end
    end
  end

  // Handshakes and responses
  always @(posedge clk_i) begin
    longint c;
    c = cycle_now;
    if (!rst_ni) begin
      if (!was_reset) env().die_reset(Die);
      was_reset = 1'b1;
    end else begin
      was_reset = 1'b0;

      if (arvalid_o && ar_current != null) begin
        if (arready_i != ar_can_accept_i[ar_current.domain])
          complain($sformatf("ARREADY %0d differs from ar_can_accept[%0d]", arready_i,
                             ar_current.domain));
        if (arready_i) begin
          void'(env().ar_q[Die][ar_current.domain].pop_front());
          env().on_accept(ar_current, c);
          ar_current = null;
        end else if (!ar_current.force_present) begin
          complain($sformatf("AR of domain %0d presented under its flag was not accepted",
                             ar_current.domain));
        end
      end

      // WREADY is high exactly while accepted bursts still owe beats
      if (env().init_seen[Die] && wready_i != (wbeats.size() > 0))
        complain($sformatf("WREADY %0d with %0d beats owed by accepted bursts", wready_i,
                           wbeats.size()));
      if (wvalid_o && wready_i && wbeats.size() > 0) begin
        wbeats[0].txn.w_cycle = c;
        void'(wbeats.pop_front());
      end
      if (wvalid_o && w_early_beat) begin
        if (wready_i) complain("W beat taken before its AW was accepted");
        begin
          lc_tb_env e;
          e = env();
          e.w_early_cycles[Die]++;
        end
      end

      if (awvalid_o && aw_current != null) begin
        if (awready_i != aw_can_accept_i[aw_current.domain])
          complain($sformatf("AWREADY %0d differs from aw_can_accept[%0d]", awready_i,
                             aw_current.domain));
        if (awready_i) begin
          void'(env().aw_q[Die][aw_current.domain].pop_front());
          env().on_accept(aw_current, c);
          for (int b = 0; b < aw_current.beats(); b++) begin
            wbeat_t w;
            w.txn = aw_current;
            w.beat = b;
            wbeats.push_back(w);
          end
          aw_current = null;
          aw_early = 1'b0;
        end else if (!aw_current.force_present) begin
          complain($sformatf("AW of domain %0d presented under its flag was not accepted",
                             aw_current.domain));
        end
      end

      // A stalled response holds its valid and payload until it is taken
      if (r_waiting && !(rvalid_i && {rid_i, rdata_i, rresp_i} == r_held))
        complain($sformatf("R beat id %02h withdrawn or changed while RREADY was low", r_held[137:130]));
      if (b_waiting && !(bvalid_i && {bid_i, bresp_i} == b_held))
        complain($sformatf("B id %02h withdrawn or changed while BREADY was low", b_held[9:2]));
      r_waiting = rvalid_i && !rready_o;
      b_waiting = bvalid_i && !bready_o;

      // Runs of stall cycles, one fault log entry each
      begin
        lc_tb_env e;
        e = env();
        if (r_waiting && !stalled[0]) e.stall_runs[Die][0]++;
        if (b_waiting && !stalled[1]) e.stall_runs[Die][1]++;
        if (r_waiting) e.held_cycles[Die][0]++;
        if (b_waiting) e.held_cycles[Die][1]++;
      end
      stalled[0] = r_waiting;
      stalled[1] = b_waiting;
      r_held = {rid_i, rdata_i, rresp_i};
      b_held = {bid_i, bresp_i};

      if (rvalid_i && rready_o) env().on_r(Die, rid_i, rdata_i, rresp_i, rlast_i, c);
      if (bvalid_i && bready_o) env().on_b(Die, bid_i, bresp_i, c);
    end
  end

`ifndef SYNTHESIS
  // Rules of the cluster side
  responses_taken :
  assert property (@(posedge clk_i) stalls_on || (rready_o && bready_o))
  else tb_error($sformatf("sys%0d cluster%0d: a response ready dropped", Sys, Die));

  ar_under_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arvalid_o && !ar_forced |-> ar_can_accept_i[ar_domain_o])
  else tb_error($sformatf("sys%0d cluster%0d: AR presented without its flag", Sys, Die));

  aw_under_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   awvalid_o && !aw_forced |-> aw_can_accept_i[aw_domain_o])
  else tb_error($sformatf("sys%0d cluster%0d: AW presented without its flag", Sys, Die));

  ar_id_names_domain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_o |-> arid_o[7:6] == ar_domain_o)
  else tb_error($sformatf("sys%0d cluster%0d: AR ID shared between domains", Sys, Die));

  aw_id_names_domain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid_o |-> awid_o[7:6] == aw_domain_o)
  else tb_error($sformatf("sys%0d cluster%0d: AW ID shared between domains", Sys, Die));
`endif

endmodule
