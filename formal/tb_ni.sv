// Random run of the formal harness with its concurrent assertions

module tb_ni;
  import lc_pkg::*;
  import lc_fv_pkg::*;

  logic clk;
  logic rst_n;
  logic [4:0] start;
  logic [4:0] rx_offset;
  logic link_step;
  logic link_drop;
  logic new_session;
  logic timeout;
  logic [3:0] train;
  domain_t track_domain;
  seq_t track_seq;
  logic [BeatIndexWidth-1:0] track_beat;
  lc_fv_tx_raw_t tx_shared;
  lc_fv_tx_raw_t tx_a;
  lc_fv_tx_raw_t tx_b;
  lc_fv_trk_raw_t trk_shared;
  lc_fv_trk_raw_t trk_a;
  lc_fv_trk_raw_t trk_b;

  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle;

  lc_ni_harness u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .start_i       (start),
      .rx_offset_i   (rx_offset),
      .link_step_i   (link_step),
      .link_drop_i   (link_drop),
      .new_session_i (new_session),
      .timeout_i     (timeout),
      .train_i       (train),
      .track_domain_i(track_domain),
      .track_seq_i   (track_seq),
      .track_beat_i  (track_beat),
      .tx_shared_i   (tx_shared),
      .tx_a_i        (tx_a),
      .tx_b_i        (tx_b),
      .trk_shared_i  (trk_shared),
      .trk_a_i       (trk_a),
      .trk_b_i       (trk_b)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic chance(input int unsigned one_in);
    return ($urandom % one_in) == 0;
  endfunction

  // Acks mostly name one of the last slots sent, so windows drain
  function automatic lc_fv_tx_raw_t tx_raw(input seq_t next);
    lc_fv_tx_raw_t raw;
    raw.prod_valid = 2'($urandom);
    raw.prod_op = 2'($urandom);
    raw.prod_tracker = 4'($urandom);
    raw.free = 16'($urandom);
    raw.ack_seq = 4'($urandom);
    raw.ack_valid = !chance(8);
    raw.nak = chance(16);
    raw.peer_valid = !chance(4);
    raw.peer_seq = chance(4) ? 4'($urandom) : next - 4'd1 - 4'($urandom % 2);
    raw.peer_nak = chance(8);
    return raw;
  endfunction

  function automatic lc_fv_trk_raw_t trk_raw();
    lc_fv_trk_raw_t raw;
    raw.req_valid = chance(2);
    raw.req_write = chance(2);
    raw.req_err = chance(8) ? 2'd2 + 2'($urandom % 2) : 2'd0;
    raw.req_remote = chance(2);
    raw.req_partial = chance(2);
    raw.req_last = chance(2);
    raw.home_ready = !chance(4);
    raw.tx_ready = !chance(4);
    raw.home_rsp_valid = !chance(3);
    raw.home_rsp_pick = 2'($urandom);
    raw.home_rsp_err = chance(8);
    raw.rx_valid = !chance(3);
    raw.rx_pick = 2'($urandom);
    raw.rx_err = chance(8);
    raw.free = 16'($urandom);
    return raw;
  endfunction

  // Events that show the run reached the interesting cases
  int unsigned n_push;
  int unsigned n_fresh;
  int unsigned n_resend;
  int unsigned n_session;
  int unsigned n_read;
  int unsigned n_burst;
  int unsigned n_remote;

  initial begin
    n_push = 0;
    n_fresh = 0;
    n_resend = 0;
    n_session = 0;
    n_read = 0;
    n_burst = 0;
    n_remote = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      n_push <= n_push + $countones(
          u_harness.u_tx.prod_valid[0] & {
          u_harness.u_tx.prod_ready[0][1][u_harness.u_tx.prod_pkt[0][1].domain],
          u_harness.u_tx.prod_ready[0][0][u_harness.u_tx.prod_pkt[0][0].domain]}
      );
      n_fresh <= n_fresh + 32'(u_harness.u_tx.store_valid[0] && u_harness.u_tx.store_beat[0] == '0);
      n_resend <= n_resend + 32'(u_harness.u_tx.resent_valid[0]);
      n_session <= n_session + 32'(u_harness.session_reset);
      n_read <= n_read + 32'(u_harness.u_trk.rd_valid[0]);
      n_burst <= n_burst + 32'(u_harness.u_trk.wr_valid[0]);
      n_remote <= n_remote + 32'(u_harness.u_trk.tx_send);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 4000;
    void'($urandom(seed));

    start = 5'($urandom % FvFrame);
    rx_offset = 5'($urandom % FvFrame);
    track_domain = domain_t'($urandom % FvDomains);
    track_seq = 4'($urandom);
    track_beat = BeatIndexWidth'($urandom % FvBeats);
    rst_n = 1'b0;
    {link_step, link_drop, new_session, timeout, train} = '0;
    tx_shared = '0;
    tx_a = '0;
    tx_b = '0;
    trk_shared = '0;
    trk_a = '0;
    trk_b = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      link_step = chance(2);
      link_drop = chance(600);
      new_session = chance(3);
      timeout = chance(300);
      train = 4'($urandom);
      tx_shared = tx_raw(u_harness.u_tx.next_seq[0][0]);
      tx_a = tx_raw(u_harness.u_tx.next_seq[0][1]);
      tx_b = tx_raw(u_harness.u_tx.next_seq[1][1]);
      trk_shared = trk_raw();
      trk_a = trk_raw();
      trk_b = trk_raw();
    end

    $display("tb_ni seed %0d: %0d pushes, %0d fresh slots, %0d resends, %0d session resets", seed,
             n_push, n_fresh, n_resend, n_session);
    $display("tb_ni seed %0d: %0d reads, %0d bursts, %0d requests to the peer", seed, n_read,
             n_burst, n_remote);
    if (n_push == 0 || n_fresh == 0 || n_resend == 0 || n_session == 0 || n_read == 0 ||
        n_burst == 0 || n_remote == 0) begin
      $display("TEST FAILED tb_ni: the run missed a case");
      $fatal(1);
    end
    $display("TEST PASSED tb_ni");
    $finish;
  end

endmodule
