// Confirmations of data taken from the peer
//
// A transaction that took a write-back or a dirty answer from the peer stays
// open until the peer has dropped its copy, which we know once the link has
// acknowledged the slot that carried our COH_DONE or ANSWER_WRITTEN for it,
// or for any other dirty answer the first new slot of the domain built after
// the take. We watch the new slots as lc_sched stores them, note the sequence
// number of each entry's slot, and pulse the entry's bit once that number has
// left the replay window. A domain whose taken answers see no new slot for a
// frame asks lc_home_coh_tx for one ANSWER_TAKEN, which makes such a slot.

module lc_home_coh_confirm
  import lc_pkg::*;
  import lc_sf_pkg::htn_t;
  import lc_sf_pkg::SfEntries;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    localparam int unsigned NumDomains = Cfg.num_domains,
    localparam int unsigned NumTrackers = Cfg.num_trackers
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic session_reset_i,

    // Write-backs whose tracker numbers go back to the peer, with their entries
    input logic     wb_return_i,
    input tracker_t wb_return_tracker_i,
    input htn_t     wb_return_htn_i,

    // Dirty answers taken without an answer buffer, and the answer taken
    // of each domain that has waited through a frame
    input  logic                     taken_i,
    input  domain_t                  taken_domain_i,
    input  htn_t                     taken_htn_i,
    output logic    [NumDomains-1:0] taken_request_o,
    input  logic    [NumDomains-1:0] taken_sent_i,

    // Fresh slots as lc_sched stores them, and the replay windows
    input logic                         store_valid_i,
    input domain_t                      store_domain_i,
    input seq_t                         store_seq_i,
    input logic    [BeatIndexWidth-1:0] store_beat_i,
    input logic    [     DataWidth-1:0] store_data_i,
    input seq_t    [    MaxDomains-1:0] oldest_seq_i,
    input seq_t    [    MaxDomains-1:0] next_seq_i,

    // Entries whose confirmation the link has acknowledged, one cycle each
    output logic [MaxDomains-1:0][SfEntries-1:0] confirmed_o
);

  localparam int unsigned TrackerIndexWidth = $clog2(NumTrackers);
  localparam int unsigned Marks = ReturnedTrackers;
  localparam int unsigned IdleWidth = $clog2(FrameCycles + 1);

  typedef logic [TrackerIndexWidth-1:0] tracker_index_t;

  // Stored beats, registered
  logic store_valid_q;
  domain_t store_domain_q;
  seq_t store_seq_q;
  logic [BeatIndexWidth-1:0] store_beat_q;
  logic [PktWidth-1:0] store_low_q;
  lc_slot_kind_e store_kind_q;
  logic header_slot_q;

  // verilator lint_off UNUSEDSIGNAL
  // Only the kind of the control field is read
  lc_slot_ctrl_t store_ctrl;
  // verilator lint_on UNUSEDSIGNAL

  assign store_ctrl = lc_slot_ctrl_t'(store_data_i[DataWidth-1-:SlotCtrlWidth]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_valid_q <= 1'b0;
      header_slot_q <= 1'b0;
    end else begin
      store_valid_q <= store_valid_i && !session_reset_i;
      if (store_valid_i && (store_beat_i == '0)) header_slot_q <= store_ctrl.kind == LC_SLOT_HEADER;
    end
  end

  always_ff @(posedge clk_i) begin
    store_domain_q <= store_domain_i;
    store_seq_q    <= store_seq_i;
    store_beat_q   <= store_beat_i;
    store_low_q    <= store_data_i[PktWidth-1:0];
    store_kind_q   <= store_ctrl.kind;
  end

  // The header packet of this beat: packet 0 of a header slot, the riding
  // packet of a data slot, or the packet of beats 1 to 4 of a header slot
  lc_pkt_t beat_pkt;
  logic beat_has_pkt;

  always_comb begin
    beat_pkt = lc_pkt_t'(store_low_q);
    beat_has_pkt = header_slot_q;
    if (store_beat_q == '0) begin
      beat_has_pkt = store_kind_q inside {LC_SLOT_HEADER, LC_SLOT_DATA};
      if (store_kind_q == LC_SLOT_DATA)
        beat_pkt = lc_pkt_from_short(store_low_q[ShortPktWidth-1:0]);
    end
  end

  // Confirmations found in the beat
  logic beat_ok;
  logic answer_found;
  logic done_found;
  // verilator lint_off UNUSEDSIGNAL
  // Only the returned tracker numbers of a COH_DONE are read
  lc_grant_body_t done_body;
  // verilator lint_on UNUSEDSIGNAL

  assign beat_ok = store_valid_q && beat_has_pkt && !session_reset_i &&
      ({1'b0, store_domain_q} < (DomainWidth + 1)'(NumDomains));
  assign answer_found = beat_ok && (beat_pkt.opcode == LC_OP_ANSWER_WRITTEN);
  assign done_found = beat_ok && (beat_pkt.opcode == LC_OP_COH_DONE);
  assign done_body = lc_grant_body_t'(beat_pkt.body);

  // Entries of the write-backs whose numbers wait for their COH_DONE
  logic [NumTrackers-1:0] wb_waiting_q;
  htn_t [NumTrackers-1:0] wb_htn_q;
  logic [Marks-1:0] done_mark;
  htn_t [Marks-1:0] done_htn;

  always_comb begin
    for (int r = 0; r < Marks; r++) begin
      done_mark[r] = done_found && done_body.returned[r].valid &&
          wb_waiting_q[tracker_index_t'(done_body.returned[r].tracker)];
      done_htn[r] = wb_htn_q[tracker_index_t'(done_body.returned[r].tracker)];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_waiting_q <= '0;
    end else if (session_reset_i) begin
      wb_waiting_q <= '0;
    end else begin
      for (int r = 0; r < Marks; r++) begin
        if (done_mark[r]) wb_waiting_q[tracker_index_t'(done_body.returned[r].tracker)] <= 1'b0;
      end
      if (wb_return_i) wb_waiting_q[tracker_index_t'(wb_return_tracker_i)] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_return_i) wb_htn_q[tracker_index_t'(wb_return_tracker_i)] <= wb_return_htn_i;
  end

  // Beat 0 of a new slot. Only new header and data slots are stored, and
  // resent ones are loaded instead, so every stored beat 0 counts.
  //
  // A new slot confirms every answer taken before the cycle that stored its
  // beat 0. lc_sched writes the acknowledgement fields into that beat in its
  // next stage, from lc_link's expected sequence number, and that number
  // stepped past the answer's slot before the link delivered the answer.
  logic slot_start;

  assign slot_start = store_valid_q && (store_beat_q == '0);

  // Slot of each entry's confirmation, until the link acknowledges it
  for (genvar d = 0; d < MaxDomains; d++) begin : g_domain
    if (d < NumDomains) begin : g_used
      logic [SfEntries-1:0] built_q;
      logic [SfEntries-1:0] confirmed_q;
      seq_t [SfEntries-1:0] seq_q;
      logic [SfEntries-1:0] waiting_q;
      logic [IdleWidth-1:0] idle_q;
      logic queued_q;
      logic [SfEntries-1:0] take;
      logic [SfEntries-1:0] covered;
      logic [SfEntries-1:0] found;
      logic [SfEntries-1:0] mark;
      logic [SfEntries-1:0] acked;
      logic here;
      logic new_slot;

      assign here = store_domain_q == domain_t'(d);
      assign new_slot = here && slot_start;
      assign covered = new_slot ? waiting_q : '0;

      always_comb begin
        for (int h = 0; h < SfEntries; h++) begin
          take[h]  = taken_i && (taken_domain_i == domain_t'(d)) && (taken_htn_i == htn_t'(h));
          found[h] = here && answer_found && (htn_t'(beat_pkt.tracker) == htn_t'(h));
          for (int r = 0; r < Marks; r++) begin
            if (here && done_mark[r] && (done_htn[r] == htn_t'(h))) found[h] = 1'b1;
          end
          mark[h] = covered[h] || found[h];
          acked[h] = built_q[h] &&
              (seq_t'(seq_q[h] - oldest_seq_i[d]) >= seq_t'(next_seq_i[d] - oldest_seq_i[d]));
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          built_q     <= '0;
          confirmed_q <= '0;
        end else if (session_reset_i) begin
          built_q     <= '0;
          confirmed_q <= '0;
        end else begin
          built_q     <= (built_q & ~acked) | mark;
          confirmed_q <= acked;
        end
      end

      assign confirmed_o[d] = confirmed_q;

      // Answers taken waiting for a new slot, and the answer taken sent
      // after a frame without one
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          waiting_q <= '0;
          idle_q    <= '0;
          queued_q  <= 1'b0;
        end else if (session_reset_i) begin
          waiting_q <= '0;
          idle_q    <= '0;
          queued_q  <= 1'b0;
        end else begin
          waiting_q <= (waiting_q & ~covered) | take;
          if (new_slot) idle_q <= '0;
          else if (idle_q != IdleWidth'(FrameCycles)) idle_q <= idle_q + 1'b1;
          if (new_slot) queued_q <= 1'b0;
          if (taken_sent_i[d]) queued_q <= 1'b1;
        end
      end

      assign taken_request_o[d] = (waiting_q != '0) && !new_slot &&
          (idle_q == IdleWidth'(FrameCycles)) && !queued_q;

      always_ff @(posedge clk_i) begin
        for (int h = 0; h < SfEntries; h++) begin
          if (mark[h]) seq_q[h] <= store_seq_q;
        end
      end

`ifndef SYNTHESIS
      // verilator lint_off SYNCASYNCNET
      // disable iff samples the reset, which is only an assertion input
      a_one_confirmation :
      assert property (@(posedge clk_i) disable iff (!rst_ni) (mark & built_q) == '0)
      else $error("lc_home_coh_confirm: a second confirmation of an entry of domain %0d", d);

      a_take_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni) (take & (waiting_q | built_q)) == '0)
      else $error("lc_home_coh_confirm: an entry of domain %0d taken twice", d);

      a_covered_alone :
      assert property (@(posedge clk_i) disable iff (!rst_ni) (covered & found) == '0)
      else $error("lc_home_coh_confirm: an entry of domain %0d both taken and confirmed", d);

      a_request_waits :
      assert property (@(posedge clk_i) disable iff (!rst_ni) taken_request_o[d] |-> waiting_q != '0)
      else $error("lc_home_coh_confirm: answer taken of domain %0d requested, none waits", d);

      a_one_queued :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          taken_sent_i[d] |-> taken_request_o[d] && !queued_q)
      else $error("lc_home_coh_confirm: a second answer taken queued for domain %0d", d);

      // Set by a stored beat 0 of the domain in or after the cycle of the
      // entry's take, which comes a cycle after the home took the answer
      logic stored_start;
      logic [SfEntries-1:0] stored_after_take;

      assign stored_start = store_valid_i && (store_domain_i == domain_t'(d)) &&
          (store_beat_i == '0);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          stored_after_take <= '0;
        end else begin
          for (int h = 0; h < SfEntries; h++) begin
            if (take[h]) stored_after_take[h] <= stored_start;
            else if (stored_start) stored_after_take[h] <= 1'b1;
          end
        end
      end

      a_covered_after_take :
      assert property (@(posedge clk_i) disable iff (!rst_ni) (covered & ~stored_after_take) == '0)
      else $error("lc_home_coh_confirm: an answer of domain %0d met a slot stored before it", d);

      a_marked_in_window :
      assert property (@(posedge clk_i) disable iff (!rst_ni) (mark != '0) |->
          seq_t'(store_seq_q - oldest_seq_i[d]) < seq_t'(next_seq_i[d] - oldest_seq_i[d]))
      else $error("lc_home_coh_confirm: confirmation of domain %0d found outside the window", d);
      // verilator lint_on SYNCASYNCNET
`endif
    end else begin : g_unused
      assign confirmed_o[d] = '0;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_new_slot_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_start |-> store_kind_q inside {LC_SLOT_HEADER, LC_SLOT_DATA})
  else $error("lc_home_coh_confirm: stored beat 0 of a slot that is not new");

  a_return_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_return_i |-> !wb_waiting_q[tracker_index_t'(wb_return_tracker_i)])
  else $error("lc_home_coh_confirm: a tracker number returned twice before its COH_DONE left");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
