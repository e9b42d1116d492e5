// Two copies of lc_trk, their port, home and peer, and the checks

// Domain and tracker fields keep their full widths, while the harness arrays
// are sized for the small configuration, and some signals serve only the
// proofs or only the simulation
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

module lc_ni_trk
  import lc_pkg::*;
  import lc_fv_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input lc_time_t   time_i,
    input lc_time_t   rx_time_i,
    input lc_tables_t tables_i,
    input logic       link_up_i,
    input logic       session_reset_i,
    input logic       session_timeout_i,

    input lc_fv_trk_raw_t raw_shared_i,
    input lc_fv_trk_raw_t raw_a_i,
    input lc_fv_trk_raw_t raw_b_i
);

  localparam int unsigned Copies = 2;
  localparam int unsigned D = FvDomains;
  localparam int unsigned T = FvTrackers;
  // Answers are kept per serial modulo Window, more than the reads or bursts
  // a domain's trackers can hold open
  localparam int unsigned Window = 4;

  typedef logic [1:0] window_t;

  // Longest wait between two response selections of one domain
  function automatic int unsigned select_gap(input int unsigned domain);
    int unsigned gap;
    int unsigned last;
    bit seen;
    gap  = 0;
    last = 0;
    seen = 0;
    for (int c = 0; c < 2 * FvFrame; c++) begin
      for (int t = 0; t < FvTurns; t++) begin
        if (FvTurnOwner[t] == domain[0] && c == ((t + FvTurns - 1) % FvTurns) * 4 + 2 +
            (c / FvFrame) * FvFrame) begin
          if (seen && c - last > gap) gap = c - last;
          last = c;
          seen = 1;
        end
      end
    end
    return gap;
  endfunction

  // Unit ports of both copies
  logic [Copies-1:0] req_valid;
  lc_line_req_t [Copies-1:0] req;
  logic [Copies-1:0][MaxDomains-1:0] req_ready;
  logic [Copies-1:0] rd_valid;
  lc_line_rsp_t [Copies-1:0] rd_rsp;
  logic [Copies-1:0] wr_valid;
  lc_line_rsp_t [Copies-1:0] wr_rsp;
  logic [Copies-1:0] home_req_valid;
  lc_home_req_t [Copies-1:0] home_req;
  logic [Copies-1:0][MaxDomains-1:0] home_req_ready;
  logic [Copies-1:0] home_rsp_valid;
  lc_home_rsp_t [Copies-1:0] home_rsp;
  logic [Copies-1:0][MaxDomains-1:0] home_rsp_ready;
  logic [Copies-1:0] tx_valid;
  lc_tx_pkt_t [Copies-1:0] tx_pkt;
  logic [Copies-1:0][MaxDomains-1:0] tx_ready;
  logic [Copies-1:0] rx_valid;
  lc_rx_pkt_t [Copies-1:0] rx_pkt;

  // Environment state per copy: request serials and what each tracker
  // has outstanding at the home and at the peer
  serial_t [Copies-1:0][D-1:0] rd_serial_q;
  serial_t [Copies-1:0][D-1:0] wr_serial_q;
  logic [Copies-1:0][T-1:0] local_out_q;
  logic [Copies-1:0][T-1:0] local_write_q;
  serial_t [Copies-1:0][T-1:0] local_serial_q;
  logic [Copies-1:0][T-1:0] peer_sent_q;
  logic [Copies-1:0][T-1:0] peer_live_q;
  logic [Copies-1:0][T-1:0] peer_write_q;
  serial_t [Copies-1:0][T-1:0] peer_serial_q;
  logic [Copies-1:0] data_slot_q;

  logic rot_ok;
  domain_t rot;
  logic session_event;
  domain_t rx_domain;
  logic [2:0] rx_index;
  logic [SlotIndexWidth-1:0] rx_slot;

  assign rot = domain_t'(time_i.turn_cycle);
  assign rot_ok = time_i.run && time_i.turn_cycle < TurnCycleWidth'(D);
  assign session_event = session_reset_i;

  // Receive position: packet i of slot s is delivered at (s + 1, i + 1)
  always_comb begin
    if (rx_time_i.beat == '0) begin
      rx_slot = (rx_time_i.slot >= 2) ? rx_time_i.slot - 2 : rx_time_i.slot + SlotIndexWidth'(FvSlots - 2);
      rx_index = 3'd4;
    end else begin
      rx_slot  = (rx_time_i.slot >= 1) ? rx_time_i.slot - 1 : SlotIndexWidth'(FvSlots - 1);
      rx_index = rx_time_i.beat - 1'b1;
    end
  end

  assign rx_domain = tables_i.slot_owner[rx_slot];

  function automatic lc_fv_trk_raw_t raw_of(input int unsigned copy, input int unsigned domain);
    if (domain == 0) return raw_shared_i;
    return (copy == 0) ? raw_a_i : raw_b_i;
  endfunction

  function automatic lc_resp_e port_err(input logic [1:0] pick);
    case (pick)
      2'd2: return LC_RESP_SLVERR;
      2'd3: return LC_RESP_DECERR;
      default: return LC_RESP_OKAY;
    endcase
  endfunction

  function automatic line_mask_t partial_mask(input serial_t serial);
    return {(LineBytes - 2 * SerialWidth)'(0), ~serial, serial};
  endfunction

  // Offers of every copy and domain. Domain 0 offers of both copies come
  // from copy A's environment, so they are identical by construction.
  logic [Copies-1:0][D-1:0] req_offer_valid;
  lc_line_req_t [Copies-1:0][D-1:0] req_offer;
  logic [Copies-1:0][D-1:0] home_offer_valid;
  lc_home_rsp_t [Copies-1:0][D-1:0] home_offer;
  logic [Copies-1:0][D-1:0] rx_offer_valid;
  lc_rx_pkt_t [Copies-1:0][D-1:0] rx_offer;

  for (genvar c = 0; c < Copies; c++) begin : g_offer
    for (genvar d = 0; d < D; d++) begin : g_domain
      lc_fv_trk_raw_t raw;
      logic free;
      serial_t serial;
      tracker_t home_pick;
      tracker_t rx_pick;

      assign raw = raw_of(c, d);
      assign free = (c == 1) && (d != 0);
      assign serial = raw.req_write ? wr_serial_q[c][d] : rd_serial_q[c][d];
      assign home_pick = tracker_t'(raw.home_rsp_pick);
      assign rx_pick = tracker_t'(raw.rx_pick);

      // Line requests of the port
      assign req_offer_valid[c][d] = raw.req_valid;
      always_comb begin
        req_offer[c][d] = '0;
        req_offer[c][d].domain = domain_t'(d);
        req_offer[c][d].write = raw.req_write;
        req_offer[c][d].axi_id = AxiIdWidth'(serial);
        req_offer[c][d].line = {(LineOffsetWidth - SerialWidth - 1)'(0), raw.req_write, serial};
        req_offer[c][d].pid = serial;
        req_offer[c][d].prot = serial[2:0];
        req_offer[c][d].remote = raw.req_remote;
        req_offer[c][d].err = port_err(raw.req_err);
        req_offer[c][d].burst_last = raw.req_last;
        req_offer[c][d].beats = 3'(serial[1:0]) + 3'd1;
        for (int i = 0; i < LineBeats; i++) req_offer[c][d].lane[i] = serial[1:0] + 2'(i);
        if (raw.req_write) begin
          if (free) begin
            req_offer[c][d].mask = raw.req_partial ? {4{raw.free}} : '1;
            req_offer[c][d].data = lc_fv_free_line(raw.free);
          end else begin
            req_offer[c][d].mask = raw.req_partial ? partial_mask(serial) : '1;
            req_offer[c][d].data = lc_fv_line(1'b0, serial);
          end
        end
      end

      // Local responses of the home, only for requests it holds
      assign home_offer_valid[c][d] = raw.home_rsp_valid && home_pick < tracker_t'(T) &&
          local_out_q[c][home_pick] && lc_fv_tracker_owner(
          home_pick
      ) == domain_t'(d);
      always_comb begin
        home_offer[c][d] = '0;
        home_offer[c][d].domain = domain_t'(d);
        home_offer[c][d].tracker = home_pick;
        home_offer[c][d].write = local_write_q[c][home_pick];
        home_offer[c][d].resp = raw.home_rsp_err ? LC_RESP_SLVERR : LC_RESP_OKAY;
        if (!local_write_q[c][home_pick] && !raw.home_rsp_err) begin
          home_offer[c][d].data = free ? lc_fv_free_line(raw.free) :
              lc_fv_line(1'b0, local_serial_q[c][home_pick]);
        end
      end

      // Peer responses, a line only as packet 0 of a data slot
      assign rx_offer_valid[c][d] = link_up_i && raw.rx_valid && rx_pick < tracker_t'(T) &&
          peer_live_q[c][rx_pick] && lc_fv_tracker_owner(
          rx_pick
      ) == domain_t'(d) &&
          (peer_write_q[c][rx_pick] ? !(data_slot_q[c] && rx_index != '0) : rx_index == '0);
      always_comb begin
        rx_offer[c][d] = '0;
        rx_offer[c][d].domain = domain_t'(d);
        rx_offer[c][d].pkt.opcode = peer_write_q[c][rx_pick] ? LC_OP_WR_RSP : LC_OP_RD_RSP;
        rx_offer[c][d].pkt.tracker = rx_pick;
        rx_offer[c][d].pkt.body[71:70] = raw.rx_err ? LC_RESP_SLVERR : LC_RESP_OKAY;
        if (!peer_write_q[c][rx_pick] && !raw.rx_err) begin
          rx_offer[c][d].data = free ? lc_fv_free_line(raw.free) :
              lc_fv_line(1'b1, peer_serial_q[c][rx_pick]);
        end
      end
    end
  end

  for (genvar c = 0; c < Copies; c++) begin : g_copy
    logic req_xfer;
    logic home_req_xfer;
    logic home_rsp_xfer;
    logic tx_xfer;
    lc_req_body_t tx_body;
    lc_mask_body_t tx_mask_body;

    always_comb begin
      req_valid[c] = 1'b0;
      req[c] = '0;
      home_rsp_valid[c] = 1'b0;
      home_rsp[c] = '0;
      if (rot_ok) begin
        if (rot == '0) begin
          req_valid[c] = req_offer_valid[0][0];
          req[c] = req_offer[0][0];
          home_rsp_valid[c] = home_offer_valid[0][0];
          home_rsp[c] = home_offer[0][0];
        end else begin
          req_valid[c] = req_offer_valid[c][rot];
          req[c] = req_offer[c][rot];
          home_rsp_valid[c] = home_offer_valid[c][rot];
          home_rsp[c] = home_offer[c][rot];
        end
      end
      if (rx_domain == '0) begin
        rx_valid[c] = rx_offer_valid[0][0];
        rx_pkt[c]   = rx_offer[0][0];
      end else begin
        rx_valid[c] = rx_offer_valid[c][rx_domain];
        rx_pkt[c]   = rx_offer[c][rx_domain];
      end
    end

    always_comb begin
      home_req_ready[c] = '0;
      tx_ready[c] = '0;
      for (int d = 0; d < D; d++) begin
        home_req_ready[c][d] = raw_of(c, d).home_ready;
        tx_ready[c][d] = raw_of(c, d).tx_ready;
      end
    end

    // Environment bookkeeping
    assign req_xfer = req_valid[c] && req_ready[c][req[c].domain];
    assign home_req_xfer = home_req_valid[c] && home_req_ready[c][home_req[c].domain];
    assign home_rsp_xfer = home_rsp_valid[c] && home_rsp_ready[c][home_rsp[c].domain];
    assign tx_xfer = tx_valid[c] && tx_ready[c][tx_pkt[c].domain];
    assign tx_body = lc_req_body_t'(tx_pkt[c].pkt.body);
    assign tx_mask_body = lc_mask_body_t'(tx_pkt[c].pkt.body);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_serial_q[c] <= '0;
        wr_serial_q[c] <= '0;
        local_out_q[c] <= '0;
        local_write_q[c] <= '0;
        local_serial_q[c] <= '0;
        peer_sent_q[c] <= '0;
        peer_live_q[c] <= '0;
        peer_write_q[c] <= '0;
        peer_serial_q[c] <= '0;
        data_slot_q[c] <= 1'b0;
      end else begin
        if (req_xfer && !req[c].write) begin
          rd_serial_q[c][req[c].domain] <= rd_serial_q[c][req[c].domain] + 1'b1;
        end
        if (req_xfer && req[c].write && req[c].burst_last) begin
          wr_serial_q[c][req[c].domain] <= wr_serial_q[c][req[c].domain] + 1'b1;
        end
        if (home_req_xfer) begin
          local_out_q[c][home_req[c].tracker] <= 1'b1;
          local_write_q[c][home_req[c].tracker] <= home_req[c].write;
          local_serial_q[c][home_req[c].tracker] <= home_req[c].line[SerialWidth-1:0];
        end
        if (home_rsp_xfer) local_out_q[c][home_rsp[c].tracker] <= 1'b0;
        if (tx_xfer) begin
          peer_sent_q[c][tx_pkt[c].pkt.tracker]  <= 1'b1;
          peer_write_q[c][tx_pkt[c].pkt.tracker] <= tx_pkt[c].pkt.opcode != LC_OP_RD;
          if (tx_pkt[c].pkt.opcode == LC_OP_WMASK) begin
            peer_serial_q[c][tx_pkt[c].pkt.tracker] <= tx_mask_body.mask[SerialWidth-1:0];
          end else begin
            peer_live_q[c][tx_pkt[c].pkt.tracker]   <= 1'b1;
            peer_serial_q[c][tx_pkt[c].pkt.tracker] <= tx_body.line[SerialWidth-1:0];
          end
        end
        if (rx_valid[c]) begin
          peer_sent_q[c][rx_pkt[c].pkt.tracker] <= 1'b0;
          peer_live_q[c][rx_pkt[c].pkt.tracker] <= 1'b0;
        end
        // A link-down timeout keeps the session, so the peer still answers
        // every request, late
        if (session_reset_i) begin
          peer_sent_q[c] <= '0;
          peer_live_q[c] <= '0;
        end
        if (rx_index == '0) data_slot_q[c] <= rx_valid[c] && rx_pkt[c].pkt.opcode == LC_OP_RD_RSP;
      end
    end

    lc_trk #(
        .Cfg(FvCfg)
    ) u_trk (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .time_i           (time_i),
        .tables_i         (tables_i),
        .link_up_i        (link_up_i),
        .session_reset_i  (session_reset_i),
        .session_timeout_i(session_timeout_i),
        .peer_fresh_i     (1'b0),
        .req_valid_i      (req_valid[c]),
        .req_i            (req[c]),
        .req_ready_o      (req_ready[c]),
        .req_spare_o      (),
        .coh_req_valid_i  (1'b0),
        .coh_req_i        ('0),
        .coh_rsp_valid_o  (),
        .coh_rsp_o        (),
        .coh_rsp_ready_i  ('0),
        .coh_delivered_i  (1'b0),
        .coh_delivered_valid_o(),
        .coh_delivered_domain_o(),
        .coh_delivered_tracker_o(),
        .rd_rsp_valid_o   (rd_valid[c]),
        .rd_rsp_o         (rd_rsp[c]),
        .rd_rsp_room_i    (1'b1),
        .wr_rsp_valid_o   (wr_valid[c]),
        .wr_rsp_o         (wr_rsp[c]),
        .wr_rsp_room_i    (1'b1),
        .home_req_valid_o (home_req_valid[c]),
        .home_req_o       (home_req[c]),
        .home_req_ready_i (home_req_ready[c]),
        .home_rsp_valid_i (home_rsp_valid[c]),
        .home_rsp_i       (home_rsp[c]),
        .home_rsp_ready_o (home_rsp_ready[c]),
        .sem_req_valid_o  (),
        .sem_req_o        (),
        .sem_rsp_valid_i  (1'b0),
        .sem_rsp_i        ('0),
        .tx_valid_o       (tx_valid[c]),
        .tx_pkt_o         (tx_pkt[c]),
        .tx_ready_i       (tx_ready[c]),
        .rx_valid_i       (rx_valid[c]),
        .rx_pkt_i         (rx_pkt[c]),
        .coh_recovery_i   ('0),
        .rply_store_valid_i(1'b0),
        .rply_store_domain_i('0),
        .rply_store_seq_i('0),
        .rply_store_beat_i('0),
        .rply_store_data_i('0),
        .rply_oldest_seq_i('0),
        .rply_next_seq_i('0)
    );
  end

  // Noninterference: everything domain 0 can observe, compared between copies
  logic [Copies-1:0] rd0;
  logic [Copies-1:0] wr0;
  logic [Copies-1:0] home0;
  logic [Copies-1:0] tx0;
  logic ni_ready;
  logic ni_rd;
  logic ni_wr;
  logic ni_home;
  logic ni_tx;

  for (genvar c = 0; c < Copies; c++) begin : g_domain0
    assign rd0[c]   = rd_valid[c] && rd_rsp[c].domain == '0;
    assign wr0[c]   = wr_valid[c] && wr_rsp[c].domain == '0;
    assign home0[c] = home_req_valid[c] && home_req[c].domain == '0;
    assign tx0[c]   = tx_valid[c] && tx_pkt[c].domain == '0;
  end

  assign ni_ready = req_ready[0][0] == req_ready[1][0] &&
      home_rsp_ready[0][0] == home_rsp_ready[1][0];
  assign ni_rd = rd0[0] == rd0[1] && (!rd0[0] || rd_rsp[0] == rd_rsp[1]);
  assign ni_wr = wr0[0] == wr0[1] && (!wr0[0] || wr_rsp[0] == wr_rsp[1]);
  assign ni_home = home0[0] == home0[1] && (!home0[0] || home_req[0] == home_req[1]);
  assign ni_tx = tx0[0] == tx0[1] && (!tx0[0] || tx_pkt[0] == tx_pkt[1]);

  // Copy A checks: one request per tracker, order, completeness and progress
  logic home_send;
  logic tx_send;
  tracker_t home_tracker;
  tracker_t tx_tracker;
  domain_t tx_domain;
  lc_opcode_e tx_op;
  logic [D-1:0] wmask_open_q;
  tracker_t [D-1:0] wmask_tracker_q;
  logic [T-1:0] quarantine_q;
  logic chk_home_one;
  logic chk_tx_one;
  logic chk_tx_pair;

  assign home_send = home_req_valid[0] && home_req_ready[0][home_req[0].domain];
  assign tx_send = tx_valid[0] && tx_ready[0][tx_pkt[0].domain];
  assign home_tracker = home_req[0].tracker;
  assign tx_tracker = tx_pkt[0].pkt.tracker;
  assign tx_domain = tx_pkt[0].domain;
  assign tx_op = tx_pkt[0].pkt.opcode;

  assign chk_home_one = home_tracker < tracker_t'(T) && lc_fv_tracker_owner(
      home_tracker
  ) == home_req[0].domain && !local_out_q[0][home_tracker] && !peer_sent_q[0][home_tracker] &&
      !quarantine_q[home_tracker] &&
      (home_req[0].write || (home_req[0].mask == '0 && home_req[0].data == '0));
  assign chk_tx_one = tx_tracker < tracker_t'(T) && lc_fv_tracker_owner(
      tx_tracker
  ) == tx_domain && !local_out_q[0][tx_tracker] &&
      (wmask_open_q[tx_domain] || !quarantine_q[tx_tracker]) &&
      (tx_op == LC_OP_RD || tx_op == LC_OP_WR || tx_op == LC_OP_WMASK) && tx_pkt[0].has_data ==
      (tx_op == LC_OP_WR) && (wmask_open_q[tx_domain] ? 1'b1 : !peer_sent_q[0][tx_tracker]);
  assign chk_tx_pair = !wmask_open_q[tx_domain] ||
      (tx_op == LC_OP_WR && tx_tracker == wmask_tracker_q[tx_domain]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wmask_open_q <= '0;
      wmask_tracker_q <= '0;
      quarantine_q <= '0;
    end else begin
      if (tx_send) begin
        wmask_open_q[tx_domain] <= tx_op == LC_OP_WMASK;
        wmask_tracker_q[tx_domain] <= tx_tracker;
      end
      if (session_reset_i) wmask_open_q <= '0;
      if (session_timeout_i) quarantine_q <= quarantine_q | peer_sent_q[0];
      if (rx_valid[0]) quarantine_q[rx_pkt[0].pkt.tracker] <= 1'b0;
      if (session_reset_i) quarantine_q <= '0;
    end
  end

  // Answers: every line gets exactly one, from the port's error, the home,
  // the peer or a session event
  serial_t [D-1:0] rd_expect_q;
  serial_t [D-1:0] wr_expect_q;
  logic [D-1:0][Window-1:0] rd_answered_q;
  lc_resp_e [D-1:0][Window-1:0] rd_resp_q;
  logic [D-1:0][Window-1:0] rd_remote_q;
  logic [D-1:0][Window-1:0] rd_last_q;
  logic [D-1:0][Window-1:0][2:0] wr_lines_q;
  lc_resp_e [D-1:0][Window-1:0] wr_worst_q;
  logic [D-1:0] burst_open_q;
  logic rx_answer;
  lc_resp_e rx_resp;

  // The late response to a request completed at a link-down timeout answers nothing
  assign rx_answer = rx_valid[0] && !session_event && !quarantine_q[rx_pkt[0].pkt.tracker];
  assign rx_resp   = lc_resp_e'(rx_pkt[0].pkt.body[71:70]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_expect_q <= '0;
      wr_expect_q <= '0;
      rd_answered_q <= '0;
      rd_resp_q <= '0;
      rd_remote_q <= '0;
      rd_last_q <= '0;
      wr_lines_q <= '0;
      wr_worst_q <= '0;
      burst_open_q <= '0;
    end else begin
      automatic logic [D-1:0][Window-1:0][2:0] lines = wr_lines_q;
      automatic lc_resp_e [D-1:0][Window-1:0] worst = wr_worst_q;
      automatic domain_t rd = req[0].domain;
      automatic window_t k = window_t'(req[0].axi_id);

      // New lines
      if (req_valid[0] && req_ready[0][rd]) begin
        if (!req[0].write) begin
          rd_last_q[rd][k] <= req[0].burst_last;
          rd_answered_q[rd][k] <= req[0].err != LC_RESP_OKAY;
          rd_resp_q[rd][k] <= req[0].err;
          rd_remote_q[rd][k] <= 1'b0;
        end else begin
          if (!burst_open_q[rd]) begin
            lines[rd][k] = '0;
            worst[rd][k] = LC_RESP_OKAY;
          end
          if (req[0].err == LC_RESP_OKAY) lines[rd][k] = lines[rd][k] + 1'b1;
          worst[rd][k] = lc_fv_worst(worst[rd][k], req[0].err);
          burst_open_q[rd] <= !req[0].burst_last;
        end
      end

      // Home answers
      if (home_rsp_valid[0] && home_rsp_ready[0][home_rsp[0].domain]) begin
        automatic domain_t hd = home_rsp[0].domain;
        automatic window_t hk = window_t'(local_serial_q[0][home_rsp[0].tracker]);
        if (!home_rsp[0].write) begin
          rd_answered_q[hd][hk] <= 1'b1;
          rd_resp_q[hd][hk] <= home_rsp[0].resp;
          rd_remote_q[hd][hk] <= 1'b0;
        end else begin
          lines[hd][hk] = lines[hd][hk] - 1'b1;
          worst[hd][hk] = lc_fv_worst(worst[hd][hk], home_rsp[0].resp);
        end
      end

      // Peer answers
      if (rx_answer) begin
        automatic domain_t pd = rx_pkt[0].domain;
        automatic window_t pk = window_t'(peer_serial_q[0][rx_pkt[0].pkt.tracker]);
        if (!peer_write_q[0][rx_pkt[0].pkt.tracker]) begin
          rd_answered_q[pd][pk] <= 1'b1;
          rd_resp_q[pd][pk] <= rx_resp;
          rd_remote_q[pd][pk] <= 1'b1;
        end else begin
          lines[pd][pk] = lines[pd][pk] - 1'b1;
          worst[pd][pk] = lc_fv_worst(worst[pd][pk], rx_resp);
        end
      end

      // A link-down timeout or a new session completes everything sent to
      // the peer and not yet completed with SLVERR
      if (session_reset_i || session_timeout_i) begin
        for (int t = 0; t < T; t++) begin
          if (peer_sent_q[0][t] && !quarantine_q[t]) begin
            automatic domain_t sd = lc_fv_tracker_owner(tracker_t'(t));
            automatic window_t sk = window_t'(peer_serial_q[0][t]);
            if (!peer_write_q[0][t]) begin
              rd_answered_q[sd][sk] <= 1'b1;
              rd_resp_q[sd][sk] <= LC_RESP_SLVERR;
              rd_remote_q[sd][sk] <= 1'b1;
            end else begin
              lines[sd][sk] = lines[sd][sk] - 1'b1;
              worst[sd][sk] = lc_fv_worst(worst[sd][sk], LC_RESP_SLVERR);
            end
          end
        end
      end

      // Presentation
      if (rd_valid[0]) begin
        rd_expect_q[rd_rsp[0].domain] <= rd_expect_q[rd_rsp[0].domain] + 1'b1;
        rd_answered_q[rd_rsp[0].domain][window_t'(rd_rsp[0].axi_id)] <= 1'b0;
      end
      if (wr_valid[0]) wr_expect_q[wr_rsp[0].domain] <= wr_expect_q[wr_rsp[0].domain] + 1'b1;

      wr_lines_q <= lines;
      wr_worst_q <= worst;
    end
  end

  // Presented responses match the oldest open request of their domain
  domain_t rdd;
  domain_t wrd;
  window_t rdk;
  window_t wrk;
  logic chk_rd;
  logic chk_wr;
  line_data_t rd_line;

  assign rdd = rd_rsp[0].domain;
  assign wrd = wr_rsp[0].domain;
  assign rdk = window_t'(rd_rsp[0].axi_id);
  assign wrk = window_t'(wr_rsp[0].axi_id);
  assign rd_line = lc_fv_line(rd_remote_q[rdd][rdk], serial_t'(rd_rsp[0].axi_id));

  always_comb begin
    chk_rd = rdd < domain_t'(D) && rd_expect_q[rdd] != rd_serial_q[0][rdd] &&
        rd_rsp[0].axi_id == AxiIdWidth'(rd_expect_q[rdd]) && rd_answered_q[rdd][rdk] &&
        rd_rsp[0].resp == rd_resp_q[rdd][rdk] && rd_rsp[0].burst_last == rd_last_q[rdd][rdk] &&
        rd_rsp[0].beats == 3'(rd_rsp[0].axi_id[1:0]) + 3'd1 &&
        rd_rsp[0].data == ((rd_rsp[0].resp == LC_RESP_OKAY) ? rd_line : '0);
    for (int i = 0; i < LineBeats; i++) begin
      if (rd_rsp[0].lane[i] != rd_rsp[0].axi_id[1:0] + 2'(i)) chk_rd = 1'b0;
    end
  end

  assign chk_wr = wrd < domain_t'(D) && wr_expect_q[wrd] != wr_serial_q[0][wrd] &&
      wr_rsp[0].axi_id == AxiIdWidth'(wr_expect_q[wrd]) && wr_lines_q[wrd][wrk] == '0 &&
      wr_rsp[0].resp == wr_worst_q[wrd][wrk] && wr_rsp[0].burst_last &&
      wr_rsp[0].beats == '0 && wr_rsp[0].lane == '0 && wr_rsp[0].data == '0;

  // Calendar cycles of the unit's channels
  logic rsp_cycle_rd;
  logic rsp_cycle_wr;
  logic [TurnIndexWidth-1:0] turn_next;

  assign turn_next = (time_i.turn == TurnIndexWidth'(FvTurns - 1)) ? '0 : time_i.turn + 1'b1;
  assign rsp_cycle_rd = time_i.turn_cycle == 2'd3 && tables_i.rsp_owner[turn_next] == rdd;
  assign rsp_cycle_wr = time_i.turn_cycle == 2'd3 && tables_i.rsp_owner[turn_next] == wrd;

  // Bounded progress: the oldest read, once answered, is presented by the
  // domain's next response selection
  logic [D-1:0][4:0] rd_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_wait_q <= '0;
    end else begin
      for (int d = 0; d < D; d++) begin
        if (rd_expect_q[d] != rd_serial_q[0][d] && rd_answered_q[d][window_t'(rd_expect_q[d])] &&
            !(rd_valid[0] && rdd == domain_t'(d))) begin
          if (rd_wait_q[d] != '1) rd_wait_q[d] <= rd_wait_q[d] + 1'b1;
        end else begin
          rd_wait_q[d] <= '0;
        end
      end
    end
  end

`ifdef FORMAL
  // Noninterference
  a_ni_ready :
  assert property (@(posedge clk_i) !rst_ni || ni_ready);
  a_ni_rd :
  assert property (@(posedge clk_i) !rst_ni || ni_rd);
  a_ni_wr :
  assert property (@(posedge clk_i) !rst_ni || ni_wr);
  a_ni_home :
  assert property (@(posedge clk_i) !rst_ni || ni_home);
  a_ni_tx :
  assert property (@(posedge clk_i) !rst_ni || ni_tx);

  // One request per tracker, owned by its domain, WMASK followed by its WR
  a_trk_home_one :
  assert property (@(posedge clk_i) !rst_ni || !home_send || chk_home_one);
  a_trk_tx_one :
  assert property (@(posedge clk_i) !rst_ni || !tx_send || chk_tx_one);
  a_trk_tx_pair :
  assert property (@(posedge clk_i) !rst_ni || !tx_send || chk_tx_pair);

  // Rotation and response cycles
  a_trk_ready_cycle :
  assert property (@(posedge clk_i) !rst_ni ||
      (req_ready[0] & ~(MaxDomains'(1) << time_i.turn_cycle)) == '0);
  a_trk_home_rsp_beat :
  assert property (@(posedge clk_i) !rst_ni || time_i.beat != 3'd4 || home_rsp_ready[0] == '0);
  a_trk_out_cycle :
  assert property (@(posedge clk_i) !rst_ni ||
      ((!home_req_valid[0] || home_req[0].domain == rot) && (!tx_valid[0] || tx_domain == rot)));
  a_trk_session_quiet :
  assert property (@(posedge clk_i) !rst_ni || !session_event || !tx_valid[0]);

  // Reads in request order with their own data, bursts answered whole
  a_trk_rd :
  assert property (@(posedge clk_i) !rst_ni || !rd_valid[0] || (chk_rd && rsp_cycle_rd));
  a_trk_wr :
  assert property (@(posedge clk_i) !rst_ni || !wr_valid[0] || (chk_wr && rsp_cycle_wr));
  for (genvar d = 0; d < D; d++) begin : g_progress
    a_trk_rd_progress :
    assert property (@(posedge clk_i) !rst_ni || 32'(rd_wait_q[d]) <= select_gap(d) + 1);
  end

  // Reachability within the proof depth
  c_local_read :
  cover property (@(posedge clk_i) rst_ni && rd0[0] && !rd_remote_q[0][rdk] &&
      rd_rsp[0].resp == LC_RESP_OKAY);
  c_remote_read :
  cover property (@(posedge clk_i) rst_ni && rd0[0] && rd_remote_q[0][rdk] &&
      rd_rsp[0].resp == LC_RESP_OKAY);
  c_second_read :
  cover property (@(posedge clk_i) rst_ni && rd0[0] && rd_expect_q[0] == serial_t'(1));
  c_burst :
  cover property (@(posedge clk_i) rst_ni && wr0[0] && wr_rsp[0].resp == LC_RESP_OKAY);
  c_partial_remote :
  cover property (@(posedge clk_i) rst_ni && tx_send && tx_domain == '0 && tx_op == LC_OP_WR &&
      wmask_open_q[0]);
  c_remote_error :
  cover property (@(posedge clk_i) rst_ni && rd0[0] && rd_remote_q[0][rdk] &&
      rd_rsp[0].resp == LC_RESP_SLVERR);
`else
  // Noninterference
  a_ni_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_ready[0][0] == req_ready[1][0] && home_rsp_ready[0][0] == home_rsp_ready[1][0]);
  a_ni_rd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd0[0] || rd0[1] |-> rd0[0] && rd0[1] && rd_rsp[0] == rd_rsp[1]);
  a_ni_wr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr0[0] || wr0[1] |-> wr0[0] && wr0[1] && wr_rsp[0] == wr_rsp[1]);
  a_ni_home :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home0[0] || home0[1] |-> home0[0] && home0[1] && home_req[0] == home_req[1]);
  a_ni_tx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx0[0] || tx0[1] |-> tx0[0] && tx0[1] && tx_pkt[0] == tx_pkt[1]);

  // One request per tracker, owned by its domain, WMASK followed by its WR
  a_trk_home_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) home_send |-> chk_home_one);
  a_trk_tx_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_send |-> chk_tx_one);
  a_trk_tx_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_send && wmask_open_q[tx_domain] |->
      tx_op == LC_OP_WR && tx_tracker == wmask_tracker_q[tx_domain]);

  // Rotation and response cycles
  a_trk_ready_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (req_ready[0] & ~(MaxDomains'(1) << time_i.turn_cycle)) == '0);
  a_trk_home_rsp_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      time_i.beat == 3'd4 |-> home_rsp_ready[0] == '0);
  a_trk_out_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_req_valid[0] || tx_valid[0] |->
      (!home_req_valid[0] || home_req[0].domain == rot) && (!tx_valid[0] || tx_domain == rot));
  a_trk_session_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) session_event |-> !tx_valid[0]);

  // Reads in request order with their own data, bursts answered whole
  a_trk_rd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid[0] |-> chk_rd && rsp_cycle_rd);
  a_trk_wr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid[0] |-> chk_wr && rsp_cycle_wr);
  for (genvar d = 0; d < D; d++) begin : g_progress
    a_trk_rd_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_wait_q[d] != '0 |-> 32'(rd_wait_q[d]) <= select_gap(
        d
    ) + 1);
  end
`endif

endmodule

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
