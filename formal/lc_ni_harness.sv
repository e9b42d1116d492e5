// Formal and simulation harness: two copies of lc_sched, lc_rply and lc_trk

module lc_ni_harness
  import lc_pkg::*;
  import lc_fv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Shared choices
    input logic [4:0] start_i,
    input logic [4:0] rx_offset_i,
    input logic       link_step_i,
    input logic       link_drop_i,
    input logic       new_session_i,
    input logic       timeout_i,
    input logic [3:0] train_i,

    // Replay word followed by the data check, held stable
    input domain_t                      track_domain_i,
    input seq_t                         track_seq_i,
    input logic    [BeatIndexWidth-1:0] track_beat_i,

    // Domain 0 choices are shared, domain 1 choices belong to one copy
    input lc_fv_tx_raw_t  tx_shared_i,
    input lc_fv_tx_raw_t  tx_a_i,
    input lc_fv_tx_raw_t  tx_b_i,
    input lc_fv_trk_raw_t trk_shared_i,
    input lc_fv_trk_raw_t trk_a_i,
    input lc_fv_trk_raw_t trk_b_i
);

  lc_tables_t tables;
  assign tables = lc_fv_tables();

  // Copy B's domain 1 can be held idle. The proof stays as strong, because
  // equality with the idle copy for every domain 1 behavior of copy A
  // implies equality between any two behaviors.
  lc_fv_tx_raw_t  tx_b;
  lc_fv_trk_raw_t trk_b;

`ifdef LC_FV_B_IDLE
  assign tx_b  = '0;
  assign trk_b = '0;
`else
  assign tx_b  = tx_b_i;
  assign trk_b = trk_b_i;
`endif

  // Time base. A short epoch is enough, because only training payloads
  // carry it.
  frame_cycle_t frame_q;
  logic [3:0] epoch_q;
  frame_cycle_t start;
  frame_cycle_t rx_frame;
  logic [5:0] rx_sum;
  lc_time_t now;
  lc_time_t rx_now;

`ifdef LC_FV_START
  assign start = frame_cycle_t'(`LC_FV_START);
`else
  assign start = (start_i < 5'(FvFrame)) ? frame_cycle_t'(start_i) :
      frame_cycle_t'(5'(start_i - 5'(FvFrame)));
`endif

  // The frame position is loaded while in reset, so the first frame starts
  // at any phase of the reset release
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frame_q <= start;
      epoch_q <= '0;
    end else if (frame_q == frame_cycle_t'(FvFrame - 1)) begin
      frame_q <= '0;
      epoch_q <= epoch_q + 1'b1;
    end else begin
      frame_q <= frame_q + 1'b1;
    end
  end

  assign now = lc_fv_time(frame_q, EpochWidth'(epoch_q));

  // Receive frame, a fixed offset behind the transmit frame
`ifdef LC_FV_RX_OFFSET
  assign rx_sum = 6'(frame_q) + 6'(`LC_FV_RX_OFFSET);
`else
  assign rx_sum = 6'(frame_q) + 6'((rx_offset_i < 5'(FvFrame)) ? rx_offset_i :
                                   rx_offset_i - 5'(FvFrame));
`endif
  assign rx_frame = (rx_sum >= 6'(FvFrame)) ? frame_cycle_t'(rx_sum - 6'(FvFrame)) :
      frame_cycle_t'(rx_sum);
  assign rx_now = lc_fv_time(rx_frame, EpochWidth'(epoch_q));

  // Link state and session events
  lc_link_state_e link_state_q;
  lc_link_state_e link_state_d;
  logic fresh_q;
  logic timed_out_q;
  logic new_session_q;
  logic was_up_q;
  logic session_reset;
  logic session_timeout;
  logic link_up;
  logic frame_end;

  assign frame_end = frame_q == frame_cycle_t'(FvFrame - 1);

  always_comb begin
    link_state_d = link_state_q;
    unique case (link_state_q)
      LC_LINK_RESET:  if (link_step_i) link_state_d = LC_LINK_DESKEW;
      LC_LINK_DESKEW: if (link_step_i) link_state_d = LC_LINK_TRAIN;
      LC_LINK_TRAIN:  if (link_step_i && frame_end) link_state_d = LC_LINK_UP;
      LC_LINK_UP:     if (link_drop_i) link_state_d = LC_LINK_DOWN;
      default:        link_state_d = link_step_i ? LC_LINK_DESKEW : LC_LINK_RESET;
    endcase
  end

  assign link_up = link_state_q == LC_LINK_UP;
  assign session_reset = link_up && !was_up_q && new_session_q;
  assign session_timeout = !link_up && timeout_i && !timed_out_q;

  // Only a fresh die starts a new session. The free choice stands for a
  // reset of the peer die, and a link-down timeout resumes the session.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_state_q <= LC_LINK_RESET;
      was_up_q <= 1'b0;
      fresh_q <= 1'b1;
      timed_out_q <= 1'b0;
      new_session_q <= 1'b0;
    end else begin
      link_state_q <= link_state_d;
      was_up_q <= link_up;
      if (session_timeout) timed_out_q <= 1'b1;
      if (link_state_d == LC_LINK_UP && !link_up) begin
        new_session_q <= fresh_q || new_session_i;
        fresh_q <= 1'b0;
        timed_out_q <= 1'b0;
      end
    end
  end

  // Training payload, shared by both copies
  lc_train_t train_tx;

  always_comb begin
    train_tx = '0;
    train_tx.sync = TrainSync;
    train_tx.fresh = train_i[0];
    train_tx.locked = train_i[1];
    train_tx.ready = train_i[2];
    train_tx.new_session = train_i[3];
    train_tx.session = {4'b0, train_i};
    train_tx.schedule = 32'(FvSlotOwner);
  end

  lc_ni_tx u_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .time_i         (now),
      .rx_time_i      (rx_now),
      .tables_i       (tables),
      .link_state_i   (link_state_q),
      .session_reset_i(session_reset),
      .train_tx_i     (train_tx),
      .raw_shared_i   (tx_shared_i),
      .raw_a_i        (tx_a_i),
      .raw_b_i        (tx_b),
      .track_domain_i (track_domain_i),
      .track_seq_i    (track_seq_i),
      .track_beat_i   (track_beat_i)
  );

  lc_ni_trk u_trk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_i           (now),
      .rx_time_i        (rx_now),
      .tables_i         (tables),
      .link_up_i        (link_up),
      .session_reset_i  (session_reset),
      .session_timeout_i(session_timeout),
      .raw_shared_i     (trk_shared_i),
      .raw_a_i          (trk_a_i),
      .raw_b_i          (trk_b)
  );

`ifdef FORMAL
  // Reset in the first cycle only, and stable choices after it
  logic init_q = 1'b0;
  logic [4:0] rx_offset_q;
  domain_t track_domain_q;
  seq_t track_seq_q;
  logic [BeatIndexWidth-1:0] track_beat_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
    rx_offset_q <= rx_offset_i;
    track_domain_q <= track_domain_i;
    track_seq_q <= track_seq_i;
    track_beat_q <= track_beat_i;
  end

  m_reset_first :
  assume property (@(posedge clk_i) rst_ni == init_q);
  m_stable :
  assume property (@(posedge clk_i) !init_q || (rx_offset_i == rx_offset_q &&
      track_domain_i == track_domain_q && track_seq_i == track_seq_q &&
      track_beat_i == track_beat_q));
`endif

endmodule
