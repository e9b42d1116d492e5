// Hold-back table of the coherent home at a reduced size, for its layout

module lc_home_coh_hold_reduced
  import lc_pkg::*;
  import lc_home_pkg::*;
  import lc_sf_pkg::lc_sf_start_t;
  import lc_sf_pkg::lc_sf_cancel_t;
  import lc_sf_pkg::lc_sf_act_t;
  import lc_sf_pkg::lc_sf_fields_t;
  import lc_sf_pkg::htn_t;
  import lc_sf_pkg::SfEntries;
#(
    localparam lc_cfg_t ReducedCfg = reduced_cfg(),
    localparam int unsigned NumDomains = ReducedCfg.num_domains,
    localparam int unsigned LineBufferEntries = 2 * ReducedCfg.num_trackers,
    localparam int unsigned IdWidth = TrackerWidth + 1,
    localparam int unsigned AnswerAddrWidth = $clog2(MaxDomains * SfEntries)
) (
    input logic clk_i,
    input logic rst_ni,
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

  function automatic lc_cfg_t reduced_cfg();
    lc_cfg_t cfg;
    cfg = LcDefaultCfg;
    cfg.num_trackers = 32;
    return cfg;
  endfunction

  lc_home_coh_hold #(
      .Cfg(ReducedCfg)
  ) u_hold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .session_reset_i(session_reset_i),
      .dropped_o(dropped_o),
      .offer_i(offer_i),
      .offer_domain_i(offer_domain_i),
      .offer_remote_i(offer_remote_i),
      .offer_head_i(offer_head_i),
      .offer_retry_i(offer_retry_i),
      .line_reading_i(line_reading_i),
      .start_i(start_i),
      .retry_valid_o(retry_valid_o),
      .retry_head_o(retry_head_o),
      .sf_cancel_valid_i(sf_cancel_valid_i),
      .sf_cancel_i(sf_cancel_i),
      .act_read_i(act_read_i),
      .act_i(act_i),
      .local_direct_i(local_direct_i),
      .local_answer_domain_i(local_answer_domain_i),
      .local_answer_htn_i(local_answer_htn_i),
      .local_answer_dirty_i(local_answer_dirty_i),
      .peer_direct_i(peer_direct_i),
      .peer_answer_domain_i(peer_answer_domain_i),
      .peer_answer_htn_i(peer_answer_htn_i),
      .peer_answer_dirty_i(peer_answer_dirty_i),
      .local_merge_pop_i(local_merge_pop_i),
      .local_merge_domain_i(local_merge_domain_i),
      .local_merge_htn_i(local_merge_htn_i),
      .peer_merge_pop_i(peer_merge_pop_i),
      .peer_merge_domain_i(peer_merge_domain_i),
      .peer_merge_htn_i(peer_merge_htn_i),
      .fields_i(fields_i),
      .done_valid_i(done_valid_i),
      .done_domain_i(done_domain_i),
      .done_remote_i(done_remote_i),
      .done_i(done_i),
      .push_valid_o(push_valid_o),
      .push_domain_o(push_domain_o),
      .push_remote_o(push_remote_o),
      .push_o(push_o),
      .release_i(release_i),
      .release_remote_i(release_remote_i),
      .release_tracker_i(release_tracker_i),
      .fetch_i(fetch_i),
      .fetch_remote_i(fetch_remote_i),
      .fetch_tracker_i(fetch_tracker_i),
      .fetch_select_o(fetch_select_o),
      .fetch_addr_o(fetch_addr_o),
      .delivered_tracker_i(delivered_tracker_i),
      .delivered_htn_o(delivered_htn_o),
      .grant_sent_o(grant_sent_o),
      .grant_domain_o(grant_domain_o),
      .grant_htn_o(grant_htn_o),
      .drop_done_o(drop_done_o),
      .drop_domain_o(drop_domain_o),
      .drop_htn_o(drop_htn_o)
  );

endmodule
