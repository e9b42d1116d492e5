// Home response queues
//
// Each domain has four queues of finished operations: local and remote, reads
// and writes. An operation reserves its queue place when it starts, so a full
// queue holds back only its own domain's turns. In the cycle before a
// domain's rotation cycle we choose what the local and the remote channel will
// offer and read the line of at most one read from the line buffer, which has
// one read port. Remote queues are emptied when a new session starts.

module lc_home_rsp
  import lc_pkg::*;
  import lc_home_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type home_rsp_t = lc_home_rsp_t,
    parameter type tx_pkt_t = lc_tx_pkt_t,
    parameter int unsigned ReadDepth = 32,
    parameter int unsigned WriteDepth = 16,
    localparam int unsigned NumDomains = Cfg.num_domains
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     session_reset_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only run gates the offer here, the turn cycle is checked by assertions.
    input lc_time_t time_i,
    // verilator lint_on UNUSEDSIGNAL

    // Domain of the next cycle's rotation slot
    input logic    next_valid_i,
    input domain_t next_domain_i,

    // Reservations at the start of an operation, index 1 for remote
    input  logic                          read_start_i,
    input  domain_t                       read_start_domain_i,
    input  logic                          read_start_remote_i,
    input  logic                          write_start_i,
    input  domain_t                       write_start_domain_i,
    input  logic                          write_start_remote_i,
    output logic    [NumDomains-1:0][1:0] read_room_o,
    output logic    [NumDomains-1:0][1:0] write_room_o,

    // Finished operations
    input logic          read_done_valid_i,
    input domain_t       read_done_domain_i,
    input logic          read_done_remote_i,
    input lc_home_done_t read_done_i,
    input logic          write_done_valid_i,
    input domain_t       write_done_domain_i,
    input logic          write_done_remote_i,
    input lc_home_done_t write_done_i,

    // Line buffer
    output logic       fetch_o,
    output logic       fetch_remote_o,
    output tracker_t   fetch_tracker_o,
    input  line_data_t fetch_line_i,
    output logic       release_o,
    output logic       release_remote_o,
    output tracker_t   release_tracker_o,

    // Local responses to lc_trk
    output logic                       rsp_valid_o,
    output home_rsp_t                  rsp_o,
    input  logic      [MaxDomains-1:0] rsp_ready_i,

    // Remote responses to the transmit queues
    output logic                     tx_valid_o,
    output tx_pkt_t                  tx_pkt_o,
    input  logic    [MaxDomains-1:0] tx_ready_i
);

  localparam int unsigned ReadCountWidth = $clog2(ReadDepth + 1);
  localparam int unsigned WriteCountWidth = $clog2(WriteDepth + 1);
  localparam int unsigned Local = 0;
  localparam int unsigned Remote = 1;

  // Cluster state of a local coherent response, I with an error
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lc_mesi_e state_of(input lc_home_done_t item);
    /* verilator lint_on UNUSEDSIGNAL */
    if (item.resp != LC_RESP_OKAY) return LC_MESI_I;
    if (item.modified) return LC_MESI_M;
    unique case (item.grant)
      LC_GRANT_S: return LC_MESI_S;
      LC_GRANT_E, LC_GRANT_UNIQUE: return LC_MESI_E;
      default: return LC_MESI_I;
    endcase
  endfunction

  // Queue state
  logic [NumDomains-1:0][1:0] read_push;
  logic [NumDomains-1:0][1:0] read_pop;
  logic [NumDomains-1:0][1:0] read_empty;
  lc_home_done_t [NumDomains-1:0][1:0] read_head;
  logic [NumDomains-1:0][1:0] write_push;
  logic [NumDomains-1:0][1:0] write_pop;
  logic [NumDomains-1:0][1:0] write_empty;
  lc_home_done_t [NumDomains-1:0][1:0] write_head;
  logic [NumDomains-1:0][1:0][ReadCountWidth-1:0] read_reserved_q;
  logic [NumDomains-1:0][1:0][WriteCountWidth-1:0] write_reserved_q;

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    for (genvar s = 0; s < 2; s++) begin : g_source
      logic flush;
      logic unused_read_full;
      logic unused_write_full;

      assign flush = session_reset_i && (s == Remote);
      assign read_push[d][s] = read_done_valid_i && (read_done_domain_i == domain_t'(d)) &&
          (read_done_remote_i == 1'(s));
      assign write_push[d][s] = write_done_valid_i && (write_done_domain_i == domain_t'(d)) &&
          (write_done_remote_i == 1'(s));

      lc_home_fifo #(
          .Width($bits(lc_home_done_t)),
          .Depth(ReadDepth)
      ) u_read_queue (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (flush),
          .push_i     (read_push[d][s]),
          .push_data_i(read_done_i),
          .pop_i      (read_pop[d][s]),
          .head_o     (read_head[d][s]),
          .empty_o    (read_empty[d][s]),
          .full_o     (unused_read_full)
      );

      lc_home_fifo #(
          .Width($bits(lc_home_done_t)),
          .Depth(WriteDepth)
      ) u_write_queue (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (flush),
          .push_i     (write_push[d][s]),
          .push_data_i(write_done_i),
          .pop_i      (write_pop[d][s]),
          .head_o     (write_head[d][s]),
          .empty_o    (write_empty[d][s]),
          .full_o     (unused_write_full)
      );

      // Reserved places, queued or still in memory
      logic read_reserve;
      logic write_reserve;
      assign read_reserve = read_start_i && (read_start_domain_i == domain_t'(d)) &&
          (read_start_remote_i == 1'(s));
      assign write_reserve = write_start_i && (write_start_domain_i == domain_t'(d)) &&
          (write_start_remote_i == 1'(s));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_reserved_q[d][s]  <= '0;
          write_reserved_q[d][s] <= '0;
        end else if (flush) begin
          read_reserved_q[d][s]  <= '0;
          write_reserved_q[d][s] <= '0;
        end else begin
          read_reserved_q[d][s] <= read_reserved_q[d][s] + ReadCountWidth'(read_reserve) -
              ReadCountWidth'(read_pop[d][s]);
          write_reserved_q[d][s] <= write_reserved_q[d][s] + WriteCountWidth'(write_reserve) -
              WriteCountWidth'(write_pop[d][s]);
        end
      end

      assign read_room_o[d][s]  = (read_reserved_q[d][s] != ReadCountWidth'(ReadDepth));
      assign write_room_o[d][s] = (write_reserved_q[d][s] != WriteCountWidth'(WriteDepth));

    end
  end

  // Choice for the next rotation cycle
  logic [NumDomains-1:0] local_prefer_write_q;
  logic [NumDomains-1:0] remote_prefer_write_q;
  logic [NumDomains-1:0] fetch_prefer_remote_q;

  logic next_ok;
  logic local_read_ready;
  logic local_write_ready;
  logic remote_read_ready;
  logic remote_write_ready;
  logic local_wants_read;
  logic remote_wants_read;
  logic read_conflict;
  logic local_takes_read;
  logic remote_takes_read;
  logic local_offer;
  logic local_offer_write;
  logic remote_offer;
  logic remote_offer_write;
  logic [DomainWidth-1:0] next_index;

  assign next_index = next_domain_i;
  assign next_ok = next_valid_i && ({1'b0, next_domain_i} < (DomainWidth + 1)'(NumDomains));
  assign local_read_ready = next_ok && !read_empty[next_index][Local];
  assign local_write_ready = next_ok && !write_empty[next_index][Local];
  assign remote_read_ready = next_ok && !read_empty[next_index][Remote] && !session_reset_i;
  assign remote_write_ready = next_ok && !write_empty[next_index][Remote] && !session_reset_i;

  assign local_wants_read = local_read_ready &&
      (!local_write_ready || !local_prefer_write_q[next_index]);
  assign remote_wants_read = remote_read_ready &&
      (!remote_write_ready || !remote_prefer_write_q[next_index]);
  assign read_conflict = local_wants_read && remote_wants_read;
  assign local_takes_read = local_wants_read &&
      (!remote_wants_read || !fetch_prefer_remote_q[next_index]);
  assign remote_takes_read = remote_wants_read && !local_takes_read;

  assign local_offer = local_takes_read || local_write_ready;
  assign local_offer_write = !local_takes_read;
  assign remote_offer = remote_takes_read || remote_write_ready;
  assign remote_offer_write = !remote_takes_read;

  assign fetch_o = local_takes_read || remote_takes_read;
  assign fetch_remote_o = remote_takes_read;
  assign fetch_tracker_o = remote_takes_read ? read_head[next_index][Remote].tracker :
                                               read_head[next_index][Local].tracker;

  // Offer registers
  domain_t offer_domain_q;
  logic offer_local_q;
  logic offer_local_write_q;
  lc_home_done_t offer_local_item_q;
  logic offer_remote_q;
  logic offer_remote_write_q;
  lc_home_done_t offer_remote_item_q;
  logic offer_conflict_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_domain_q       <= '0;
      offer_local_q        <= 1'b0;
      offer_local_write_q  <= 1'b0;
      offer_local_item_q   <= '0;
      offer_remote_q       <= 1'b0;
      offer_remote_write_q <= 1'b0;
      offer_remote_item_q  <= '0;
      offer_conflict_q     <= 1'b0;
    end else begin
      offer_domain_q <= next_domain_i;
      offer_local_q <= local_offer;
      offer_local_write_q <= local_offer_write;
      offer_local_item_q   <= local_offer_write ? write_head[next_index][Local] :
                                                  read_head[next_index][Local];
      offer_remote_q <= remote_offer;
      offer_remote_write_q <= remote_offer_write;
      offer_remote_item_q  <= remote_offer_write ? write_head[next_index][Remote] :
                                                   read_head[next_index][Remote];
      offer_conflict_q <= read_conflict;
    end
  end

  // Rotation cycle
  logic local_valid;
  logic remote_valid;
  logic local_taken;
  logic remote_taken;
  line_data_t local_line;
  line_data_t remote_line;

  assign local_valid = offer_local_q && time_i.run;
  assign remote_valid = offer_remote_q && time_i.run && !session_reset_i;
  assign local_taken = local_valid && rsp_ready_i[offer_domain_q];
  assign remote_taken = remote_valid && tx_ready_i[offer_domain_q];

  // Zero data unless the read was answered OKAY
  assign local_line = (!offer_local_write_q && (offer_local_item_q.resp == LC_RESP_OKAY)) ?
      fetch_line_i : '0;
  assign remote_line = (!offer_remote_write_q && (offer_remote_item_q.resp == LC_RESP_OKAY)) ?
      fetch_line_i : '0;

  assign rsp_valid_o = local_valid;
  always_comb begin
    rsp_o         = '0;
    rsp_o.domain  = offer_domain_q;
    rsp_o.tracker = offer_local_item_q.tracker;
    rsp_o.write   = offer_local_write_q;
    rsp_o.resp    = offer_local_item_q.resp;
    rsp_o.data    = local_line;
    if (offer_local_item_q.coh && !offer_local_write_q) begin
      rsp_o.coh      = 1'b1;
      rsp_o.state    = state_of(offer_local_item_q);
      rsp_o.has_data = offer_local_item_q.has_data;
    end
  end

  lc_rsp_body_t remote_body;
  lc_grant_body_t grant_body;
  logic remote_coh;

  assign remote_coh = offer_remote_item_q.coh && !offer_remote_write_q;

  // A peer grant has no modified state, its dirty data is written to memory
  logic unused_modified;
  assign unused_modified = offer_remote_item_q.modified;

  always_comb begin
    remote_body = '0;
    remote_body.resp = offer_remote_item_q.resp;
    grant_body = '0;
    grant_body.resp = offer_remote_item_q.resp;
    grant_body.grant = (offer_remote_item_q.resp == LC_RESP_OKAY) ? offer_remote_item_q.grant :
        LC_GRANT_NONE;
  end

  // An error has the size of the grant the allowed request would get
  assign tx_valid_o = remote_valid;
  always_comb begin
    tx_pkt_o             = '0;
    tx_pkt_o.domain      = offer_domain_q;
    tx_pkt_o.pkt.opcode  = offer_remote_write_q ? LC_OP_WR_RSP : LC_OP_RD_RSP;
    tx_pkt_o.pkt.tracker = offer_remote_item_q.tracker;
    tx_pkt_o.pkt.body    = remote_body;
    tx_pkt_o.has_data    = !offer_remote_write_q;
    tx_pkt_o.data        = remote_line;
    if (remote_coh) begin
      tx_pkt_o.pkt.opcode = offer_remote_item_q.has_data ? LC_OP_COH_RSP_DAT : LC_OP_COH_RSP;
      tx_pkt_o.pkt.body   = grant_body;
      tx_pkt_o.has_data   = offer_remote_item_q.has_data;
      if (!offer_remote_item_q.has_data) tx_pkt_o.data = '0;
    end
  end

  // Pops and line buffer release
  always_comb begin
    read_pop  = '0;
    write_pop = '0;
    if (local_taken) begin
      if (offer_local_write_q) write_pop[offer_domain_q][Local] = 1'b1;
      else read_pop[offer_domain_q][Local] = 1'b1;
    end
    if (remote_taken) begin
      if (offer_remote_write_q) write_pop[offer_domain_q][Remote] = 1'b1;
      else read_pop[offer_domain_q][Remote] = 1'b1;
    end
  end

  assign release_o = (local_taken && !offer_local_write_q) ||
      (remote_taken && !offer_remote_write_q);
  assign release_remote_o = remote_taken && !offer_remote_write_q;
  assign release_tracker_o = release_remote_o ? offer_remote_item_q.tracker :
                                                offer_local_item_q.tracker;

  // Round-robin within the domain, advanced by every offer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_prefer_write_q  <= '0;
      remote_prefer_write_q <= '0;
      fetch_prefer_remote_q <= '0;
    end else begin
      if (local_valid) local_prefer_write_q[offer_domain_q] <= !offer_local_write_q;
      if (remote_valid) remote_prefer_write_q[offer_domain_q] <= !offer_remote_write_q;
      if ((local_valid || remote_valid) && offer_conflict_q) begin
        fetch_prefer_remote_q[offer_domain_q] <= offer_remote_write_q;
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the reset, which is only an assertion input
  a_rotation_local :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o |-> time_i.run && (time_i.turn_cycle == TurnCycleWidth'(offer_domain_q)))
  else $error("lc_home_rsp: local response outside its rotation cycle");

  a_rotation_remote :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_o |-> time_i.run && (time_i.turn_cycle == TurnCycleWidth'(offer_domain_q)))
  else $error("lc_home_rsp: remote response outside its rotation cycle");

  a_one_line_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rsp_valid_o && !offer_local_write_q && tx_valid_o && !offer_remote_write_q))
  else $error("lc_home_rsp: two read responses share the line buffer port");

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain_check
    for (genvar s = 0; s < 2; s++) begin : g_source_check
      a_read_reserved :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          read_push[d][s] && !(session_reset_i && (s == Remote)) |-> read_reserved_q[d][s] != '0)
      else $error("lc_home_rsp: read response without a reserved place");

      a_write_reserved :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          write_push[d][s] && !(session_reset_i && (s == Remote)) |-> write_reserved_q[d][s] != '0)
      else $error("lc_home_rsp: write response without a reserved place");

      a_no_push_on_flush :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          session_reset_i && (s == Remote) |-> !read_push[d][s] && !write_push[d][s])
      else $error("lc_home_rsp: old-session response pushed during the flush");
    end
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
