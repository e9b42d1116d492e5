// Page tag and region recall sequencer
//
// A tag write to a word with a coherent page homed here comes to us with the
// old and the new word instead of going to the tag store. We first decide, one
// page per cycle, which pages change tag and lie in a coherent region of this
// home, then offer one recall line start per home turn of the page's domain
// in its non-memory cycle, until all 64 lines of every such page have started.
// Once no recall transaction is open the new word goes to the tag store. Reads
// of every page of the word are held from the start to that write. A region
// recall instead has the filter walk report the peer's lines of the region,
// starts each of them the same way, and holds the region's pages until the
// switch epoch or a release.

module lc_home_recall
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    localparam int unsigned TagWordWidth = TagWidth * TagsPerWord,
    localparam int unsigned RegionIndexWidth = $clog2(MaxRegions)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic die_id_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the turn, the turn cycle, the home calendar and the regions are read
    input lc_time_t time_i,
    input lc_tables_t tables_i,
    // verilator lint_on UNUSEDSIGNAL

    // Tag write of a coherent word, from lc_cfg
    input logic                               start_i,
    input lc_lbl_cfg_req_t                    start_req_i,
    input logic            [TagWordWidth-1:0] start_old_i,

    // Region recall from lc_cfg, and its end at the switch epoch or release
    input logic                        region_start_i,
    input logic [RegionIndexWidth-1:0] region_i,
    input logic                        region_end_i,

    // Status
    output logic                        busy_o,
    output logic [     TagsPerWord-1:0] pages_o,
    output logic                        region_busy_o,
    output logic                        region_done_o,
    output logic [RegionIndexWidth-1:0] region_last_o,

    // Filter walk of the region
    output lc_sf_pkg::lc_sf_region_walk_t walk_o,
    input  lc_sf_pkg::lc_sf_region_find_t find_i,

    // Coherent reads of these pages wait while the hold is up
    output logic                 hold_valid_o,
    output logic [PageWidth-1:0] hold_base_o,
    output logic [PageWidth-1:0] hold_limit_o,

    // Line starts, offered in turn cycle 2 of the page's domain
    output logic         offer_valid_o,
    output line_offset_t offer_line_o,
    input  logic         offer_started_i,
    input  logic         open_i,

    // New word to the tag store, kept up until it is written
    output logic            apply_valid_o,
    output lc_lbl_cfg_req_t apply_o,
    input  logic            apply_done_i
);

  localparam int unsigned NumRegions = Cfg.region_entries;
  localparam int unsigned NoMemoryCycle = 2;
  localparam int unsigned LinesPerPage = 1 << (LineOffsetWidth - PageWidth);
  localparam int unsigned LineIndexWidth = LineOffsetWidth - PageWidth;
  localparam int unsigned PageIndexWidth = $clog2(TagsPerWord);
  localparam int unsigned SettleCycles = 4;

  typedef enum logic [2:0] {
    StIdle,
    StScan,
    StLines,
    StDrain,
    StApply
  } state_e;

  typedef logic [PageIndexWidth-1:0] page_index_t;
  typedef logic [PageWidth-1:0] page_t;

  state_e state_q;
  logic [TagWordIndexWidth-1:0] word_q;
  logic [TagWordWidth-1:0] old_q;
  logic [TagWordWidth-1:0] new_q;

  // Scan: stage A matches page k against every region, stage B picks the
  // first hit and decides
  logic [PageIndexWidth:0] scan_count_q;
  logic scan_a_valid;
  page_index_t scan_a_page;
  logic scan_b_valid_q;
  page_index_t scan_b_page_q;
  logic [NumRegions-1:0] hit_q;
  logic changed_q;
  logic [TagsPerWord-1:0] mask_q;
  logic [TagsPerWord-1:0] pages_q;
  domain_t [TagsPerWord-1:0] page_domain_q;

  assign scan_a_valid = (state_q == StScan) && (scan_count_q < (PageIndexWidth + 1)'(TagsPerWord));
  assign scan_a_page  = page_index_t'(scan_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_b_valid_q <= 1'b0;
    end else begin
      scan_b_valid_q <= scan_a_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_a_valid) begin
      for (int r = 0; r < NumRegions; r++) begin
        hit_q[r] <= tables_i.region[r].valid && lc_region_pkg::page_in_range(
            {word_q, scan_a_page}, tables_i.region[r].base_page, tables_i.region[r].limit_page);
      end
      changed_q <= old_q[TagWidth*scan_a_page+:TagWidth] != new_q[TagWidth*scan_a_page+:TagWidth];
      scan_b_page_q <= scan_a_page;
    end
  end

  logic recall_page;
  domain_t recall_domain;

  always_comb begin
    logic found;
    found = 1'b0;
    recall_page = 1'b0;
    recall_domain = '0;
    for (int r = 0; r < NumRegions; r++) begin
      if (hit_q[r] && !found) begin
        found = 1'b1;
        recall_page = changed_q && (tables_i.region[r].cls == LC_CLASS_COHERENT) &&
            (tables_i.region[r].home_die == die_id_i);
        for (int d = MaxDomains - 1; d >= 0; d--) begin
          if (tables_i.region[r].domain_mask[d]) recall_domain = domain_t'(d);
        end
      end
    end
  end

  // Lines: the lowest page left, one line start per home turn of its domain
  page_index_t page;
  logic [LineIndexWidth-1:0] line_q;
  logic last_line;
  logic [TagsPerWord-1:0] mask_left;

  always_comb begin
    page = '0;
    for (int k = TagsPerWord - 1; k >= 0; k--) begin
      if (mask_q[k]) page = page_index_t'(k);
    end
  end

  // The offer is prepared in turn cycle 1 so that it reaches lc_sf from
  // flops. A start can only happen in turn cycle 2, so the prepared line is
  // never stale.
  logic offer_ready_q;
  line_offset_t offer_line_q;

  logic region_offer;
  line_offset_t line_found_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_ready_q <= 1'b0;
    end else begin
      offer_ready_q <= (time_i.turn_cycle == TurnCycleWidth'(NoMemoryCycle - 1)) &&
          (((state_q == StLines) && (tables_i.home_owner[time_i.turn] == page_domain_q[page])) ||
           region_offer);
    end
  end

  always_ff @(posedge clk_i) begin
    offer_line_q <= region_offer ? line_found_q : {word_q, page, line_q};
  end

  assign offer_line_o = offer_line_q;
  assign offer_valid_o = offer_ready_q && time_i.run &&
      (time_i.turn_cycle == TurnCycleWidth'(NoMemoryCycle));
  assign last_line = line_q == LineIndexWidth'(LinesPerPage - 1);

  always_comb begin
    mask_left = mask_q;
    mask_left[page] = 1'b0;
  end

  // Drain: recall entries are seen through registered flags, so we let them
  // settle before we trust open_i
  logic [$clog2(SettleCycles+1)-1:0] settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      scan_count_q  <= '0;
      mask_q        <= '0;
      pages_q       <= '0;
      page_domain_q <= '0;
      line_q        <= '0;
      settle_q      <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q      <= StScan;
            scan_count_q <= '0;
            mask_q       <= '0;
            line_q       <= '0;
          end
        end

        StScan: begin
          if (scan_a_valid) scan_count_q <= scan_count_q + 1'b1;
          if (scan_b_valid_q) begin
            mask_q[scan_b_page_q] <= recall_page;
            page_domain_q[scan_b_page_q] <= recall_domain;
          end
          if (scan_b_valid_q && (scan_b_page_q == page_index_t'(TagsPerWord - 1))) begin
            pages_q <= {recall_page, mask_q[TagsPerWord-2:0]};
            state_q <= ({recall_page, mask_q[TagsPerWord-2:0]} == '0) ? StApply : StLines;
          end
        end

        StLines: begin
          if (offer_valid_o && offer_started_i) begin
            line_q <= line_q + 1'b1;
            if (last_line) begin
              mask_q <= mask_left;
              if (mask_left == '0) begin
                state_q  <= StDrain;
                settle_q <= '0;
              end
            end
          end
        end

        StDrain: begin
          if (settle_q != ($clog2(SettleCycles + 1))'(SettleCycles)) settle_q <= settle_q + 1'b1;
          else if (!open_i) state_q <= StApply;
        end

        StApply: begin
          if (apply_done_i) state_q <= StIdle;
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) begin
      word_q <= start_req_i.index;
      old_q  <= start_old_i;
      new_q  <= start_req_i.wdata;
    end
  end

  // Region recall
  typedef enum logic [1:0] {
    RgIdle,
    RgWalk,
    RgClose,
    RgHeld
  } region_state_e;

  region_state_e region_state_q;
  logic [RegionIndexWidth-1:0] region_q;
  domain_t region_domain_q;
  page_t region_base_q;
  page_t region_limit_q;
  logic line_waits_q;
  logic [$clog2(SettleCycles+1)-1:0] region_settle_q;
  logic region_started;
  domain_t start_domain;

  always_comb begin
    start_domain = '0;
    for (int d = MaxDomains - 1; d >= 0; d--) begin
      if (tables_i.region[region_i].domain_mask[d]) start_domain = domain_t'(d);
    end
  end

  assign region_offer = (region_state_q == RgWalk) && line_waits_q &&
      (tables_i.home_owner[time_i.turn] == region_domain_q);
  assign region_started = (region_state_q == RgWalk) && offer_valid_o && offer_started_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_state_q  <= RgIdle;
      region_q        <= '0;
      region_domain_q <= '0;
      region_base_q   <= '0;
      region_limit_q  <= '0;
      line_waits_q    <= 1'b0;
      region_settle_q <= '0;
    end else begin
      unique case (region_state_q)
        RgIdle: begin
          if (region_start_i) begin
            region_state_q  <= RgWalk;
            region_q        <= region_i;
            region_domain_q <= start_domain;
            region_base_q   <= tables_i.region[region_i].base_page;
            region_limit_q  <= tables_i.region[region_i].limit_page;
            line_waits_q    <= 1'b0;
          end
        end

        RgWalk: begin
          if (find_i.found) line_waits_q <= 1'b1;
          else if (region_started) line_waits_q <= 1'b0;
          if (find_i.walked && !line_waits_q) begin
            region_state_q  <= RgClose;
            region_settle_q <= '0;
          end
        end

        RgClose: begin
          if (region_settle_q != ($clog2(SettleCycles + 1))'(SettleCycles)) begin
            region_settle_q <= region_settle_q + 1'b1;
          end else if (!open_i) begin
            region_state_q <= RgHeld;
          end
        end

        RgHeld: ;

        default: region_state_q <= RgIdle;
      endcase

      if (region_end_i) region_state_q <= RgIdle;
    end
  end

  always_ff @(posedge clk_i) begin
    if (find_i.found) line_found_q <= find_i.line;
  end

  always_comb begin
    walk_o = '0;
    walk_o.valid = region_state_q == RgWalk;
    walk_o.domain = region_domain_q;
    walk_o.base_page = region_base_q;
    walk_o.limit_page = region_limit_q;
    walk_o.line_waits = line_waits_q;
  end

  assign region_busy_o = region_state_q != RgIdle;
  assign region_done_o = region_state_q == RgHeld;
  assign region_last_o = region_q;

  assign busy_o = state_q != StIdle;
  assign pages_o = pages_q;
  assign hold_valid_o = (state_q != StIdle) || (region_state_q != RgIdle);
  assign hold_base_o = (region_state_q != RgIdle) ? region_base_q : {word_q, 3'b000};
  assign hold_limit_o = (region_state_q != RgIdle) ? region_limit_q : {word_q, 3'b111};
  assign apply_valid_o = state_q == StApply;
  assign apply_o = '{op: LC_LBL_TAG_WRITE, index: word_q, wdata: new_q};

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the reset, which is only an assertion input
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle)
  else $error("lc_home_recall: tag write of a coherent word while a recall runs");

  a_start_is_tag_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> start_req_i.op == LC_LBL_TAG_WRITE)
  else $error("lc_home_recall: recall started by a request that is not a tag write");

  a_started_when_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_started_i |-> offer_valid_o)
  else $error("lc_home_recall: line start reported without an offer");

  a_lines_have_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StLines |-> mask_q != '0)
  else $error("lc_home_recall: line starts with no page left");

  a_one_recall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((state_q != StIdle) && (region_state_q != RgIdle)))
  else $error("lc_home_recall: tag recall and region recall at once");

  a_region_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      region_start_i |-> region_state_q == RgIdle && state_q == StIdle && !start_i)
  else $error("lc_home_recall: region recall started while a recall runs or holds");

  a_found_while_walking :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      find_i.found && region_state_q == RgWalk |-> !line_waits_q)
  else $error("lc_home_recall: filter walk found a line while another waits");

  a_apply_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_done_i |-> state_q == StApply)
  else $error("lc_home_recall: tag store write reported outside the apply step");

  a_apply_keeps_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply_valid_o && !apply_done_i |=> $stable(
      apply_o
  ))
  else $error("lc_home_recall: new word changed while waiting for the tag store");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
