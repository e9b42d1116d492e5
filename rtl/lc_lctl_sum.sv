// Checksums of the must-match tables
//
// We walk the 65 register words of the schedule, the partition table and the
// region table, one word per cycle and without end, and run a CRC-32 over the
// active and the shadow copy side by side. At the end of each pass both sums
// and an exact compare of the two copies are registered. The word mux and the
// CRC step sit in separate pipeline stages.

module lc_lctl_sum
  import lc_pkg::*;
  import lc_cfg_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions also use the reset, in their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the schedule, the regions and the partitions are walked
    input lc_tables_t active_i,
    input lc_tables_t shadow_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [TableSumWidth-1:0] active_sum_o,
    output logic [TableSumWidth-1:0] shadow_sum_o,
    output logic                     same_o
);

  localparam int unsigned NumWords = 1 + MaxPartitions + 3 * MaxRegions;
  localparam int unsigned IndexWidth = $clog2(NumWords);
  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(NumWords - 1);
  localparam logic [TableSumWidth-1:0] SumSeed = '1;

  typedef logic [NumWords-1:0][ApbAddrWidth-1:0] address_list_t;

  // Register order: SCHEDULE, PARTITION[p], then base, limit and attributes
  // of each region
  function automatic address_list_t word_addresses();
    address_list_t list;
    list[0] = OffsetSchedule;
    for (int p = 0; p < MaxPartitions; p++) begin
      list[1+p] = OffsetPartition + ApbAddrWidth'(4 * p);
    end
    for (int r = 0; r < MaxRegions; r++) begin
      for (int f = 0; f < 3; f++) begin
        list[1+MaxPartitions+3*r+f] = OffsetRegion + ApbAddrWidth'(16 * r + 4 * f);
      end
    end
    return list;
  endfunction

  localparam address_list_t WordAddress = word_addresses();

  function automatic logic [TableSumWidth-1:0] crc_word(input logic [TableSumWidth-1:0] crc_in,
                                                        input logic [ApbDataWidth-1:0] word);
    logic [TableSumWidth-1:0] crc;
    logic feedback;
    crc = crc_in;
    for (int i = ApbDataWidth - 1; i >= 0; i--) begin
      feedback = crc[TableSumWidth-1] ^ word[i];
      crc = {crc[TableSumWidth-2:0], 1'b0};
      if (feedback) crc = crc ^ CrcPoly;
    end
    return crc;
  endfunction

  // Register words of both copies
  logic [NumWords-1:0][ApbDataWidth-1:0] active_words;
  logic [NumWords-1:0][ApbDataWidth-1:0] shadow_words;

  always_comb begin
    for (int k = 0; k < NumWords; k++) begin
      active_words[k] = table_read(Cfg, active_i, WordAddress[k]);
      shadow_words[k] = table_read(Cfg, shadow_i, WordAddress[k]);
    end
  end

  // Walk and word stage
  logic [  IndexWidth-1:0] index_q;
  logic [ApbDataWidth-1:0] active_word_q;
  logic [ApbDataWidth-1:0] shadow_word_q;
  logic                    word_first_q;
  logic                    word_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      active_word_q <= '0;
      shadow_word_q <= '0;
      word_first_q <= 1'b0;
      word_last_q <= 1'b0;
    end else begin
      index_q <= (index_q == LastIndex) ? '0 : index_q + 1'b1;
      active_word_q <= active_words[index_q];
      shadow_word_q <= shadow_words[index_q];
      word_first_q <= index_q == '0;
      word_last_q <= index_q == LastIndex;
    end
  end

  // CRC stage
  logic [TableSumWidth-1:0] active_crc_q;
  logic [TableSumWidth-1:0] shadow_crc_q;
  logic                     differ_q;
  logic [TableSumWidth-1:0] active_crc;
  logic [TableSumWidth-1:0] shadow_crc;
  logic                     differ;

  assign active_crc = crc_word(word_first_q ? SumSeed : active_crc_q, active_word_q);
  assign shadow_crc = crc_word(word_first_q ? SumSeed : shadow_crc_q, shadow_word_q);
  assign differ = (active_word_q != shadow_word_q) || (differ_q && !word_first_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_crc_q <= '0;
      shadow_crc_q <= '0;
      differ_q <= 1'b0;
      active_sum_o <= '0;
      shadow_sum_o <= '0;
      same_o <= 1'b0;
    end else begin
      active_crc_q <= active_crc;
      shadow_crc_q <= shadow_crc;
      differ_q <= differ;
      if (word_last_q) begin
        active_sum_o <= active_crc;
        shadow_sum_o <= shadow_crc;
        same_o <= !differ;
      end
    end
  end

`ifndef SYNTHESIS
  a_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) index_q <= LastIndex)
  else $error("lc_lctl_sum: walk index out of range");

  a_first_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(word_first_q && word_last_q))
  else $error("lc_lctl_sum: pass of one word");

  a_same_sums :
  assert property (@(posedge clk_i) disable iff (!rst_ni) same_o && $past(
      word_last_q
  ) |-> active_sum_o == shadow_sum_o)
  else $error("lc_lctl_sum: equal copies with different sums");
`endif

endmodule
