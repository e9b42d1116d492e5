// Read and write candidates of the home, and the owner's prepared operation
//
// Every cycle we register, for each domain, the read it would start next
// (local and peer in turn, a cancelled peer read ahead of the remote head)
// and the write (a coherent write first, then the older of the two write
// heads). In the cycle before turn cycle 0 or 1 the candidate of the next
// owner is copied into the prepared registers, and the label check it would
// send is announced to lc_label.

module lc_home_pick
  import lc_pkg::*;
  import lc_home_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type label_req_t = lc_label_req_t,
    parameter int unsigned WriteSlotWidth = 2,
    localparam int unsigned NumDomains = Cfg.num_domains,
    localparam int unsigned LineBufferEntries = 2 * Cfg.num_trackers
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic init_done_i,
    input logic home_enable_i,
    input logic session_reset_i,

    // Local reads that wait for peer writes held while the home was disabled
    input logic [NumDomains-1:0] local_wait_i,

    // Calendar of the next cycle
    input logic    [TurnCycleWidth-1:0] next_turn_cycle_i,
    input domain_t                      next_owner_i,
    input logic                         next_owner_ok_i,

    // Queue heads
    input logic          [NumDomains-1:0]                     local_read_valid_i,
    input lc_home_head_t [NumDomains-1:0]                     local_read_head_i,
    input logic          [NumDomains-1:0]                     local_write_valid_i,
    input lc_home_head_t [NumDomains-1:0]                     local_write_head_i,
    input logic          [NumDomains-1:0][WriteSlotWidth-1:0] local_write_slot_i,
    input logic          [NumDomains-1:0]                     remote_read_valid_i,
    input lc_home_head_t [NumDomains-1:0]                     remote_read_head_i,
    input logic          [NumDomains-1:0]                     remote_write_valid_i,
    input lc_home_head_t [NumDomains-1:0]                     remote_write_head_i,

    // Room for the response and for the memory operation
    input logic [NumDomains-1:0][1:0] read_room_i,
    input logic [NumDomains-1:0][1:0] write_room_i,
    input logic [NumDomains-1:0] outstanding_room_i,
    input logic [LineBufferEntries-1:0] line_busy_i,

    // Coherent part
    input logic             [               NumDomains-1:0] coh_room_i,
    input logic             [               NumDomains-1:0] coh_clearing_i,
    input logic             [(1 << (TrackerWidth + 1))-1:0] coh_dropped_i,
    input logic             [               NumDomains-1:0] coh_retry_valid_i,
    input lc_home_head_t    [               NumDomains-1:0] coh_retry_head_i,
    input logic             [               NumDomains-1:0] coh_write_valid_i,
    input lc_home_head_t    [               NumDomains-1:0] coh_write_head_i,
    input lc_home_wr_kind_e [               NumDomains-1:0] coh_write_kind_i,

    // Pages held by a recall
    input logic                 recall_hold_valid_i,
    input logic [PageWidth-1:0] recall_hold_base_i,
    input logic [PageWidth-1:0] recall_hold_limit_i,

    // A read offered in its read cycle, started or not, which turns the
    // domain's preference, and the write offered in its write cycle
    input logic read_offer_i,
    input logic write_offer_i,
    input logic write_started_i,

    // Prepared operations
    output logic                                  read_prep_valid_o,
    output domain_t                               read_prep_domain_o,
    output logic                                  read_prep_remote_o,
    output lc_home_head_t                         read_prep_head_o,
    output logic                                  read_prep_retry_o,
    output logic                                  write_prep_valid_o,
    output domain_t                               write_prep_domain_o,
    output logic                                  write_prep_remote_o,
    output lc_home_head_t                         write_prep_head_o,
    output logic             [WriteSlotWidth-1:0] write_prep_slot_o,
    output lc_home_wr_kind_e                      write_prep_kind_o,

    // Label check announced a cycle ahead
    output logic       label_ahead_valid_o,
    output label_req_t label_ahead_o
);

  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned TrackerIndexWidth = (NumTrackers > 1) ? $clog2(NumTrackers) : 1;
  localparam int unsigned ReadCycle = 0;
  localparam int unsigned WriteCycle = 1;

  // Candidates, one read and one write per domain, registered every cycle
  logic [NumDomains-1:0] read_prefer_remote_q;
  logic [NumDomains-1:0] write_yield_q;
  logic [NumDomains-1:0] read_cand_valid_q;
  logic [NumDomains-1:0] read_cand_remote_q;
  lc_home_head_t [NumDomains-1:0] read_cand_head_q;
  logic [NumDomains-1:0] read_cand_retry_q;
  logic [NumDomains-1:0] write_cand_valid_q;
  logic [NumDomains-1:0] write_cand_remote_q;
  lc_home_head_t [NumDomains-1:0] write_cand_head_q;
  logic [NumDomains-1:0][WriteSlotWidth-1:0] write_cand_slot_q;
  lc_home_wr_kind_e [NumDomains-1:0] write_cand_kind_q;

  // Coherent reads of pages under recall wait until the recall ends
  // verilator lint_off UNUSEDSIGNAL
  // Only the page of the line is compared
  function automatic logic recall_held(input logic coh, input line_offset_t line);
    return coh && recall_hold_valid_i && lc_region_pkg::page_in_range(
        line[LineOffsetWidth-1-:PageWidth], recall_hold_base_i, recall_hold_limit_i);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  for (genvar d = 0; d < NumDomains; d++) begin : g_candidate
    logic local_read_ok;
    logic remote_read_ok;
    logic peer_read_ok;
    logic read_pick_remote;
    logic local_write_ok;
    logic remote_write_ok;
    logic write_pick_remote;
    logic write_ok;
    logic coh_write_ok;
    logic retry_ok;
    logic local_held;
    logic remote_held;
    logic retry_held;

    assign local_held = recall_held(local_read_head_i[d].coh, local_read_head_i[d].line);
    assign remote_held = recall_held(remote_read_head_i[d].coh, remote_read_head_i[d].line);
    assign retry_held = recall_held(coh_retry_head_i[d].coh, coh_retry_head_i[d].line);

    assign local_read_ok = local_read_valid_i[d] && home_enable_i && !local_wait_i[d] &&
        read_room_i[d][0] &&
        !line_busy_i[{1'b0, local_read_head_i[d].tracker[TrackerIndexWidth-1:0]}] &&
        (!local_read_head_i[d].coh || coh_room_i[d]) && !local_held;
    assign remote_read_ok = remote_read_valid_i[d] && home_enable_i && read_room_i[d][1] &&
        !session_reset_i &&
        !line_busy_i[{1'b1, remote_read_head_i[d].tracker[TrackerIndexWidth-1:0]}] &&
        !coh_dropped_i[{1'b1, remote_read_head_i[d].tracker}] &&
        (!remote_read_head_i[d].coh || (coh_room_i[d] && !coh_clearing_i[d])) && !remote_held;

    // A cancelled peer read goes ahead of the remote head only. Its AR, line
    // buffer entry and response place are still its own.
    assign retry_ok = coh_retry_valid_i[d] && coh_room_i[d] && !session_reset_i && !retry_held;
    assign peer_read_ok = retry_ok || remote_read_ok;
    assign read_pick_remote = peer_read_ok && (!local_read_ok || read_prefer_remote_q[d]);

    // Writes leave in arrival order, so only the older head may go
    assign local_write_ok = local_write_valid_i[d];
    assign remote_write_ok = remote_write_valid_i[d] && !session_reset_i;
    assign write_pick_remote = remote_write_ok && (!local_write_ok || order_before(
        remote_write_head_i[d].order, local_write_head_i[d].order
    ));
    assign write_ok = (local_write_ok || remote_write_ok) && outstanding_room_i[d] &&
        home_enable_i && (write_pick_remote ? write_room_i[d][1] : write_room_i[d][0]);

    // A local or orphaned write-back that lc_sf refused gives the next write
    // cycle to the write heads. It may wait for a peer write-back of its line
    // that is one of them.
    assign coh_write_ok = coh_write_valid_i[d] && outstanding_room_i[d] &&
        !(write_yield_q[d] && write_ok && (coh_write_kind_i[d] != LC_HOME_WR_DIRTY));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_cand_valid_q[d]  <= 1'b0;
        write_cand_valid_q[d] <= 1'b0;
      end else begin
        read_cand_valid_q[d]  <= init_done_i && (local_read_ok || remote_read_ok || retry_ok);
        write_cand_valid_q[d] <= init_done_i && (write_ok || coh_write_ok);
      end
    end

    always_ff @(posedge clk_i) begin
      read_cand_remote_q[d] <= read_pick_remote;
      read_cand_head_q[d]   <= read_pick_remote ? remote_read_head_i[d] : local_read_head_i[d];
      read_cand_retry_q[d]  <= read_pick_remote && retry_ok;
      if (read_pick_remote && retry_ok) read_cand_head_q[d] <= coh_retry_head_i[d];
      write_cand_remote_q[d] <= write_pick_remote && !coh_write_ok;
      write_cand_head_q[d] <= write_pick_remote ? remote_write_head_i[d] : local_write_head_i[d];
      write_cand_slot_q[d] <= local_write_slot_i[d];
      write_cand_kind_q[d]   <= (write_pick_remote && remote_write_head_i[d].coh) ?
          LC_HOME_WR_PEER_WB : LC_HOME_WR_PLAIN;
      if (coh_write_ok) begin
        write_cand_head_q[d] <= coh_write_head_i[d];
        write_cand_kind_q[d] <= coh_write_kind_i[d];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_prefer_remote_q <= '0;
    end else if (read_offer_i) begin
      read_prefer_remote_q[read_prep_domain_o] <= !read_prep_remote_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_yield_q <= '0;
    end else if (write_offer_i) begin
      write_yield_q[write_prep_domain_o] <= !write_started_i &&
          (write_prep_kind_o inside {LC_HOME_WR_LOCAL_WB, LC_HOME_WR_ORPHAN});
    end
  end

  // Prepare the owner's operation in the cycle before it starts
  logic read_prep_valid_d;
  logic write_prep_valid_d;

  assign read_prep_valid_d = (next_turn_cycle_i == TurnCycleWidth'(ReadCycle)) &&
      next_owner_ok_i && read_cand_valid_q[next_owner_i] &&
      !(read_cand_remote_q[next_owner_i] && session_reset_i);
  assign write_prep_valid_d = (next_turn_cycle_i == TurnCycleWidth'(WriteCycle)) &&
      next_owner_ok_i && write_cand_valid_q[next_owner_i] &&
      !(write_cand_remote_q[next_owner_i] && session_reset_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_prep_valid_o  <= 1'b0;
      write_prep_valid_o <= 1'b0;
    end else begin
      read_prep_valid_o  <= read_prep_valid_d;
      write_prep_valid_o <= write_prep_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_turn_cycle_i == TurnCycleWidth'(ReadCycle)) begin
      read_prep_domain_o <= next_owner_i;
      read_prep_remote_o <= read_cand_remote_q[next_owner_i];
      read_prep_head_o   <= read_cand_head_q[next_owner_i];
      read_prep_retry_o  <= read_cand_retry_q[next_owner_i];
    end
    if (next_turn_cycle_i == TurnCycleWidth'(WriteCycle)) begin
      write_prep_domain_o <= next_owner_i;
      write_prep_remote_o <= write_cand_remote_q[next_owner_i];
      write_prep_head_o   <= write_cand_head_q[next_owner_i];
      write_prep_slot_o   <= write_cand_slot_q[next_owner_i];
      write_prep_kind_o   <= write_cand_kind_q[next_owner_i];
    end
  end

  // The check of the next cycle, if it starts, is the one being prepared now
  always_comb begin
    label_ahead_o = '0;
    label_ahead_o.ownership = (next_turn_cycle_i != TurnCycleWidth'(WriteCycle)) &&
        read_cand_head_q[next_owner_i].coh &&
        (read_cand_head_q[next_owner_i].op inside {LC_COH_RD_UNIQUE, LC_COH_CLEAN_UNIQUE});
    if (next_turn_cycle_i == TurnCycleWidth'(WriteCycle)) begin
      label_ahead_o.domain = next_owner_i;
      label_ahead_o.write  = 1'b1;
      label_ahead_o.line   = write_cand_head_q[next_owner_i].line;
      label_ahead_o.pid    = write_cand_head_q[next_owner_i].pid;
    end else begin
      label_ahead_o.domain = next_owner_i;
      label_ahead_o.write  = 1'b0;
      label_ahead_o.line   = read_cand_head_q[next_owner_i].line;
      label_ahead_o.pid    = read_cand_head_q[next_owner_i].pid;
    end
  end
  assign label_ahead_valid_o = read_prep_valid_d || write_prep_valid_d;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the reset, which is only an assertion input

  // Local reads and writes of the queues wait for the home to be enabled,
  // and local reads also for the domain's held peer writes. The sampled
  // vector is declared outside the loop because Verilator gives every
  // instance of a generate loop one shared $past register for a signal
  // declared in the loop body.
  logic [NumDomains-1:0] read_allowed;
  assign read_allowed = {NumDomains{home_enable_i}} & ~local_wait_i;

  for (genvar d = 0; d < NumDomains; d++) begin : g_check
    a_coh_write_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        coh_write_valid_i[d] |-> coh_write_kind_i[d] != LC_HOME_WR_PLAIN)
    else $error("lc_home_pick: coherent write candidate of the plain kind");

    a_retry_coherent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        coh_retry_valid_i[d] |-> coh_retry_head_i[d].coh)
    else $error("lc_home_pick: retried read that is not coherent");

    a_local_read_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_cand_valid_q[d] && !read_cand_remote_q[d] |-> $past(
        read_allowed[d]
    ))
    else $error("lc_home_pick: local read candidate while the home holds local reads");

    a_local_write_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_cand_valid_q[d] && write_cand_kind_q[d] == LC_HOME_WR_PLAIN |-> $past(
        home_enable_i
    ))
    else $error("lc_home_pick: plain write candidate while the home is disabled");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
