// Checksums of the must-match tables
//
// The CRC-32 over the 65 register words of the schedule, the partition table
// and the region table is linear in the table bits, so each sum bit is the
// parity of a fixed subset of those bits, inverted where the seed alone would
// set it. We work the subsets out at elaboration and take the parities of the
// active and the shadow copy directly, so both sums belong to the tables of
// the same cycle. The exact compare of the two copies is registered.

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
    // Only the schedule, the regions and the partitions are summed
    input lc_tables_t active_i,
    input lc_tables_t shadow_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [TableSumWidth-1:0] active_sum_o,
    output logic [TableSumWidth-1:0] shadow_sum_o,
    output logic                     same_o
);

  localparam int unsigned NumWords = 1 + MaxPartitions + 3 * MaxRegions;
  localparam int unsigned NumBits = NumWords * ApbDataWidth;
  localparam int unsigned SumIndexWidth = $clog2(TableSumWidth);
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

  // One zero bit through the CRC register
  function automatic logic [TableSumWidth-1:0] crc_shift(input logic [TableSumWidth-1:0] crc);
    logic [TableSumWidth-1:0] shifted;
    shifted = {crc[TableSumWidth-2:0], 1'b0};
    if (crc[TableSumWidth-1]) shifted = shifted ^ CrcPoly;
    return shifted;
  endfunction

  // The seed after all the table bits, as if they were zero
  function automatic logic [TableSumWidth-1:0] sum_offset();
    logic [TableSumWidth-1:0] crc;
    crc = SumSeed;
    for (int k = 0; k < NumWords; k++) begin
      for (int i = 0; i < ApbDataWidth; i++) crc = crc_shift(crc);
    end
    return crc;
  endfunction

  // Table bits that sum bit b depends on. Words go in from word 0 and each
  // word from bit 31, so bit i of word k enters as the polynomial and then
  // moves through every bit that follows it. We walk backwards from bit 0 of
  // the last word, which is followed by none.
  function automatic logic [NumBits-1:0] sum_mask(input logic [SumIndexWidth-1:0] b);
    logic [NumBits-1:0] mask;
    logic [TableSumWidth-1:0] column;
    mask   = '0;
    column = CrcPoly;
    for (int k = NumWords - 1; k >= 0; k--) begin
      for (int i = 0; i < ApbDataWidth; i++) begin
        mask[k*ApbDataWidth+i] = column[b];
        column = crc_shift(column);
      end
    end
    return mask;
  endfunction

  localparam logic [TableSumWidth-1:0] SumOffset = sum_offset();

  // Register words of both copies
  logic [NumWords-1:0][ApbDataWidth-1:0] active_words;
  logic [NumWords-1:0][ApbDataWidth-1:0] shadow_words;

  always_comb begin
    for (int k = 0; k < NumWords; k++) begin
      active_words[k] = table_read(Cfg, active_i, WordAddress[k]);
      shadow_words[k] = table_read(Cfg, shadow_i, WordAddress[k]);
    end
  end

  // Sums
  for (genvar b = 0; b < TableSumWidth; b++) begin : g_sum
    localparam logic [NumBits-1:0] Mask = sum_mask(SumIndexWidth'(b));

    assign active_sum_o[b] = SumOffset[b] ^ (^(Mask & active_words));
    assign shadow_sum_o[b] = SumOffset[b] ^ (^(Mask & shadow_words));
  end

  // Compare of the copies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) same_o <= 1'b0;
    else same_o <= active_words == shadow_words;
  end

`ifndef SYNTHESIS
  a_same_sums :
  assert property (@(posedge clk_i) disable iff (!rst_ni) same_o |-> $past(
      active_sum_o
  ) == $past(
      shadow_sum_o
  ))
  else $error("lc_lctl_sum: equal copies with different sums");
`endif

endmodule
