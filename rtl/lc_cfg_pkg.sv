// Register map of lc_cfg and the decode shared by its active and shadow pages

package lc_cfg_pkg;

  import lc_pkg::*;

  // Register offsets
  localparam logic [ApbAddrWidth-1:0] OffsetId = 16'h000;
  localparam logic [ApbAddrWidth-1:0] OffsetDie = 16'h004;
  localparam logic [ApbAddrWidth-1:0] OffsetStatus = 16'h008;
  localparam logic [ApbAddrWidth-1:0] OffsetCtrl = 16'h00C;
  localparam logic [ApbAddrWidth-1:0] OffsetCfgLabel = 16'h010;
  localparam logic [ApbAddrWidth-1:0] OffsetEpoch = 16'h014;
  localparam logic [ApbAddrWidth-1:0] OffsetReplayTimeout = 16'h018;
  localparam logic [ApbAddrWidth-1:0] OffsetLinkdownTimeout = 16'h01C;
  localparam logic [ApbAddrWidth-1:0] OffsetWindowBaseLo = 16'h020;
  localparam logic [ApbAddrWidth-1:0] OffsetWindowBaseHi = 16'h024;
  localparam logic [ApbAddrWidth-1:0] OffsetMemBaseLo = 16'h028;
  localparam logic [ApbAddrWidth-1:0] OffsetMemBaseHi = 16'h02C;
  localparam logic [ApbAddrWidth-1:0] OffsetSchedule = 16'h030;
  localparam logic [ApbAddrWidth-1:0] OffsetHomeCalLo = 16'h034;
  localparam logic [ApbAddrWidth-1:0] OffsetHomeCalHi = 16'h038;
  localparam logic [ApbAddrWidth-1:0] OffsetRspCalLo = 16'h03C;
  localparam logic [ApbAddrWidth-1:0] OffsetRspCalHi = 16'h040;
  localparam logic [ApbAddrWidth-1:0] OffsetTrkGroups = 16'h044;
  localparam logic [ApbAddrWidth-1:0] OffsetIrqStatus = 16'h048;
  localparam logic [ApbAddrWidth-1:0] OffsetIrqEnable = 16'h04C;
  localparam logic [ApbAddrWidth-1:0] OffsetFaultStatus = 16'h050;
  localparam logic [ApbAddrWidth-1:0] OffsetFaultLine = 16'h054;
  localparam logic [ApbAddrWidth-1:0] OffsetFaultCount = 16'h058;
  localparam logic [ApbAddrWidth-1:0] OffsetLinkDownCount = 16'h05C;
  localparam logic [ApbAddrWidth-1:0] OffsetTagIndex = 16'h200;
  localparam logic [ApbAddrWidth-1:0] OffsetTagDataLo = 16'h204;
  localparam logic [ApbAddrWidth-1:0] OffsetTagDataHi = 16'h208;
  localparam logic [ApbAddrWidth-1:0] OffsetTagCmd = 16'h20C;
  localparam logic [ApbAddrWidth-1:0] OffsetRecallStatus = 16'h210;
  localparam logic [ApbAddrWidth-1:0] OffsetRegionRecall = 16'h214;
  localparam logic [ApbAddrWidth-1:0] OffsetSwitchEpoch = 16'h0C0;
  localparam logic [ApbAddrWidth-1:0] OffsetCohRecovery = 16'h218;
  localparam logic [ApbAddrWidth-1:0] OffsetSwitchCtrl = 16'h0C4;
  localparam logic [ApbAddrWidth-1:0] OffsetSwitchStatus = 16'h0C8;
  localparam logic [ApbAddrWidth-1:0] OffsetPeerWordLo = 16'h0CC;
  localparam logic [ApbAddrWidth-1:0] OffsetPeerWordHi = 16'h0D0;
  localparam logic [ApbAddrWidth-1:0] OffsetTrkDrain = 16'h0D4;
  localparam logic [ApbAddrWidth-1:0] OffsetTrkDrained = 16'h0D8;
  localparam logic [ApbAddrWidth-1:0] OffsetSfWays = 16'h0DC;
  localparam logic [ApbAddrWidth-1:0] OffsetSfDrain = 16'h0E0;
  localparam logic [ApbAddrWidth-1:0] OffsetSfDrained = 16'h0E4;
  localparam logic [ApbAddrWidth-1:0] OffsetHomeCtrl = 16'h0E8;
  localparam logic [ApbAddrWidth-1:0] OffsetTableSum = 16'h0F0;
  localparam logic [ApbAddrWidth-1:0] OffsetShadowSum = 16'h0F4;
  localparam logic [ApbAddrWidth-1:0] OffsetPeerWord2 = 16'h0F8;
  localparam logic [ApbAddrWidth-1:0] OffsetPeerWord3 = 16'h0FC;

  // IRQ_STATUS bits
  localparam int unsigned NumIrqs = 8;
  localparam int unsigned IrqFault = 0;
  localparam int unsigned IrqLinkUp = 1;
  localparam int unsigned IrqLinkDown = 2;
  localparam int unsigned IrqMismatch = 3;
  localparam int unsigned IrqPeerReset = 4;
  localparam int unsigned IrqTimeout = 5;
  localparam int unsigned IrqSwitchDone = 6;
  localparam int unsigned IrqSwitchRefused = 7;

  // Shadows sit at the active offset plus 0x1000
  localparam logic [3:0] ShadowPage = 4'h1;

  // Register arrays, matched on the address bits above the array
  localparam logic [ApbAddrWidth-1:0] OffsetCrcErrors = 16'h060;
  localparam logic [ApbAddrWidth-1:0] OffsetReplays = 16'h070;
  localparam logic [ApbAddrWidth-1:0] OffsetPartition = 16'h080;
  localparam logic [ApbAddrWidth-1:0] OffsetRegion = 16'h100;
  localparam logic [ApbAddrWidth-1:0] OffsetLabel = 16'h400;
  localparam logic [ApbAddrWidth-1:0] OffsetSemBlock = 16'h800;

  localparam logic [ApbDataWidth-1:0] BlockId = 32'h4C43_0100;

  localparam logic [ApbDataWidth-1:0] TagCmdWrite = 32'd1;
  localparam logic [ApbDataWidth-1:0] TagCmdRead = 32'd2;

  typedef struct packed {
    logic is_partition;
    logic is_region;
    logic is_label;
    logic is_sem;
    logic [3:0] entry;
    logic [1:0] region_field;
    logic [LabelIndexWidth-1:0] label_index;
  } decode_t;

  // Address decode of the register arrays
  /* verilator lint_off UNUSEDSIGNAL */
  // The byte address is kept whole so that offsets read as in the map
  function automatic decode_t decode(input lc_cfg_t cfg, input logic [ApbAddrWidth-1:0] addr);
    decode_t result;
    result.is_partition = addr[ApbAddrWidth-1:6] == OffsetPartition[ApbAddrWidth-1:6] &&
        32'(addr[5:2]) < cfg.partition_entries;
    result.is_region = addr[ApbAddrWidth-1:8] == OffsetRegion[ApbAddrWidth-1:8] &&
        32'(addr[7:4]) < cfg.region_entries;
    result.is_label = addr[ApbAddrWidth-1:10] == OffsetLabel[ApbAddrWidth-1:10] &&
        32'(addr[9:2]) < cfg.label_entries;
    result.is_sem = addr[ApbAddrWidth-1:10] == OffsetSemBlock[ApbAddrWidth-1:10];
    result.entry = result.is_partition ? addr[5:2] : addr[7:4];
    result.region_field = addr[3:2];
    result.label_index = addr[9:2];
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Table registers, the same layout in the active and the shadow page
  /* verilator lint_off UNUSEDSIGNAL */
  // Each function reads only the fields of the registers it serves
  function automatic logic shadowed(input lc_cfg_t cfg, input logic [ApbAddrWidth-1:0] addr);
    decode_t found;
    found = decode(cfg, addr);
    return found.is_partition || found.is_region || found.is_label ||
        (addr >= OffsetWindowBaseLo && addr <= OffsetTrkGroups) || addr == OffsetTrkDrain ||
        addr == OffsetSfWays || addr == OffsetSfDrain;
  endfunction

  function automatic logic [ApbDataWidth-1:0] table_read(input lc_cfg_t cfg, input lc_tables_t t,
                                                         input logic [ApbAddrWidth-1:0] addr);
    decode_t found;
    logic [ApbDataWidth-1:0] word;
    found = decode(cfg, addr);
    word  = '0;
    if (found.is_partition) begin
      word[31]  = t.partition[found.entry].valid;
      word[9:8] = t.partition[found.entry].domain;
      word[7:0] = t.partition[found.entry].label_index;
    end else if (found.is_region) begin
      unique case (found.region_field)
        2'd0: word[15:0] = t.region[found.entry].base_page;
        2'd1: word[15:0] = t.region[found.entry].limit_page;
        2'd2: begin
          word[31]  = t.region[found.entry].valid;
          word[8]   = t.region[found.entry].home_die;
          word[7:4] = t.region[found.entry].domain_mask;
          word[1:0] = t.region[found.entry].cls;
        end
        default: word = '0;
      endcase
    end else begin
      unique case (addr)
        OffsetWindowBaseLo: word[31:28] = t.window_base[31:28];
        OffsetWindowBaseHi: word[15:0] = t.window_base[47:32];
        OffsetMemBaseLo: word[31:28] = t.mem_base[31:28];
        OffsetMemBaseHi: word[15:0] = t.mem_base[47:32];
        OffsetSchedule: word = t.slot_owner;
        OffsetHomeCalLo: word = t.home_owner[15:0];
        OffsetHomeCalHi: word[7:0] = t.home_owner[19:16];
        OffsetRspCalLo: word = t.rsp_owner[15:0];
        OffsetRspCalHi: word[7:0] = t.rsp_owner[19:16];
        OffsetTrkGroups: word = t.group_owner;
        OffsetTrkDrain: word[MaxGroups-1:0] = t.group_drain;
        OffsetSfWays: word = t.sf_way_owner;
        OffsetSfDrain: word[MaxWays-1:0] = t.sf_way_drain;
        default: word = '0;
      endcase
    end
    return word;
  endfunction

  // Partition entries are written when their label arrives, see below
  function automatic lc_tables_t table_write(input lc_cfg_t cfg, input lc_tables_t t,
                                             input logic [ApbAddrWidth-1:0] addr,
                                             input logic [ApbDataWidth-1:0] data);
    decode_t found;
    lc_tables_t result;
    found  = decode(cfg, addr);
    result = t;
    if (found.is_region) begin
      unique case (found.region_field)
        2'd0: result.region[found.entry].base_page = data[15:0];
        2'd1: result.region[found.entry].limit_page = data[15:0];
        2'd2: begin
          result.region[found.entry].valid = data[31];
          result.region[found.entry].home_die = data[8];
          result.region[found.entry].domain_mask = data[7:4];
          result.region[found.entry].cls = lc_class_e'(data[1:0]);
        end
        default: ;
      endcase
    end else begin
      unique case (addr)
        OffsetWindowBaseLo: result.window_base[31:28] = data[31:28];
        OffsetWindowBaseHi: result.window_base[47:32] = data[15:0];
        OffsetMemBaseLo: result.mem_base[31:28] = data[31:28];
        OffsetMemBaseHi: result.mem_base[47:32] = data[15:0];
        OffsetSchedule: result.slot_owner = data;
        OffsetHomeCalLo: result.home_owner[15:0] = data;
        OffsetHomeCalHi: result.home_owner[19:16] = data[7:0];
        OffsetRspCalLo: result.rsp_owner[15:0] = data;
        OffsetRspCalHi: result.rsp_owner[19:16] = data[7:0];
        OffsetTrkGroups: result.group_owner = data;
        OffsetTrkDrain: result.group_drain = data[MaxGroups-1:0];
        OffsetSfWays: result.sf_way_owner = data;
        OffsetSfDrain: result.sf_way_drain = data[MaxWays-1:0];
        default: ;
      endcase
    end
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
