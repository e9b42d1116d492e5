// Hold-back and retry of coherent reads in the home
//
// A coherent read keeps its line buffer entry from its start until its
// response leaves, and a finished read is pushed to the response queues only
// once every snoop of its transaction has been answered. A peer read that
// lc_sf cancels waits in a retry queue of its domain, and its retry issues a
// new AR once the data of the first one is back, which is then discarded. A
// new session drops the responses of started peer reads.

module lc_home_coh_hold
  import lc_pkg::*;
  import lc_home_pkg::*;
  import lc_sf_pkg::lc_sf_start_t;
  import lc_sf_pkg::lc_sf_cancel_t;
  import lc_sf_pkg::lc_sf_act_t;
  import lc_sf_pkg::lc_sf_fields_t;
  import lc_sf_pkg::htn_t;
  import lc_sf_pkg::SfEntries;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    localparam int unsigned NumDomains = Cfg.num_domains,
    localparam int unsigned LineBufferEntries = 2 * Cfg.num_trackers,
    localparam int unsigned IdWidth = TrackerWidth + 1,
    localparam int unsigned AnswerAddrWidth = $clog2(MaxDomains * SfEntries)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic session_reset_i,
    output logic [(1 << IdWidth)-1:0] dropped_o,

    // Coherent read offered in a read cycle, and its start
    input  logic                                  offer_i,
    input  domain_t                               offer_domain_i,
    input  logic                                  offer_remote_i,
    input  lc_home_head_t                         offer_head_i,
    input  logic                                  offer_retry_i,
    input  logic          [LineBufferEntries-1:0] line_reading_i,
    input  lc_sf_start_t                          start_i,
    output logic          [       NumDomains-1:0] retry_valid_o,
    output lc_home_head_t [       NumDomains-1:0] retry_head_o,

    // Peer reads cancelled in stage 1
    input logic          sf_cancel_valid_i,
    input lc_sf_cancel_t sf_cancel_i,

    // Stage 3 of a read
    input logic       act_read_i,
    input lc_sf_act_t act_i,

    // Answers and merges that reach the table
    input logic          local_direct_i,
    input domain_t       local_answer_domain_i,
    input htn_t          local_answer_htn_i,
    input logic          local_answer_dirty_i,
    input logic          peer_direct_i,
    input domain_t       peer_answer_domain_i,
    input htn_t          peer_answer_htn_i,
    input logic          peer_answer_dirty_i,
    input logic          local_merge_pop_i,
    input domain_t       local_merge_domain_i,
    input htn_t          local_merge_htn_i,
    input logic          peer_merge_pop_i,
    input domain_t       peer_merge_domain_i,
    input htn_t          peer_merge_htn_i,
    input lc_sf_fields_t fields_i,

    // Finished reads from the line buffer, and what goes on to the queues
    input  logic          done_valid_i,
    input  domain_t       done_domain_i,
    input  logic          done_remote_i,
    input  lc_home_done_t done_i,
    output logic          push_valid_o,
    output domain_t       push_domain_o,
    output logic          push_remote_o,
    output lc_home_done_t push_o,

    // Line buffer entry released when its response leaves
    input logic     release_i,
    input logic     release_remote_i,
    input tracker_t release_tracker_i,

    // Response line read, and whether the answer store replaces it
    input  logic                           fetch_i,
    input  logic                           fetch_remote_i,
    input  tracker_t                       fetch_tracker_i,
    output logic                           fetch_select_o,
    output logic     [AnswerAddrWidth-1:0] fetch_addr_o,

    // Table events of the reads
    input  tracker_t delivered_tracker_i,
    output htn_t     delivered_htn_o,
    output logic     grant_sent_o,
    output domain_t  grant_domain_o,
    output htn_t     grant_htn_o,
    output logic     drop_done_o,
    output domain_t  drop_domain_o,
    output htn_t     drop_htn_o
);

  localparam int unsigned Ids = 1 << IdWidth;
  localparam int unsigned RetryDepth = 8;
  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned TrackerIndexWidth = (NumTrackers > 1) ? $clog2(NumTrackers) : 1;

  typedef logic [IdWidth-1:0] id_t;

  function automatic lc_grant_e grant_of(input lc_sf_pkg::lc_sf_grant_e grant);
    unique case (grant)
      lc_sf_pkg::LC_SF_GRANT_S: return LC_GRANT_S;
      lc_sf_pkg::LC_SF_GRANT_E: return LC_GRANT_E;
      lc_sf_pkg::LC_SF_GRANT_UNIQUE_ONLY: return LC_GRANT_UNIQUE;
      default: return LC_GRANT_NONE;
    endcase
  endfunction

  logic sf_cancel_valid;
  lc_sf_cancel_t sf_cancel;

  assign sf_cancel_valid = sf_cancel_valid_i;
  assign sf_cancel = sf_cancel_i;

  // Cancelled peer reads wait per domain and are offered again in a later
  // turn. lc_sf cancels a read in the cycle after its start, so we keep the
  // head of the last start and push it with the cancel.
  //
  // Between the cancel and the retry the line has no transaction, so a
  // write-back or any other write can reach memory. The retry therefore
  // starts like a new read with a new AR on the same ARID and line buffer
  // entry, and the queue head is offered only once the first AR has returned
  // all its data. That flag is registered from the head, and it is cleared
  // whenever the head changes, to keep the entry lookup off the pick path.
  lc_home_head_t start_head_q;
  logic retry_full;
  logic [NumDomains-1:0] retry_fulls;
  logic [NumDomains-1:0] retry_back_q;

  always_ff @(posedge clk_i) begin
    if (offer_i && start_i.started) start_head_q <= offer_head_i;
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_retry_queue
    logic push;
    logic pop;
    logic empty;

    assign push = sf_cancel_valid && (sf_cancel.domain == domain_t'(d));
    assign pop  = offer_i && offer_retry_i && start_i.started && (offer_domain_i == domain_t'(d));

    lc_home_fifo #(
        .Width($bits(lc_home_head_t)),
        .Depth(RetryDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (session_reset_i),
        .push_i     (push && !session_reset_i),
        .push_data_i(start_head_q),
        .pop_i      (pop),
        .head_o     (retry_head_o[d]),
        .empty_o    (empty),
        .full_o     (retry_fulls[d])
    );

    // A push into an empty queue changes the head as well, and empty is
    // still set in that cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        retry_back_q[d] <= 1'b0;
      end else begin
        retry_back_q[d] <= !empty && !pop && !session_reset_i &&
            !line_reading_i[{1'b1, retry_head_o[d].tracker[TrackerIndexWidth-1:0]}];
      end
    end

    assign retry_valid_o[d] = !empty && retry_back_q[d];
  end

  assign retry_full = retry_fulls[sf_cancel.domain];

  // Line buffer entries of coherent reads
  logic [Ids-1:0] coh_q;
  logic [Ids-1:0] waiting_q;
  logic [Ids-1:0] parked_q;
  logic [Ids-1:0] pending_q;
  logic [Ids-1:0] dirty_q;
  logic [Ids-1:0] modified_q;
  lc_resp_e [Ids-1:0] parked_resp_q;
  lc_grant_e [Ids-1:0] grant_q;
  logic [Ids-1:0] has_data_q;
  logic [Ids-1:0] denied_q;
  logic [Ids-1:Ids/2] retry_pending_q;
  logic [Ids-1:Ids/2] dropped_q;
  logic [Ids-1:Ids/2] in_pipe_q;
  logic drop_any;
  id_t drop_id;
  domain_t [Ids-1:0] domain_q;
  htn_t [Ids-1:0] htn_q;
  id_t [MaxDomains-1:0][SfEntries-1:0] id_of_htn_q;

  id_t act_id;
  id_t start_id;
  id_t done_id;
  id_t release_id;
  id_t fetch_id;
  id_t local_answer_id;
  id_t peer_answer_id;
  logic local_answer_read;
  logic peer_answer_read;
  logic local_merge_read;
  logic peer_merge_read;
  id_t local_merge_id;
  id_t peer_merge_id;
  logic act_clear;

  assign act_id = id_t'(act_i.id);
  assign start_id = {offer_remote_i, offer_head_i.tracker};
  assign done_id = {done_remote_i, done_i.tracker};
  assign release_id = {release_remote_i, release_tracker_i};
  assign fetch_id = {fetch_remote_i, fetch_tracker_i};
  assign local_answer_id = id_of_htn_q[local_answer_domain_i][local_answer_htn_i];
  assign peer_answer_id = id_of_htn_q[peer_answer_domain_i][peer_answer_htn_i];
  assign fetch_addr_o = {domain_q[fetch_id], htn_q[fetch_id]};

  assign local_merge_id = id_of_htn_q[local_merge_domain_i][local_merge_htn_i];
  assign peer_merge_id = id_of_htn_q[peer_merge_domain_i][peer_merge_htn_i];
  assign local_merge_read = local_merge_pop_i &&
      (fields_i.kind[{local_merge_domain_i, local_merge_htn_i}] ==
       lc_sf_pkg::LC_SF_KIND_PEER_READ);
  assign peer_merge_read = peer_merge_pop_i &&
      (fields_i.kind[{peer_merge_domain_i, peer_merge_htn_i}] == lc_sf_pkg::LC_SF_KIND_LOCAL_READ);

  // Answers to a read's own snoop, not to a back-invalidation
  assign local_answer_read = local_direct_i &&
      (fields_i.kind[{local_answer_domain_i, local_answer_htn_i}] ==
       lc_sf_pkg::LC_SF_KIND_PEER_READ);
  assign peer_answer_read = peer_direct_i &&
      (fields_i.kind[{peer_answer_domain_i, peer_answer_htn_i}] ==
       lc_sf_pkg::LC_SF_KIND_LOCAL_READ);
  assign act_clear = act_read_i && (act_i.snoop_local == lc_sf_pkg::LC_SF_SNP_NONE) &&
      (act_i.snoop_peer == lc_sf_pkg::LC_SF_SNP_NONE);

  function automatic logic cleared(input id_t id);
    return (act_clear && (act_id == id)) || (local_answer_read && (local_answer_id == id)) ||
        (peer_answer_read && (peer_answer_id == id)) ||
        (local_merge_read && (local_merge_id == id)) || (peer_merge_read && (peer_merge_id == id));
  endfunction

  // A finished coherent read waits while a snoop of its transaction is out.
  // The data of a cancelled read's first AR is dropped, and its retry
  // overwrites the entry.
  logic done_coh;
  logic done_waits;
  logic done_cancelled;
  logic [Ids-1:0] retry_pending_ids;

  assign retry_pending_ids = {retry_pending_q, {Ids / 2{1'b0}}};
  assign done_coh = done_valid_i && coh_q[done_id];
  assign done_cancelled = done_coh && retry_pending_ids[done_id];
  assign done_waits = done_coh && !done_cancelled && waiting_q[done_id] && !cleared(done_id);

  // Held responses go on one per cycle, when the line buffer pushes nothing
  logic pending_any;
  id_t  pending_id;

  lc_trk_pick #(
      .Width(Ids)
  ) u_pending_pick (
      .request_i(pending_q & ~{dropped_q, {Ids / 2{1'b0}}}),
      .valid_o  (pending_any),
      .index_o  (pending_id)
  );

  logic pending_push;
  assign pending_push = pending_any && !done_valid_i;

  // A dirty peer answer that arrives in the cycle the read's data completes
  // clears the wait and pushes the response at once, so its M is taken from
  // the answer and not from modified_q, which it sets only in the next cycle
  logic peer_answer_modified;
  logic peer_merge_modified;
  logic done_modified;

  assign peer_answer_modified = fields_i.writable[{peer_answer_domain_i, peer_answer_htn_i}] &&
      !fields_i.snoop_shared[{peer_answer_domain_i, peer_answer_htn_i}];
  assign peer_merge_modified = fields_i.writable[{peer_merge_domain_i, peer_merge_htn_i}] &&
      !fields_i.snoop_shared[{peer_merge_domain_i, peer_merge_htn_i}];
  assign done_modified = modified_q[done_id] ||
      (peer_answer_read && peer_answer_dirty_i && (peer_answer_id == done_id) &&
       peer_answer_modified) ||
      (peer_merge_read && (peer_merge_id == done_id) && peer_merge_modified);

  always_comb begin
    push_valid_o  = 1'b0;
    push_domain_o = done_domain_i;
    push_remote_o = done_remote_i;
    push_o        = done_i;
    if (done_valid_i) begin
      push_valid_o = !done_waits && !done_cancelled;
      if (done_coh) begin
        push_o.coh = 1'b1;
        if (denied_q[done_id]) push_o.resp = LC_RESP_SLVERR;
        push_o.grant    = grant_q[done_id];
        push_o.has_data = has_data_q[done_id];
        push_o.modified = done_modified;
      end
    end else if (pending_push) begin
      push_valid_o    = 1'b1;
      push_domain_o   = domain_q[pending_id];
      push_remote_o   = pending_id[IdWidth-1];
      push_o.tracker  = tracker_t'(pending_id);
      push_o.resp     = denied_q[pending_id] ? LC_RESP_SLVERR : parked_resp_q[pending_id];
      push_o.coh      = 1'b1;
      push_o.grant    = grant_q[pending_id];
      push_o.has_data = has_data_q[pending_id];
      push_o.modified = modified_q[pending_id];
    end
  end

  // Peer reads waiting for their retry, with the one cancelled in this cycle
  logic [Ids-1:Ids/2] retry_waiting;

  always_comb begin
    retry_waiting = retry_pending_q;
    if (sf_cancel_valid) retry_waiting[id_t'(sf_cancel.id)] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_q           <= '0;
      retry_pending_q <= '0;
      dropped_q       <= '0;
      in_pipe_q       <= '0;
      waiting_q       <= '0;
      parked_q        <= '0;
      pending_q       <= '0;
      dirty_q         <= '0;
      modified_q      <= '0;
    end else begin
      if (release_i) coh_q[release_id] <= 1'b0;
      if (sf_cancel_valid) retry_pending_q[id_t'(sf_cancel.id)] <= 1'b1;
      if (offer_i && offer_retry_i && start_i.started) retry_pending_q[start_id] <= 1'b0;

      // Peer reads in the pipeline of lc_sf, from their start to stage 3 or
      // their cancel, as the in_pipe flag of their transaction
      if (offer_i && start_i.started && offer_remote_i) in_pipe_q[start_id] <= 1'b1;
      if (act_read_i && act_id[IdWidth-1]) in_pipe_q[act_id] <= 1'b0;
      if (sf_cancel_valid) in_pipe_q[id_t'(sf_cancel.id)] <= 1'b0;

      // A new session drops the responses of peer reads. Their memory side
      // and dirty writes finish, and the entry is closed by a done event once
      // it has left the pipeline. A read waiting for its retry holds no entry,
      // and neither does the read that lc_sf cancels in this very cycle.
      if (session_reset_i) begin
        for (int i = Ids / 2; i < Ids; i++) begin
          if (coh_q[i]) begin
            if (retry_waiting[i]) begin
              coh_q[i] <= 1'b0;
              retry_pending_q[i] <= 1'b0;
            end else begin
              dropped_q[i] <= 1'b1;
            end
          end
        end
      end
      if (drop_done_o) begin
        dropped_q[drop_id] <= 1'b0;
        coh_q[drop_id] <= 1'b0;
      end
      if (offer_i && start_i.started) begin
        coh_q[start_id]      <= 1'b1;
        waiting_q[start_id]  <= 1'b1;
        parked_q[start_id]   <= 1'b0;
        dirty_q[start_id]    <= 1'b0;
        modified_q[start_id] <= 1'b0;
      end
      for (int i = 0; i < Ids; i++) begin
        if (waiting_q[i] && cleared(id_t'(i))) begin
          waiting_q[i] <= 1'b0;
          if (parked_q[i]) pending_q[i] <= 1'b1;
        end
      end
      if (done_waits) parked_q[done_id] <= 1'b1;
      if (pending_push) begin
        pending_q[pending_id] <= 1'b0;
        parked_q[pending_id]  <= 1'b0;
      end

      // The response carries dirty snoop data, as M when lc_sf takes it so
      if (local_answer_read && local_answer_dirty_i) dirty_q[local_answer_id] <= 1'b1;
      if (local_merge_read) dirty_q[local_merge_id] <= 1'b1;
      if (peer_merge_read) begin
        dirty_q[peer_merge_id] <= 1'b1;
        modified_q[peer_merge_id] <= peer_merge_modified;
      end
      if (peer_answer_read && peer_answer_dirty_i) begin
        dirty_q[peer_answer_id] <= 1'b1;
        modified_q[peer_answer_id] <= peer_answer_modified;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (offer_i && start_i.started) begin
      domain_q[start_id] <= offer_domain_i;
      htn_q[start_id] <= start_i.htn;
      id_of_htn_q[offer_domain_i][start_i.htn] <= start_id;
    end
    if (act_read_i) begin
      denied_q[act_id]   <= act_i.denied;
      grant_q[act_id]    <= grant_of(act_i.grant);
      has_data_q[act_id] <= act_i.mem_data;
    end
    if (done_waits) parked_resp_q[done_id] <= done_i.resp;
  end

  // The answer store replaces the response line when a snoop answer was dirty
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_select_o <= 1'b0;
    end else begin
      fetch_select_o <= fetch_i && coh_q[fetch_id] && dirty_q[fetch_id];
    end
  end

  // Dropped peer reads close one per cycle, and their line buffer entry takes
  // no new read until then
  assign dropped_o = {dropped_q, {Ids / 2{1'b0}}};

  // Peer reads that are dropped and out of the pipeline
  logic [  Ids/2-1:0] drop_ready;
  logic [IdWidth-2:0] drop_index;

  assign drop_ready = dropped_q & ~in_pipe_q;

  lc_trk_pick #(
      .Width(Ids / 2)
  ) u_drop_pick (
      .request_i(drop_ready),
      .valid_o  (drop_any),
      .index_o  (drop_index)
  );

  assign drop_id = drop_any ? {1'b1, drop_index} : '0;

  assign drop_done_o = drop_any && !session_reset_i;
  assign drop_domain_o = domain_q[drop_id];
  assign drop_htn_o = htn_q[drop_id];

  // Done events of local reads at delivery and of peer reads at their grant
  assign delivered_htn_o = htn_q[{1'b0, delivered_tracker_i}];
  assign grant_sent_o = release_i && release_remote_i && coh_q[release_id];
  assign grant_domain_o = domain_q[release_id];
  assign grant_htn_o = htn_q[release_id];

  // verilator lint_off UNUSEDSIGNAL
  // Only some fields of the filter records are used here
  logic unused_inputs;
  assign unused_inputs = ^{start_i, sf_cancel, act_i, fields_i};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the reset, which is only an assertion input
  a_one_transaction_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      offer_i && start_i.started && !offer_retry_i |-> !coh_q[start_id])
  else $error("lc_home_coh_hold: coherent read on a line buffer entry still in use");

  a_retry_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sf_cancel_valid |-> !retry_full)
  else $error("lc_home_coh_hold: cancelled peer reads overflow their retry queue");

  a_cancel_peer_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sf_cancel_valid |-> (sf_cancel.id[IdWidth-1] == 1'b1) && coh_q[id_t'(sf_cancel.id)])
  else $error("lc_home_coh_hold: cancel of an operation that is not a peer read");

  a_cancel_last_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sf_cancel_valid |-> $past(
      offer_i && start_i.started
  ) && ({1'b1, start_head_q.tracker} == id_t'(sf_cancel.id)))
  else $error("lc_home_coh_hold: cancel of a read other than the last one started");

  // The flag of a peer read is its transaction's own. A read waiting for its
  // retry has given its entry back, so domain_q and htn_q name an entry that
  // another transaction may hold, and we check that the read is out of the
  // pipeline instead.
  for (genvar i = Ids / 2; i < Ids; i++) begin : g_in_pipe_check
    a_in_pipe :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        coh_q[i] |-> (retry_pending_q[i] ? !in_pipe_q[i] :
                      (in_pipe_q[i] == fields_i.in_pipe[{domain_q[i], htn_q[i]}])))
    else $error("lc_home_coh_hold: in_pipe of a peer read differs from its transaction");

    a_retry_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retry_pending_q[i] |-> coh_q[i] && !dropped_q[i])
    else $error("lc_home_coh_hold: retry flag of a read that is closed or dropped");

    // Nothing of the first attempt is kept for the response
    a_retry_holds_no_data :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retry_pending_q[i] |-> !parked_q[i] && !pending_q[i])
    else $error("lc_home_coh_hold: a read waiting for its retry holds a finished response");
  end

  // The retry reuses the ARID and the line buffer entry of the first AR
  for (genvar d = 0; d < NumDomains; d++) begin : g_retry_check
    a_retry_after_data :
    assert property (@(posedge clk_i) disable iff (!rst_ni) retry_valid_o[d] |-> !line_reading_i[{
      1'b1, retry_head_o[d].tracker[TrackerIndexWidth-1:0]
    }])
    else $error("lc_home_coh_hold: retry offered while its first AR is outstanding");
  end

  a_cancel_before_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sf_cancel_valid && done_valid_i |-> done_id != id_t'(sf_cancel.id))
  else $error("lc_home_coh_hold: data of a peer read complete in the cycle of its cancel");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
