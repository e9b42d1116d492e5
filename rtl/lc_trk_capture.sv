// Response capture
//
// Local responses, semaphore answers and responses, grants and returned
// tracker numbers from the peer are matched against the tracker they name.
// Only a tracker that waits on that source, belongs to the response's domain
// and has the right kind takes it. Read data goes to the inbound buffer write
// port, and a local line that loses the port to a received line waits one
// cycle in a hold register.

module lc_trk_capture
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type home_rsp_t = lc_home_rsp_t,
    parameter type rx_pkt_t = lc_rx_pkt_t,
    parameter type sem_rsp_t = lc_sem_rsp_t,
    localparam int unsigned NumTrackers = Cfg.num_trackers,
    localparam int unsigned IndexWidth = (NumTrackers > 1) ? $clog2(NumTrackers) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Only the rotation fields of the time base are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_time_t time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic session_reset_i,

    // Trackers: owner, waiting on the home or the peer, quarantined, and kind
    input domain_t [NumTrackers-1:0] tracker_domain_i,
    input logic    [NumTrackers-1:0] home_wait_i,
    input logic    [NumTrackers-1:0] at_peer_i,
    input logic    [NumTrackers-1:0] quarantine_i,
    input logic    [NumTrackers-1:0] write_i,
    input logic    [NumTrackers-1:0] sem_i,
    input logic    [NumTrackers-1:0] coh_i,
    input logic    [NumTrackers-1:0] release_i,

    // Local responses, semaphore answers and packets from the peer
    input  logic                       home_rsp_valid_i,
    // The coherent state fields go to the tracker state only
    /* verilator lint_off UNUSEDSIGNAL */
    input  home_rsp_t                  home_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [MaxDomains-1:0] home_rsp_ready_o,
    input  logic                       sem_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sem_rsp_t                   sem_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       rx_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_pkt_t                    rx_pkt_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Matched responses
    output logic                                                  local_hit_o,
    output logic           [      IndexWidth-1:0]                 local_index_o,
    output logic                                                  sem_hit_o,
    output logic           [      IndexWidth-1:0]                 sem_index_o,
    output logic           [      IndexWidth-1:0]                 rx_index_o,
    output logic                                                  rx_hit_o,
    output logic                                                  rx_late_o,
    output lc_rsp_body_t                                          rx_body_o,
    output logic                                                  rx_grant_hit_o,
    output logic                                                  rx_grant_data_o,
    output lc_grant_body_t                                        grant_body_o,
    output logic           [ReturnedTrackers-1:0]                 returned_hit_o,
    output logic           [ReturnedTrackers-1:0][IndexWidth-1:0] returned_index_o,

    // Granted bit of every semaphore answer
    output logic [NumTrackers-1:0] granted_o,

    // Inbound buffer write port
    output logic                        inbound_we_o,
    output logic       [IndexWidth-1:0] inbound_waddr_o,
    output line_data_t                  inbound_wdata_o
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam logic [BeatIndexWidth-1:0] LastBeat = BeatIndexWidth'(Cfg.beats_per_slot - 1);

  typedef logic [IndexWidth-1:0] index_t;

  logic [NumTrackers-1:0] granted_q;

  // Local responses are refused in the last beat of every slot. Received
  // lines are at least one slot apart, so this gap lets a local line that
  // lost the buffer write port to a received line drain from the hold
  // register before the next received line can arrive.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  always_comb begin
    home_rsp_ready_o = '0;
    for (int d = 0; d < NumDomains; d++) begin
      home_rsp_ready_o[d] = active_q && time_i.run && (time_i.beat != LastBeat);
    end
  end

  logic   local_take;
  index_t local_index;
  logic   local_hit;
  logic   local_data;

  assign local_take = home_rsp_valid_i && home_rsp_ready_o[home_rsp_i.domain];
  assign local_index = index_t'(home_rsp_i.tracker);
  assign local_hit = local_take && (int'(home_rsp_i.tracker) < int'(NumTrackers)) &&
      home_wait_i[local_index] && (tracker_domain_i[local_index] == home_rsp_i.domain) &&
      (write_i[local_index] == home_rsp_i.write) && !sem_i[local_index] &&
      (coh_i[local_index] == home_rsp_i.coh);
  assign local_data = local_hit && !home_rsp_i.write &&
      (!home_rsp_i.coh || (home_rsp_i.has_data && home_rsp_i.resp == LC_RESP_OKAY));

  // Semaphore answers from lc_sem, which has no ready
  index_t sem_index;
  logic   sem_hit;

  assign sem_index = index_t'(sem_rsp_i.tracker);
  assign sem_hit = sem_rsp_valid_i && (int'(sem_rsp_i.tracker) < int'(NumTrackers)) &&
      home_wait_i[sem_index] && sem_i[sem_index] &&
      (tracker_domain_i[sem_index] == sem_rsp_i.domain);

  logic rx_response;
  logic rx_is_write;
  logic rx_is_sem;
  index_t rx_index;
  logic rx_hit;
  logic rx_data;
  // Only the response code of the body is defined
  /* verilator lint_off UNUSEDSIGNAL */
  lc_rsp_body_t rx_body;
  lc_sem_rsp_body_t rx_sem_body;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rx_response = rx_valid_i &&
      ((rx_pkt_i.pkt.opcode == LC_OP_RD_RSP) || (rx_pkt_i.pkt.opcode == LC_OP_WR_RSP) ||
       (rx_pkt_i.pkt.opcode == LC_OP_SEM_RSP));
  assign rx_is_write = (rx_pkt_i.pkt.opcode == LC_OP_WR_RSP);
  assign rx_is_sem = (rx_pkt_i.pkt.opcode == LC_OP_SEM_RSP);
  assign rx_index = index_t'(rx_pkt_i.pkt.tracker);
  assign rx_body = lc_rsp_body_t'(rx_pkt_i.pkt.body);
  assign rx_sem_body = lc_sem_rsp_body_t'(rx_pkt_i.pkt.body);
  assign rx_hit = rx_response && !session_reset_i &&
      (int'(rx_pkt_i.pkt.tracker) < int'(NumTrackers)) && at_peer_i[rx_index] &&
      (tracker_domain_i[rx_index] == rx_pkt_i.domain) && !coh_i[rx_index] &&
      (rx_is_sem ? sem_i[rx_index] : (!sem_i[rx_index] && (write_i[rx_index] == rx_is_write)));
  assign rx_data = rx_hit && !rx_is_write && !rx_is_sem;

  // The late response to a request completed at a link-down timeout is
  // dropped, and only then may its tracker number be used again
  logic rx_late;

  assign rx_late = rx_response && !session_reset_i &&
      (int'(rx_pkt_i.pkt.tracker) < int'(NumTrackers)) && quarantine_i[rx_index] &&
      (tracker_domain_i[rx_index] == rx_pkt_i.domain) && !coh_i[rx_index] && !sem_i[rx_index] &&
      !rx_is_sem && (write_i[rx_index] == rx_is_write);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
    end else begin
      if (sem_hit) granted_q[sem_index] <= sem_rsp_i.granted;
      if (rx_hit && rx_is_sem) granted_q[rx_index] <= rx_sem_body.granted;
    end
  end

  // Grants to coherent requests, and the write-back and evict trackers the
  // home returns in grants and done packets
  logic rx_grant;
  logic rx_grant_hit;
  logic rx_grant_data;
  logic rx_carries_returns;
  logic rx_line;
  // The body's spare bits are not defined
  /* verilator lint_off UNUSEDSIGNAL */
  lc_grant_body_t grant_body;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ReturnedTrackers-1:0] returned_hit;
  index_t [ReturnedTrackers-1:0] returned_index;

  assign grant_body = lc_grant_body_t'(rx_pkt_i.pkt.body);
  assign rx_grant = rx_valid_i &&
      ((rx_pkt_i.pkt.opcode == LC_OP_COH_RSP) || (rx_pkt_i.pkt.opcode == LC_OP_COH_RSP_DAT));
  assign rx_carries_returns = rx_grant || (rx_valid_i && rx_pkt_i.pkt.opcode == LC_OP_COH_DONE);
  assign rx_grant_hit = rx_grant && !session_reset_i &&
      (int'(rx_pkt_i.pkt.tracker) < int'(NumTrackers)) && at_peer_i[rx_index] &&
      coh_i[rx_index] && (tracker_domain_i[rx_index] == rx_pkt_i.domain) &&
      !release_i[rx_index];
  assign rx_grant_data = rx_grant_hit && (rx_pkt_i.pkt.opcode == LC_OP_COH_RSP_DAT) &&
      (grant_body.resp == LC_RESP_OKAY);
  assign rx_line = rx_data || rx_grant_data;

  for (genvar r = 0; r < ReturnedTrackers; r++) begin : g_returned
    assign returned_index[r] = index_t'(grant_body.returned[r].tracker);
    assign returned_hit[r] = rx_carries_returns && !session_reset_i &&
        grant_body.returned[r].valid &&
        (int'(grant_body.returned[r].tracker) < int'(NumTrackers)) &&
        at_peer_i[returned_index[r]] && coh_i[returned_index[r]] &&
        (tracker_domain_i[returned_index[r]] == rx_pkt_i.domain) &&
        release_i[returned_index[r]];
  end

  // Inbound buffer write port: received lines first, then the held local
  // line, then a new local line
  logic hold_valid_q;
  index_t hold_index_q;
  line_data_t hold_data_q;
  logic hold_load;
  logic inbound_we;
  index_t inbound_waddr;
  line_data_t inbound_wdata;

  assign hold_load = local_data && (rx_line || hold_valid_q);

  always_comb begin
    inbound_we = 1'b0;
    inbound_waddr = '0;
    inbound_wdata = '0;
    if (rx_line) begin
      inbound_we = 1'b1;
      inbound_waddr = rx_index;
      inbound_wdata = rx_pkt_i.data;
    end else if (hold_valid_q) begin
      inbound_we = 1'b1;
      inbound_waddr = hold_index_q;
      inbound_wdata = hold_data_q;
    end else if (local_data) begin
      inbound_we = 1'b1;
      inbound_waddr = local_index;
      inbound_wdata = home_rsp_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_index_q <= '0;
    end else if (hold_load) begin
      hold_valid_q <= 1'b1;
      hold_index_q <= local_index;
    end else if (!rx_line) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_load) hold_data_q <= home_rsp_i.data;
  end

  // Outputs
  assign local_hit_o = local_hit;
  assign local_index_o = local_index;
  assign sem_hit_o = sem_hit;
  assign sem_index_o = sem_index;
  assign rx_index_o = rx_index;
  assign rx_hit_o = rx_hit;
  assign rx_late_o = rx_late;
  assign rx_body_o = rx_body;
  assign rx_grant_hit_o = rx_grant_hit;
  assign rx_grant_data_o = rx_grant_data;
  assign grant_body_o = grant_body;
  assign returned_hit_o = returned_hit;
  assign returned_index_o = returned_index;
  assign granted_o = granted_q;
  assign inbound_we_o = inbound_we;
  assign inbound_waddr_o = inbound_waddr;
  assign inbound_wdata_o = inbound_wdata;

`ifndef SYNTHESIS
  // The checks sample rst_ni synchronously to disable themselves
  // verilator lint_off SYNCASYNCNET

  a_home_rsp_rotation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_rsp_valid_i |-> time_i.run && time_i.turn_cycle == home_rsp_i.domain)
  else $error("lc_trk: local response outside its domain's rotation cycle");

  // Responses only for waiting trackers
  a_home_rsp_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) local_take |-> local_hit)
  else $error("lc_trk: local response for a tracker that is not waiting on the home");

  a_sem_rsp_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sem_rsp_valid_i |-> sem_hit)
  else $error("lc_trk: semaphore answer for a tracker that is not waiting on lc_sem");

  a_rx_rsp_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_response && !session_reset_i |-> rx_hit || rx_late)
  else $error("lc_trk: peer response for a tracker that is not waiting on the peer");

  a_grant_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_grant && !session_reset_i |-> rx_grant_hit)
  else $error("lc_trk: grant for a tracker that is not waiting on the peer");

  for (genvar r = 0; r < ReturnedTrackers; r++) begin : g_returned_check
    a_returned_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rx_carries_returns && !session_reset_i && grant_body.returned[r].valid |-> returned_hit[r])
    else $error("lc_trk: returned tracker number that no write-back or evict holds");
  end

  a_hold_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_line |-> !hold_valid_q)
  else $error("lc_trk: received line while a local line is still held");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
