// One link stack (lc_sched, lc_rply, lc_link, lc_lctl) wired as in lc_bridge

module lc_link_tb_stack
  import lc_pkg::*;
  import lc_link_tb_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter int unsigned NumProducers = 2,
    parameter type tx_pkt_t = lc_tx_pkt_t,
    parameter type rx_pkt_t = lc_rx_pkt_t
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       die_id_i,
    input lc_tables_t tables_i,

    // Producers
    input  logic    [NumProducers-1:0]                 prod_valid_i,
    input  tx_pkt_t [NumProducers-1:0]                 prod_pkt_i,
    output logic    [NumProducers-1:0][MaxDomains-1:0] prod_ready_o,

    // Delivery
    output logic                     rx_valid_o,
    output rx_pkt_t                  rx_pkt_o,
    output logic    [MaxDomains-1:0] crc_error_o,

    // PHY
    output logic [DataWidth-1:0] phy_tx_data_o,
    input  logic [DataWidth-1:0] phy_rx_data_i,
    input  logic                 phy_ready_i,
    output logic                 phy_deskew_req_o,
    input  logic                 phy_deskew_done_i,
    input  logic                 retrain_i,

    // Observation
    output lc_time_t                         time_o,
    output lc_link_state_e                   link_state_o,
    output logic                             link_up_o,
    output logic                             session_reset_o,
    output logic                             session_timeout_o,
    output lc_link_status_t                  status_o,
    output logic            [          31:0] link_down_count_o,
    output logic            [MaxDomains-1:0] replay_event_o,
    output logic            [MaxDomains-1:0] window_full_o
);

  // Time base and link state
  lc_time_t time_now;
  lc_link_state_e link_state;
  logic link_up;
  logic session_reset;
  logic session_timeout;

  // Receive delivery
  logic rx_valid;
  rx_pkt_t rx_pkt;

  // Slot build, lc_sched to lc_link
  logic build_valid;
  logic [DataWidth-1:0] build_beat;
  logic [BeatIndexWidth-1:0] build_beat_index;
  logic [SlotIndexWidth-1:0] build_slot;
  domain_t build_owner;
  logic build_train;
  lc_train_t train_tx;

  // Acknowledgement state
  seq_t [MaxDomains-1:0] rx_ack_seq;
  logic [MaxDomains-1:0] rx_ack_valid;
  logic [MaxDomains-1:0] rx_nak;
  logic [MaxDomains-1:0] ack_sent;
  logic [MaxDomains-1:0] nak_sent;
  seq_t [MaxDomains-1:0] rx_expected_seq;
  logic peer_ack_valid;
  domain_t peer_ack_domain;
  seq_t peer_ack_seq;
  logic peer_nak;

  // Replay buffer, lc_sched to lc_rply
  logic rply_store_valid;
  domain_t rply_store_domain;
  seq_t rply_store_seq;
  logic [BeatIndexWidth-1:0] rply_store_beat;
  logic [DataWidth-1:0] rply_store_data;
  logic rply_load_valid;
  domain_t rply_load_domain;
  seq_t rply_load_seq;
  logic [BeatIndexWidth-1:0] rply_load_beat;
  logic [DataWidth-1:0] rply_load_data;
  logic [MaxDomains-1:0] rply_pending;
  seq_t [MaxDomains-1:0] rply_resend_seq;
  seq_t [MaxDomains-1:0] rply_next_seq;
  logic [MaxDomains-1:0] rply_window_full;
  logic rply_resent_valid;
  domain_t rply_resent_domain;
  logic [MaxDomains-1:0] rply_event;

  // Link receive status
  logic rx_locked;
  logic [FrameCycleWidth-1:0] rx_frame_cycle;
  logic rx_train_valid;
  lc_train_t rx_train;
  logic align_search;
  logic rx_slot_done;
  logic rx_slot_ok;
  logic [MaxDomains-1:0] crc_error;
  lc_link_status_t link_status;
  logic [31:0] link_down_count;

  // No table switch in this testbench: the receive schedule is the transmit
  // schedule and the control word stays idle
  lc_tables_t link_tables;
  logic [CtlWordWidth-1:0] ctl_word;
  logic rx_ctl_valid;
  logic rx_ctl_ok;
  logic rx_ctl_bit;
  logic [SlotIndexWidth-1:0] rx_ctl_slot;

  always_comb begin
    link_tables = tables_i;
    link_tables.rx_slot_owner = tables_i.slot_owner;
  end

  // Time-division packer
  lc_sched #(
      .Cfg         (Cfg),
      .NumProducers(NumProducers),
      .tx_pkt_t    (tx_pkt_t)
  ) u_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .time_i              (time_now),
      .tables_i            (tables_i),
      .link_state_i        (link_state),
      .session_reset_i     (session_reset),
      .prod_valid_i        (prod_valid_i),
      .prod_pkt_i          (prod_pkt_i),
      .prod_ready_o        (prod_ready_o),
      .train_tx_i          (train_tx),
      .rx_ack_seq_i        (rx_ack_seq),
      .rx_ack_valid_i      (rx_ack_valid),
      .rx_nak_i            (rx_nak),
      .ack_sent_o          (ack_sent),
      .nak_sent_o          (nak_sent),
      .rply_store_valid_o  (rply_store_valid),
      .rply_store_domain_o (rply_store_domain),
      .rply_store_seq_o    (rply_store_seq),
      .rply_store_beat_o   (rply_store_beat),
      .rply_store_data_o   (rply_store_data),
      .rply_load_valid_o   (rply_load_valid),
      .rply_load_domain_o  (rply_load_domain),
      .rply_load_seq_o     (rply_load_seq),
      .rply_load_beat_o    (rply_load_beat),
      .rply_load_data_i    (rply_load_data),
      .rply_pending_i      (rply_pending),
      .rply_resend_seq_i   (rply_resend_seq),
      .rply_next_seq_i     (rply_next_seq),
      .rply_window_full_i  (rply_window_full),
      .rply_resent_valid_o (rply_resent_valid),
      .rply_resent_domain_o(rply_resent_domain),
      .build_valid_o       (build_valid),
      .build_beat_o        (build_beat),
      .build_beat_index_o  (build_beat_index),
      .build_slot_o        (build_slot),
      .build_owner_o       (build_owner),
      .build_train_o       (build_train)
  );

  // Per-domain replay buffers
  lc_rply #(
      .Cfg(Cfg)
  ) u_rply (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_i           (time_now),
      .tables_i         (tables_i),
      .link_state_i     (link_state),
      .session_reset_i  (session_reset),
      .store_valid_i    (rply_store_valid),
      .store_domain_i   (rply_store_domain),
      .store_seq_i      (rply_store_seq),
      .store_beat_i     (rply_store_beat),
      .store_data_i     (rply_store_data),
      .load_valid_i     (rply_load_valid),
      .load_domain_i    (rply_load_domain),
      .load_seq_i       (rply_load_seq),
      .load_beat_i      (rply_load_beat),
      .load_data_o      (rply_load_data),
      .peer_ack_valid_i (peer_ack_valid),
      .peer_ack_domain_i(peer_ack_domain),
      .peer_ack_seq_i   (peer_ack_seq),
      .peer_nak_i       (peer_nak),
      .resent_valid_i   (rply_resent_valid),
      .resent_domain_i  (rply_resent_domain),
      .pending_o        (rply_pending),
      .resend_seq_o     (rply_resend_seq),
      .next_seq_o       (rply_next_seq),
      .window_full_o    (rply_window_full),
      .replay_event_o   (rply_event)
  );

  // Framing, CRC and receive delivery
  lc_link #(
      .Cfg     (Cfg),
      .rx_pkt_t(rx_pkt_t)
  ) u_link (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .time_i            (time_now),
      .tables_i          (link_tables),
      .link_state_i      (link_state),
      .session_reset_i   (session_reset),
      .phy_tx_data_o     (phy_tx_data_o),
      .phy_rx_data_i     (phy_rx_data_i),
      .build_valid_i     (build_valid),
      .build_beat_i      (build_beat),
      .build_beat_index_i(build_beat_index),
      .build_slot_i      (build_slot),
      .build_owner_i     (build_owner),
      .build_train_i     (build_train),
      .ctl_word_i        (ctl_word),
      .rx_ctl_valid_o    (rx_ctl_valid),
      .rx_ctl_ok_o       (rx_ctl_ok),
      .rx_ctl_bit_o      (rx_ctl_bit),
      .rx_ctl_slot_o     (rx_ctl_slot),
      .align_search_i    (align_search),
      .rx_locked_o       (rx_locked),
      .rx_frame_cycle_o  (rx_frame_cycle),
      .rx_train_valid_o  (rx_train_valid),
      .rx_train_o        (rx_train),
      .rx_slot_done_o    (rx_slot_done),
      .rx_slot_ok_o      (rx_slot_ok),
      .ack_seq_o         (rx_ack_seq),
      .ack_valid_o       (rx_ack_valid),
      .nak_o             (rx_nak),
      .ack_sent_i        (ack_sent),
      .nak_sent_i        (nak_sent),
      .expected_seq_o    (rx_expected_seq),
      .peer_ack_valid_o  (peer_ack_valid),
      .peer_ack_domain_o (peer_ack_domain),
      .peer_ack_seq_o    (peer_ack_seq),
      .peer_nak_o        (peer_nak),
      .rx_valid_o        (rx_valid),
      .rx_pkt_o          (rx_pkt),
      .crc_error_o       (crc_error)
  );

  // Link control and time base
  lc_lctl #(
      .Cfg(Cfg)
  ) u_lctl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .die_id_i         (die_id_i),
      .tables_i         (tables_i),
      .shadow_i         (tables_i),
      .home_enable_i    (1'b0),
      .phy_ready_i      (phy_ready_i),
      .phy_deskew_req_o (phy_deskew_req_o),
      .phy_deskew_done_i(phy_deskew_done_i),
      .retrain_i        (retrain_i),
      .time_o           (time_now),
      .link_state_o     (link_state),
      .link_up_o        (link_up),
      .session_reset_o  (session_reset),
      .session_timeout_o(session_timeout),
      .train_tx_o       (train_tx),
      .expected_seq_i   (rx_expected_seq),
      .align_search_o   (align_search),
      .rx_locked_i      (rx_locked),
      .rx_frame_cycle_i (rx_frame_cycle),
      .rx_train_valid_i (rx_train_valid),
      .rx_train_i       (rx_train),
      .rx_slot_done_i   (rx_slot_done),
      .rx_slot_ok_i     (rx_slot_ok),
      .switch_armed_i   (1'b0),
      .switch_epoch_i   ('0),
      .switch_schedule_i(tables_i.slot_owner),
      .rx_ctl_valid_i   (rx_ctl_valid),
      .rx_ctl_ok_i      (rx_ctl_ok),
      .rx_ctl_bit_i     (rx_ctl_bit),
      .rx_ctl_slot_i    (rx_ctl_slot),
      .ctl_word_o       (ctl_word),
      .switch_go_o      (),
      .switch_refuse_o  (),
      .switch_reason_o  (),
      .switch_rx_o      (),
      .peer_word_o      (),
      .table_sum_o      (),
      .shadow_sum_o     (),
      .run_next_o       (),
      .status_o         (link_status),
      .link_down_count_o(link_down_count),
      .fault_valid_o    (),
      .fault_o          ()
  );

  // Observation
  assign rx_valid_o = rx_valid;
  assign rx_pkt_o = rx_pkt;
  assign crc_error_o = crc_error;
  assign time_o = time_now;
  assign link_state_o = link_state;
  assign link_up_o = link_up;
  assign session_reset_o = session_reset;
  assign session_timeout_o = session_timeout;
  assign status_o = link_status;
  assign link_down_count_o = link_down_count;
  assign replay_event_o = rply_event;
  assign window_full_o = rply_window_full;

`ifndef SYNTHESIS
  function automatic void flag(string text);
    fail($sformatf("die %0d stack: %s", die_id_i, text));
  endfunction

  // Receive position of the beat on the wire, slot and beat of the delivery
  logic [FrameCycleWidth-1:0] rx_position;
  logic [ SlotIndexWidth-1:0] rx_slot_before;
  logic [ BeatIndexWidth-1:0] rx_packet_index;
  assign rx_position = (rx_frame_cycle == '0) ? FrameCycleWidth'(FrameCycles - 1) :
      rx_frame_cycle - 1'b1;
  assign rx_slot_before = SlotIndexWidth'(rx_position / Cfg.beats_per_slot - 1);
  assign rx_packet_index = BeatIndexWidth'(rx_position % Cfg.beats_per_slot);

  // Producers offer an item only in its domain's rotation cycle
  for (genvar p = 0; p < NumProducers; p++) begin : g_prod_rules
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        prod_valid_i[p] |-> time_now.run && prod_pkt_i[p].domain == time_now.turn_cycle)
    else
      flag($sformatf(
           "producer %0d offers domain %0d outside its rotation cycle", p, prod_pkt_i[p].domain));
  end

  // Delivery only of slots that ended in UP, only for the owner of the slot at the contract
  // position. A slot checked just before the link went down is still delivered.
  logic [3:0] cycles_since_up;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycles_since_up <= 4'hF;
    else if (link_state == LC_LINK_UP) cycles_since_up <= '0;
    else if (cycles_since_up != 4'hF) cycles_since_up <= cycles_since_up + 1'b1;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_valid |-> link_state == LC_LINK_UP || cycles_since_up <= 4'd7)
  else flag($sformatf("delivery of a slot that ended outside UP"));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_valid |-> rx_pkt.domain == tables_i.slot_owner[rx_slot_before])
  else
    flag($sformatf(
         "delivery of domain %0d in the receive position of slot %0d", rx_pkt.domain, rx_slot_before
         ));

  // One packet per cycle on the delivery channel. A header packet other than the first
  // follows its predecessor in the previous cycle, and a data packet comes first in its slot,
  // followed only by its riding packet in the place of packet 1.
  logic rx_is_data;
  assign rx_is_data = rx_pkt.pkt.opcode == LC_OP_WR || rx_pkt.pkt.opcode == LC_OP_RD_RSP;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_valid && rx_packet_index != '0 |-> $past(
      rx_valid
  ) && (!$past(
      rx_is_data
  ) || rx_packet_index == 1))
  else flag($sformatf("header packet %0d delivered without its predecessor", rx_packet_index));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_valid && rx_is_data |-> rx_packet_index == '0)
  else flag($sformatf("data packet delivered as packet %0d", rx_packet_index));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_valid && rx_is_data |-> rx_packet_index == '0)
  else flag($sformatf("data packet delivered at packet index %0d", rx_packet_index));

  // Time base: die 0 never holds, the counters move together and never jump
  logic [FrameCycleWidth-1:0] frame_cycle_next;
  assign frame_cycle_next = time_now.frame_cycle == 7'(FrameCycles - 1) ? '0 :
      time_now.frame_cycle + 1'b1;

  assert property (@(posedge clk_i) disable iff (!rst_ni) !die_id_i |-> time_now.run)
  else flag($sformatf("die 0 calendar held"));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      time_now.frame_cycle == 7'(time_now.slot) * 7'(Cfg.beats_per_slot) + 7'(time_now.beat) &&
      time_now.frame_cycle == 7'(time_now.turn) * 7'(Cfg.turn_cycles) + 7'(time_now.turn_cycle))
  else flag($sformatf("time fields disagree at frame cycle %0d", time_now.frame_cycle));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      time_now.run |=> time_now.frame_cycle == $past(
      frame_cycle_next
  ))
  else flag($sformatf("frame cycle jumped"));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !time_now.run |=> $stable(
      time_now.frame_cycle
  ))
  else flag($sformatf("frame cycle moved while held"));

  // Deskew request held until done
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phy_deskew_req_o && !phy_deskew_done_i && phy_ready_i |=> phy_deskew_req_o)
  else flag($sformatf("deskew request dropped before done"));

`endif

endmodule
