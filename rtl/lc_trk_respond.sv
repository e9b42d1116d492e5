// Read lines and write completions back to lc_port
//
// Responses leave in request order per domain and direction, so allocation
// appends every non-coherent tracker to an order list. A write burst retires
// its lines in the domain's rotation cycle and keeps the worst response for
// its last line, which then waits in a burst list for its B turn. Two cycles
// before each response turn we select the head read and the head burst of
// the turn's owner, and present them in the cycle before the turn.

module lc_trk_respond
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type line_rsp_t = lc_line_rsp_t,
    localparam int unsigned NumTrackers = Cfg.num_trackers,
    localparam int unsigned IndexWidth = (NumTrackers > 1) ? $clog2(NumTrackers) : 1
) (
    input logic clk_i,
    // The checks sample rst_ni synchronously to disable themselves
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the rotation fields of the time base and the response table are
    // used here
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_time_t time_i,
    input lc_tables_t tables_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Allocation
    input logic                     alloc_i,
    input logic                     alloc_coh_i,
    input domain_t                  alloc_domain_i,
    input logic    [IndexWidth-1:0] alloc_index_i,
    input logic                     req_write_i,

    // Trackers and their fields
    input logic         [NumTrackers-1:0]      done_i,
    input lc_resp_e                            resp_i   [NumTrackers],
    input logic         [NumTrackers-1:0]      last_i,
    input logic         [NumTrackers-1:0]      sem_i,
    input logic         [NumTrackers-1:0]      granted_i,
    input logic         [ AxiIdWidth-1:0]      axi_id_i [NumTrackers],
    input logic         [            2:0]      beats_i  [NumTrackers],
    input logic         [            3:0][1:0] lane_i   [NumTrackers],
    input line_offset_t [NumTrackers-1:0]      line_i,
    input part_id_t     [NumTrackers-1:0]      pid_i,

    // Inbound buffer, written by lc_trk_capture and also read for lc_trk_coh_rsp
    input  logic                        inbound_we_i,
    input  logic       [IndexWidth-1:0] inbound_waddr_i,
    input  line_data_t                  inbound_wdata_i,
    input  logic                        coh_read_i,
    input  logic       [IndexWidth-1:0] coh_choice_index_i,
    output line_data_t                  inbound_rdata_o,

    // Retirement and selection
    output domain_t                   select_domain_o,
    output logic                      retire_o,
    output logic     [IndexWidth-1:0] retire_head_o,
    output logic                      retire_last_o,
    output lc_resp_e                  retire_worst_o,
    output logic                      read_pick_o,
    output logic     [IndexWidth-1:0] read_head_o,
    output logic                      burst_pick_o,
    output logic     [IndexWidth-1:0] burst_pick_head_o,

    // Read lines and write completions to lc_port, selected only with room
    output logic      rd_rsp_valid_o,
    output line_rsp_t rd_rsp_o,
    input  logic      rd_rsp_room_i,
    output logic      wr_rsp_valid_o,
    output line_rsp_t wr_rsp_o,
    input  logic      wr_rsp_room_i
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned NumTurns = Cfg.home_turns;
  localparam int unsigned PairLists = 2 * NumDomains;
  localparam int unsigned PairListWidth = $clog2(PairLists);
  localparam int unsigned DomainListWidth = (NumDomains > 1) ? $clog2(NumDomains) : 1;

  localparam logic [TurnCycleWidth-1:0] LastCycle = TurnCycleWidth'(Cfg.turn_cycles - 1);
  localparam logic [TurnCycleWidth-1:0] SelectCycle = TurnCycleWidth'(Cfg.turn_cycles - 2);
  localparam logic [TurnIndexWidth-1:0] LastTurn = TurnIndexWidth'(NumTurns - 1);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [PairListWidth-1:0] pair_list_t;
  typedef logic [DomainListWidth-1:0] domain_list_t;

  // Order lists are (domain, write)
  function automatic pair_list_t pair_list(domain_t domain, logic second);
    return pair_list_t'({domain, second});
  endfunction

  function automatic logic domain_live(domain_t domain);
    return int'(domain) < int'(NumDomains);
  endfunction

  function automatic lc_resp_e worst_resp(lc_resp_e a, lc_resp_e b);
    return (a > b) ? a : b;
  endfunction

  // Rotation position
  logic [TurnIndexWidth-1:0] turn_next;
  domain_t own_domain;
  logic own_active;
  logic select_cycle;
  logic present_cycle;

  assign turn_next = (time_i.turn == LastTurn) ? '0 : time_i.turn + 1'b1;

  assign own_domain = domain_t'(time_i.turn_cycle);
  assign own_active = time_i.run && domain_live(own_domain);
  assign select_cycle = time_i.run && (time_i.turn_cycle == SelectCycle);
  assign present_cycle = time_i.run && (time_i.turn_cycle == LastCycle);

  // List outputs
  logic [PairLists-1:0] order_nonempty;
  index_t [PairLists-1:0] order_head;
  logic [NumDomains-1:0] burst_nonempty;
  index_t [NumDomains-1:0] burst_head;

  // Write retirement, in the domain's own rotation cycle
  lc_resp_e [NumDomains-1:0] burst_resp_q;
  pair_list_t retire_list;
  index_t retire_head;
  logic retire;
  logic retire_last;
  lc_resp_e retire_worst;

  assign retire_list = pair_list(own_domain, 1'b1);
  assign retire_head = order_head[retire_list];
  assign retire = own_active && order_nonempty[retire_list] && done_i[retire_head];
  assign retire_last = last_i[retire_head];
  assign retire_worst = worst_resp(burst_resp_q[domain_list_t'(own_domain)], resp_i[retire_head]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_resp_q <= {NumDomains{LC_RESP_OKAY}};
    end else if (retire) begin
      burst_resp_q[domain_list_t'(own_domain)] <= retire_last ? LC_RESP_OKAY : retire_worst;
    end
  end

  // Response selection two cycles before the response turn, presentation in
  // the cycle before it. A response is selected only when the port has room
  // for it, otherwise it stays DONE at the head of its list and is tried
  // again in the domain's next response turn.
  domain_t select_domain_q;
  logic select_active;
  pair_list_t read_list;
  index_t read_head;
  logic read_pick;
  index_t burst_pick_head;
  logic burst_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) select_domain_q <= '0;
    else select_domain_q <= tables_i.rsp_owner[turn_next];
  end

  assign select_active = select_cycle && domain_live(select_domain_q);
  assign read_list = pair_list(select_domain_q, 1'b0);
  assign read_head = order_head[read_list];
  assign read_pick = select_active && rd_rsp_room_i && order_nonempty[read_list] &&
      done_i[read_head];
  assign burst_pick_head = burst_head[domain_list_t'(select_domain_q)];
  assign burst_pick = select_active && wr_rsp_room_i &&
      burst_nonempty[domain_list_t'(select_domain_q)];

  line_data_t inbound_rdata;
  logic rd_sel_q;
  index_t rd_index_q;
  domain_t rd_domain_q;
  lc_resp_e rd_resp_q;
  logic [AxiIdWidth-1:0] rd_axi_id_q;
  line_offset_t rd_line_q;
  part_id_t rd_pid_q;
  logic rd_last_q;
  logic [2:0] rd_beats_q;
  logic [3:0][1:0] rd_lane_q;
  logic rd_sem_q;
  logic rd_granted_q;
  logic wr_sel_q;
  domain_t wr_domain_q;
  lc_resp_e wr_resp_q;
  logic [AxiIdWidth-1:0] wr_axi_id_q;
  line_offset_t wr_line_q;
  part_id_t wr_pid_q;

  // Read data, by tracker. A picked line is read again while run is low.
  lc_ram_1r1w #(
      .Depth(NumTrackers),
      .Width(LineWidth)
  ) u_inbound_buffer (
      .clk_i  (clk_i),
      .we_i   (inbound_we_i),
      .waddr_i(inbound_waddr_i),
      .wdata_i(inbound_wdata_i),
      .re_i   (read_pick || coh_read_i || (rd_sel_q && !time_i.run)),
      .raddr_i(coh_read_i ? coh_choice_index_i : (read_pick ? read_head : rd_index_q)),
      .rdata_o(inbound_rdata)
  );

  assign inbound_rdata_o = inbound_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_sel_q <= 1'b0;
      rd_domain_q <= '0;
      rd_resp_q <= LC_RESP_OKAY;
      wr_sel_q <= 1'b0;
      wr_domain_q <= '0;
      wr_resp_q <= LC_RESP_OKAY;
    end else begin
      if (read_pick) begin
        rd_sel_q <= 1'b1;
        rd_domain_q <= select_domain_q;
        rd_resp_q <= resp_i[read_head];
      end else if (present_cycle) begin
        rd_sel_q <= 1'b0;
      end
      if (burst_pick) begin
        wr_sel_q <= 1'b1;
        wr_domain_q <= select_domain_q;
        wr_resp_q <= resp_i[burst_pick_head];
      end else if (present_cycle) begin
        wr_sel_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pick) begin
      rd_index_q  <= read_head;
      rd_axi_id_q <= axi_id_i[read_head];
      rd_line_q   <= line_i[read_head];
      rd_pid_q    <= pid_i[read_head];
      rd_last_q   <= last_i[read_head];
      rd_beats_q  <= beats_i[read_head];
      rd_lane_q   <= lane_i[read_head];
      rd_sem_q    <= sem_i[read_head];
      rd_granted_q <= granted_i[read_head];
    end
    if (burst_pick) begin
      wr_axi_id_q <= axi_id_i[burst_pick_head];
      wr_line_q   <= line_i[burst_pick_head];
      wr_pid_q    <= pid_i[burst_pick_head];
    end
  end

  assign rd_rsp_valid_o = rd_sel_q && present_cycle;
  assign wr_rsp_valid_o = wr_sel_q && present_cycle;

  // Every line that is not OKAY goes back with zero data
  always_comb begin
    rd_rsp_o = '0;
    rd_rsp_o.domain = rd_domain_q;
    rd_rsp_o.axi_id = rd_axi_id_q;
    rd_rsp_o.line = rd_line_q;
    rd_rsp_o.pid = rd_pid_q;
    rd_rsp_o.resp = rd_resp_q;
    rd_rsp_o.burst_last = rd_last_q;
    rd_rsp_o.beats = rd_beats_q;
    rd_rsp_o.lane = rd_lane_q;
    if (rd_resp_q == LC_RESP_OKAY) begin
      rd_rsp_o.data = rd_sem_q ? LineWidth'(rd_granted_q) : inbound_rdata;
    end

    wr_rsp_o = '0;
    wr_rsp_o.domain = wr_domain_q;
    wr_rsp_o.axi_id = wr_axi_id_q;
    wr_rsp_o.line = wr_line_q;
    wr_rsp_o.pid = wr_pid_q;
    wr_rsp_o.resp = wr_resp_q;
    wr_rsp_o.burst_last = 1'b1;
  end

  // Response order, per domain and direction
  lc_trk_list #(
      .NumLists  (PairLists),
      .NumEntries(NumTrackers),
      .NumPops   (2)
  ) u_order_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(alloc_i && !alloc_coh_i),
      .push_list_i (pair_list(alloc_domain_i, req_write_i)),
      .push_entry_i(alloc_index_i),
      .pop_valid_i ({retire, read_pick}),
      .pop_list_i  ({retire_list, read_list}),
      .nonempty_o  (order_nonempty),
      .head_o      (order_head)
  );

  // Retired last lines of write bursts waiting for their B turn
  lc_trk_list #(
      .NumLists  (NumDomains),
      .NumEntries(NumTrackers),
      .NumPops   (1)
  ) u_burst_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(retire && retire_last),
      .push_list_i (domain_list_t'(own_domain)),
      .push_entry_i(retire_head),
      .pop_valid_i (burst_pick),
      .pop_list_i  (domain_list_t'(select_domain_q)),
      .nonempty_o  (burst_nonempty),
      .head_o      (burst_head)
  );

  assign select_domain_o = select_domain_q;
  assign retire_o = retire;
  assign retire_head_o = retire_head;
  assign retire_last_o = retire_last;
  assign retire_worst_o = retire_worst;
  assign read_pick_o = read_pick;
  assign read_head_o = read_head;
  assign burst_pick_o = burst_pick;
  assign burst_pick_head_o = burst_pick_head;

`ifndef SYNTHESIS
  // Responses only before the domain's response turn
  a_rd_rsp_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid_o |-> time_i.run && time_i.turn_cycle == LastCycle &&
          tables_i.rsp_owner[turn_next] == rd_rsp_o.domain)
  else $error("lc_trk: read line outside the cycle before its response turn");

  a_wr_rsp_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_rsp_valid_o |-> time_i.run && time_i.turn_cycle == LastCycle &&
          tables_i.rsp_owner[turn_next] == wr_rsp_o.domain)
  else $error("lc_trk: write completion outside the cycle before its response turn");
`endif

endmodule
