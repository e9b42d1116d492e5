// Label table banks, bank switch and shadow copy
//
// Bank active_bank_q serves the checks and the configuration reads, and the
// other bank is the shadow. A switch only flips active_bank_q. The entries
// written as shadow only since the last switch are marked stale, and after
// the flip they are copied from the new active bank into the new shadow, in
// cycles where the checks and the configuration port leave the label ports
// free. Each bank keeps two copies, one read at the page label and one at the
// requester label, so a check reads both in one cycle.

module lc_label_table
  import lc_pkg::*;
#(
    parameter int unsigned LabelEntries = 256,
    localparam int unsigned LabelAddrWidth = (LabelEntries > 1) ? $clog2(LabelEntries) : 1,
    localparam int unsigned LabelWidth = 2 * LabelHalfWidth
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Initialization sweep of both banks
    input logic                      sweep_i,
    input logic [LabelAddrWidth-1:0] sweep_index_i,

    // Check in its label read cycle
    input logic                      check_i,
    input logic [LabelAddrWidth-1:0] check_page_i,
    input logic [LabelAddrWidth-1:0] check_requester_i,

    // Configuration access in its read cycle and in its commit
    input logic                            cfg_stage1_i,
    input lc_lbl_op_e                      cfg_op_i,
    input logic       [LabelAddrWidth-1:0] cfg_index_i,
    input logic       [    LabelWidth-1:0] cfg_wdata_i,
    input logic       [LabelAddrWidth-1:0] cfg_requester_i,
    input logic       [LabelAddrWidth-1:0] cfg_label_i,
    input logic                            label_commit_i,
    input logic                            shadow_commit_i,

    input  logic swap_i,
    output logic copy_busy_o,

    // Active page and requester entries and the shadow entry, read in the
    // cycle before
    output logic [LabelWidth-1:0] page_label_o,
    output logic [LabelWidth-1:0] requester_label_o,
    output logic [LabelWidth-1:0] shadow_label_o
);

  typedef logic [LabelWidth-1:0] label_t;

  // The access of the cycle, under the names of lc_label
  logic sweep_label;
  logic stage1_valid_q;
  logic cfg_stage1_q;
  lc_lbl_op_e cfg_op_q;
  logic [LabelAddrWidth-1:0] cfg_index_q;
  logic label_commit_q;
  logic shadow_commit_q;
  logic cfg_label_read;
  logic shadow_from_active_q;
  label_t page_label;
  label_t requester_label;

  assign sweep_label = sweep_i;
  assign stage1_valid_q = check_i;
  assign cfg_stage1_q = cfg_stage1_i;
  assign cfg_op_q = cfg_op_i;
  assign cfg_index_q = cfg_index_i;
  assign label_commit_q = label_commit_i;
  assign shadow_commit_q = shadow_commit_i;

  // Label writes read both banks first, like a label read
  assign cfg_label_read = (cfg_op_q == LC_LBL_LABEL_READ) ||
      (cfg_op_q == LC_LBL_LABEL_WRITE) || (cfg_op_q == LC_LBL_SHADOW_WRITE);

  localparam int unsigned HalfEntries = LabelEntries / 2;
  localparam int unsigned HalfWidth = (HalfEntries > 1) ? $clog2(HalfEntries) : 1;

  if (LabelEntries < 2 || (LabelEntries & (LabelEntries - 1)) != 0) begin : g_label_check
    $fatal(1, "lc_label_table: the label table must hold a power of two of at least two entries");
  end

  logic label_req;
  logic label_we;
  logic [LabelAddrWidth-1:0] page_label_addr;
  logic [LabelAddrWidth-1:0] requester_label_addr;
  label_t label_wdata;

  logic active_bank_q;
  logic label_read_bank_q;
  logic copy_busy_q;
  logic [LabelEntries-1:0] stale_q;
  logic copy_read;
  logic copy_read_q;
  logic copy_first_q;
  logic copy_second_q;
  logic low_found;
  logic high_found;
  logic [HalfWidth-1:0] low_index;
  logic [HalfWidth-1:0] high_index;
  logic [1:0] read_valid_q;
  logic [HalfWidth-1:0] read_low_index_q;
  logic [HalfWidth-1:0] read_high_index_q;
  logic [1:0] copy_valid_q;
  logic [HalfWidth-1:0] copy_low_index_q;
  logic [HalfWidth-1:0] copy_high_index_q;
  label_t copy_low_q;
  label_t copy_high_q;

  // Each copy read takes one stale entry of the lower half on the page side
  // and one of the upper half on the requester side
  lc_sf_first #(
      .Width(HalfEntries)
  ) u_low_pick (
      .bits_i (stale_q[HalfEntries-1:0]),
      .found_o(low_found),
      .index_o(low_index)
  );

  lc_sf_first #(
      .Width(HalfEntries)
  ) u_high_pick (
      .bits_i (stale_q[LabelEntries-1:HalfEntries]),
      .found_o(high_found),
      .index_o(high_index)
  );

  // The pair read is registered before it is written, which keeps the macro
  // outputs away from the macro inputs. Its two writes overlap the next read.
  assign copy_read = copy_busy_q && (low_found || high_found) && !copy_read_q && !sweep_label &&
      !label_commit_q && !shadow_commit_q && !cfg_stage1_q && !stage1_valid_q;

  always_comb begin
    label_req            = 1'b0;
    label_we             = 1'b0;
    page_label_addr      = check_page_i;
    requester_label_addr = check_requester_i;
    label_wdata          = '0;
    if (sweep_label) begin
      label_req            = 1'b1;
      label_we             = 1'b1;
      page_label_addr      = sweep_index_i;
      requester_label_addr = sweep_index_i;
    end else if (label_commit_q) begin
      label_req            = 1'b1;
      label_we             = 1'b1;
      page_label_addr      = cfg_index_q;
      requester_label_addr = cfg_index_q;
      label_wdata          = cfg_wdata_i;
    end else if (cfg_stage1_q && cfg_label_read) begin
      label_req       = 1'b1;
      page_label_addr = cfg_index_q;
    end else if (cfg_stage1_q && (cfg_op_q == LC_LBL_CFG_CHECK)) begin
      label_req            = 1'b1;
      page_label_addr      = cfg_label_i;
      requester_label_addr = cfg_requester_i;
    end else if (stage1_valid_q) begin
      label_req = 1'b1;
    end else if (copy_read) begin
      label_req            = 1'b1;
      page_label_addr      = {1'b0, low_index};
      requester_label_addr = {1'b1, high_index};
    end
  end

  // Shadow bank ports
  logic shadow_req;
  logic shadow_we;
  logic [LabelAddrWidth-1:0] shadow_addr;
  label_t shadow_wdata;
  logic shadow_read;

  // A shadow read during the copy answers with the active entry, which the
  // shadow entry is about to become
  assign shadow_read = cfg_stage1_q && cfg_label_read && !copy_busy_q;

  always_comb begin
    shadow_req   = 1'b0;
    shadow_we    = 1'b0;
    shadow_addr  = cfg_index_q;
    shadow_wdata = cfg_wdata_i;
    if (sweep_label) begin
      shadow_req   = 1'b1;
      shadow_we    = 1'b1;
      shadow_addr  = sweep_index_i;
      shadow_wdata = '0;
    end else if (label_commit_q || shadow_commit_q) begin
      shadow_req = 1'b1;
      shadow_we  = 1'b1;
    end else if (copy_first_q && copy_valid_q[0]) begin
      shadow_req   = 1'b1;
      shadow_we    = 1'b1;
      shadow_addr  = {1'b0, copy_low_index_q};
      shadow_wdata = copy_low_q;
    end else if (copy_second_q && copy_valid_q[1]) begin
      shadow_req   = 1'b1;
      shadow_we    = 1'b1;
      shadow_addr  = {1'b1, copy_high_index_q};
      shadow_wdata = copy_high_q;
    end else if (shadow_read) begin
      shadow_req = 1'b1;
    end
  end

  // Bank switch and copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_bank_q        <= 1'b0;
      label_read_bank_q    <= 1'b0;
      copy_busy_q          <= 1'b0;
      stale_q              <= '0;
      copy_read_q          <= 1'b0;
      copy_first_q         <= 1'b0;
      copy_second_q        <= 1'b0;
      read_valid_q         <= '0;
      read_low_index_q     <= '0;
      read_high_index_q    <= '0;
      copy_valid_q         <= '0;
      copy_low_index_q     <= '0;
      copy_high_index_q    <= '0;
      shadow_from_active_q <= 1'b0;
    end else begin
      label_read_bank_q    <= active_bank_q;
      shadow_from_active_q <= cfg_stage1_q && !shadow_read;
      copy_read_q          <= copy_read;
      copy_first_q         <= copy_read_q;
      copy_second_q        <= copy_first_q;
      if (swap_i) begin
        active_bank_q <= !active_bank_q;
        copy_busy_q   <= 1'b1;
      end else if (copy_busy_q && !low_found && !high_found && !copy_read_q && !copy_first_q &&
                   !copy_second_q) begin
        copy_busy_q <= 1'b0;
      end
      if (copy_read) begin
        read_valid_q      <= {high_found, low_found};
        read_low_index_q  <= low_index;
        read_high_index_q <= high_index;
        if (low_found) stale_q[{1'b0, low_index}] <= 1'b0;
        if (high_found) stale_q[{1'b1, high_index}] <= 1'b0;
      end
      if (copy_read_q) begin
        copy_valid_q      <= read_valid_q;
        copy_low_index_q  <= read_low_index_q;
        copy_high_index_q <= read_high_index_q;
      end
      if (shadow_commit_q) stale_q[cfg_index_q] <= 1'b1;
      if (label_commit_q) stale_q[cfg_index_q] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_read_q) begin
      copy_low_q  <= page_label;
      copy_high_q <= requester_label;
    end
  end

  assign copy_busy_o = copy_busy_q;

  // Label banks
  label_t [1:0] page_rdata;
  label_t [1:0] requester_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_label_bank
    logic active;

    assign active = active_bank_q == 1'(b);

    lc_ram_1rw #(
        .Depth(LabelEntries),
        .Width(LabelWidth)
    ) u_page_label_ram (
        .clk_i  (clk_i),
        .req_i  (active ? label_req : shadow_req),
        .we_i   (active ? label_we : shadow_we),
        .addr_i (active ? page_label_addr : shadow_addr),
        .wdata_i(active ? label_wdata : shadow_wdata),
        .rdata_o(page_rdata[b])
    );

    lc_ram_1rw #(
        .Depth(LabelEntries),
        .Width(LabelWidth)
    ) u_requester_label_ram (
        .clk_i  (clk_i),
        .req_i  (active ? label_req : shadow_req),
        .we_i   (active ? label_we : shadow_we),
        .addr_i (active ? requester_label_addr : shadow_addr),
        .wdata_i(active ? label_wdata : shadow_wdata),
        .rdata_o(requester_rdata[b])
    );
  end

  // Read data belongs to the bank that was active in the read cycle
  assign page_label = page_rdata[label_read_bank_q];
  assign requester_label = requester_rdata[label_read_bank_q];
  assign page_label_o = page_label;
  assign requester_label_o = requester_label;
  assign shadow_label_o = shadow_from_active_q ? page_label : page_rdata[!label_read_bank_q];

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the reset, which is only an assertion input
  a_label_port_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage1_valid_q |-> !(label_commit_q || cfg_stage1_q || sweep_label || copy_read))
  else $error("lc_label_table: check meets a label table access");

  // Bank switch and copy. The copy needs half the turns from the switch at
  // most, because the configuration port takes at most every other one.
  localparam int unsigned CopyBound = 4 * LabelEntries + 1;

  a_stale_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_commit_q |-> !copy_busy_q)
  else $error("lc_label_table: shadow write during the copy");

  a_copy_port_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_first_q || copy_second_q |-> !(label_commit_q || shadow_commit_q || sweep_label))
  else $error("lc_label_table: shadow copy meets a label table write");

  a_copy_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      swap_i |-> ##[1:CopyBound] !copy_busy_q)
  else $error("lc_label_table: shadow copy longer than its bound");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
