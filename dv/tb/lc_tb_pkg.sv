// Testbench classes: transactions, reference model, scoreboard and traffic

package lc_tb_pkg;
  import lc_tb_sem_pkg::*;

  // Figures of the specification and of the testbench
  localparam int Domains = 4;
  localparam int Systems = 2;
  localparam int FrameCycles = 80;
  localparam int SweepCycles = 8192;
  localparam int PhyDelay = 16;
  localparam int MemLatency = 100;
  localparam longint WindowBytes = 64'h1000_0000;

  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam bit [1:0] RespDecerr = 2'b11;

  localparam bit [1:0] BurstFixed = 2'b00;
  localparam bit [1:0] BurstIncr = 2'b01;
  localparam bit [1:0] BurstWrap = 2'b10;

  localparam bit [1:0] ClassCoherent = 2'd1;
  localparam bit [1:0] ClassSem = 2'd2;
  localparam bit [1:0] ClassReserved = 2'd3;

  localparam bit [4:0] OpRd = 5'd1;
  localparam bit [4:0] OpWr = 5'd2;
  localparam bit [4:0] OpWmask = 5'd3;
  localparam bit [4:0] OpRdRsp = 5'd4;
  localparam bit [4:0] OpWrRsp = 5'd5;
  localparam bit [4:0] OpRdShared = 5'd8;
  localparam bit [4:0] OpRdUnique = 5'd9;
  localparam bit [4:0] OpCleanUniq = 5'd10;
  localparam bit [4:0] OpWriteBackPacket = 5'd11;
  localparam bit [4:0] OpEvictPacket = 5'd12;
  localparam bit [4:0] OpSnpShared = 5'd13;
  localparam bit [4:0] OpSnpInv = 5'd14;
  localparam bit [4:0] OpSnpRsp = 5'd15;
  localparam bit [4:0] OpSnpRspDat = 5'd16;
  localparam bit [4:0] OpCohRsp = 5'd17;
  localparam bit [4:0] OpCohRspDat = 5'd18;
  localparam bit [4:0] OpProbe = 5'd19;
  localparam bit [4:0] OpProbeRsp = 5'd20;
  localparam bit [4:0] OpCohDone = 5'd21;
  localparam bit [4:0] OpOrphanWb = 5'd22;
  localparam bit [4:0] OpAnswerWritten = 5'd23;
  localparam bit [4:0] OpAnswerTaken = 5'd27;
  localparam bit [4:0] OpSemOp = 5'd24;
  localparam bit [4:0] OpSemRsp = 5'd25;
  localparam bit [4:0] OpSemNotify = 5'd26;
  localparam bit [4:0] OpRecovered = 5'd30;

  // Opcode sets of the packet table
  // Slot counts of the link monitor, per direction and owner
  localparam int TallyNull = 0;
  localparam int TallyHeader = 1;
  localparam int TallyDataRider = 2;
  localparam int TallyDataAlone = 3;
  localparam int TallyHeaderPackets = 4;
  localparam int TallyHeaderSnoop = 5;
  localparam int TallySnoopRider = 6;
  localparam int TallySnoopHeader = 7;
  localparam int TallyHeaderSingle = 8;
  localparam int TallyAloneThenSnoop = 9;
  localparam int TallyKinds = 10;

  function automatic bit header_opcode(bit [4:0] opcode);
    return opcode inside {OpRd, OpWmask, OpWrRsp, OpSemOp, OpSemRsp, OpSemNotify,
                          OpRdShared, OpRdUnique, OpCleanUniq, OpEvictPacket, OpSnpShared, OpSnpInv,
                          OpSnpRsp, OpCohRsp, OpProbe, OpProbeRsp, OpCohDone, OpAnswerWritten,
                          OpAnswerTaken, OpRecovered};
  endfunction

  function automatic bit data_opcode(bit [4:0] opcode);
    return opcode inside {OpWr, OpRdRsp, OpWriteBackPacket, OpSnpRspDat, OpCohRspDat, OpOrphanWb};
  endfunction

  // Snoops, probes, their answers and answers written carry a home transaction
  // number in the tracker field, an answer taken carries zero, an orphaned
  // write-back its answer buffer, and done packets carry their tracker numbers
  // in the body
  function automatic bit untracked_opcode(bit [4:0] opcode);
    return opcode inside {OpSnpShared, OpSnpInv, OpSnpRsp, OpSnpRspDat, OpProbe, OpProbeRsp,
                          OpCohDone, OpOrphanWb, OpAnswerWritten, OpAnswerTaken, OpRecovered};
  endfunction

  localparam bit [31:0] TrainSync = 32'h4C43_5452;
  localparam bit [31:0] CrcPolynomial = 32'h04C1_1DB7;

  // Register map
  localparam bit [15:0] RegId = 16'h000;
  localparam bit [15:0] RegDie = 16'h004;
  localparam bit [15:0] RegStatus = 16'h008;
  localparam bit [15:0] RegCtrl = 16'h00C;
  localparam bit [15:0] RegCfgLabel = 16'h010;
  localparam bit [15:0] RegEpoch = 16'h014;
  localparam bit [15:0] RegReplayTimeout = 16'h018;
  localparam bit [15:0] RegLinkdownTimeout = 16'h01C;
  localparam bit [15:0] RegWindowBaseLo = 16'h020;
  localparam bit [15:0] RegWindowBaseHi = 16'h024;
  localparam bit [15:0] RegMemBaseLo = 16'h028;
  localparam bit [15:0] RegMemBaseHi = 16'h02C;
  localparam bit [15:0] RegSchedule = 16'h030;
  localparam bit [15:0] RegHomeCalLo = 16'h034;
  localparam bit [15:0] RegHomeCalHi = 16'h038;
  localparam bit [15:0] RegRspCalLo = 16'h03C;
  localparam bit [15:0] RegRspCalHi = 16'h040;
  localparam bit [15:0] RegTrkGroups = 16'h044;
  localparam bit [15:0] RegSwitchEpoch = 16'h0C0;
  localparam bit [15:0] RegSwitchCtrl = 16'h0C4;
  localparam bit [15:0] RegSwitchStatus = 16'h0C8;
  localparam bit [15:0] RegTrkDrain = 16'h0D4;
  localparam bit [15:0] RegTrkDrained = 16'h0D8;
  localparam bit [15:0] RegShadow = 16'h1000;
  localparam bit [15:0] RegPeerWordLo = 16'h0CC;
  localparam bit [15:0] RegPeerWordHi = 16'h0D0;
  localparam bit [15:0] RegSfWays = 16'h0DC;
  localparam bit [15:0] RegSfDrain = 16'h0E0;
  localparam bit [15:0] RegSfDrained = 16'h0E4;
  localparam bit [15:0] RegHomeCtrl = 16'h0E8;
  localparam bit [15:0] RegTableSum = 16'h0F0;
  localparam bit [15:0] RegShadowSum = 16'h0F4;
  localparam bit [15:0] RegPeerWord2 = 16'h0F8;
  localparam bit [15:0] RegPeerWord3 = 16'h0FC;
  localparam bit [15:0] RegIrqStatus = 16'h048;
  localparam bit [15:0] RegIrqEnable = 16'h04C;
  localparam bit [15:0] RegFaultStatus = 16'h050;
  localparam bit [15:0] RegFaultLine = 16'h054;
  localparam bit [15:0] RegFaultCount = 16'h058;
  localparam bit [15:0] RegLinkDownCount = 16'h05C;
  localparam bit [15:0] RegCrcErrors = 16'h060;
  localparam bit [15:0] RegReplays = 16'h070;
  localparam bit [15:0] RegPartition = 16'h080;
  localparam bit [15:0] RegRegionBase = 16'h100;
  localparam bit [15:0] RegTagIndex = 16'h200;
  localparam bit [15:0] RegTagDataLo = 16'h204;
  localparam bit [15:0] RegTagDataHi = 16'h208;
  localparam bit [15:0] RegTagCmd = 16'h20C;
  localparam bit [15:0] RegLabel = 16'h400;
  localparam bit [15:0] RegSemLabel = 16'h900;
  localparam bit [15:0] RegSemState = 16'h980;
  localparam bit [15:0] RegSemPendingLo = 16'hA00;
  localparam bit [15:0] RegSemPendingHi = 16'hA04;
  localparam bit [15:0] RegSemIrqEnable = 16'hA20;

  localparam bit [31:0] IdValue = 32'h4C43_0100;

  localparam int FaultLabelRead = 0;
  localparam int FaultLabelWrite = 1;
  localparam int FaultRegion = 2;
  localparam int FaultDecode = 3;
  localparam int FaultCfgWrite = 4;

  localparam int LinkUp = 3;

  // Port activity of one domain in one cycle
  typedef struct packed {
    logic [2:0]   flags;
    logic         ar;
    logic [7:0]   ar_id;
    logic [47:0]  ar_addr;
    logic [7:0]   ar_len;
    logic [2:0]   ar_size;
    logic [1:0]   ar_burst;
    logic [3:0]   ar_user;
    logic         aw;
    logic [7:0]   aw_id;
    logic [47:0]  aw_addr;
    logic [7:0]   aw_len;
    logic [2:0]   aw_size;
    logic [1:0]   aw_burst;
    logic [3:0]   aw_user;
    logic         w;
    logic [127:0] w_data;
    logic [15:0]  w_strb;
    logic         w_last;
    logic         r;
    logic [7:0]   r_id;
    logic [127:0] r_data;
    logic [1:0]   r_resp;
    logic         r_last;
    logic         b;
    logic [7:0]   b_id;
    logic [1:0]   b_resp;
    logic         coh_req;
    logic         coh_rsp;
    logic [7:0]   coh_tag;
    logic [1:0]   coh_resp;
    logic [1:0]   coh_state;
    logic [63:0]  coh_data;
    logic         coh_snp;
    logic         coh_snp_op;
    logic [47:0]  coh_snp_addr;
    logic         coh_answer;
    logic         m_ar;
    logic [7:0]   m_ar_id;
    logic [47:0]  m_ar_addr;
    logic         m_aw;
    logic [7:0]   m_aw_id;
    logic [47:0]  m_aw_addr;
    logic         m_w;
    logic [127:0] m_w_data;
    logic [15:0]  m_w_strb;
    logic         m_r;
    logic [7:0]   m_r_id;
    logic [127:0] m_r_data;
    logic         m_b;
    logic [7:0]   m_b_id;
    logic         irq_domain;
  } lc_tb_trace_t;

  // Shared state of the whole testbench
  event tick;
  longint cycle_now;
  bit compare_on;
  bit [1:0][3:0] compare_mask;
  int trace_mismatches;
  int unsigned error_count;
  string first_error;
  bit verbose;

  function automatic void tb_error(string msg);
    error_count++;
    if (error_count == 1) first_error = msg;
    if (error_count <= 20) $display("[cycle %0d] ERROR %s", cycle_now, msg);
  endfunction

  function automatic void tb_info(string msg);
    $display("[cycle %0d] %s", cycle_now, msg);
  endfunction

  // Deterministic random streams
  //
  // Each generator owns its stream, so the traffic of one domain never
  // depends on how many numbers another domain has drawn.
  class lc_tb_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h5851_F42D_4C95_7F2D;
    endfunction

    function bit [63:0] next64();
      bit [63:0] z;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + int'(next64() % 64'(high - low + 1));
    endfunction

    function bit chance(int unsigned percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  function automatic bit [63:0] mix64(bit [63:0] value);
    bit [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Memory contents before the first write
  function automatic bit [127:0] mem_init_word(int die, bit [47:0] addr);
    bit [63:0] key;
    key = {12'(die + 1), 4'h0, addr[47:4], 4'h0};
    return {mix64(key), mix64(key ^ 64'h0F0F_0000_0000_0001)};
  endfunction

  // CRC-32 of a slot, polynomial 0x04C11DB7, MSB first
  function automatic bit [31:0] slot_crc(bit [127:0] beat0, bit [127:0] beat1, bit [127:0] beat2,
                                         bit [127:0] beat3, bit [127:0] beat4, bit [3:0] slot,
                                         bit [1:0] owner);
    bit [31:0] crc;
    bit [127:0] beats[5];
    bit feedback;
    beats[0] = beat0;
    beats[0][127:96] = '0;
    beats[1] = beat1;
    beats[2] = beat2;
    beats[3] = beat3;
    beats[4] = beat4;
    crc = 32'hFFFF_FFFF ^ {26'd0, owner, slot};
    for (int b = 0; b < 5; b++) begin
      for (int i = 127; i >= 0; i--) begin
        feedback = crc[31] ^ beats[b][i];
        crc = {crc[30:0], 1'b0};
        if (feedback) crc = crc ^ CrcPolynomial;
      end
    end
    return crc;
  endfunction

  function automatic string resp_name(bit [1:0] resp);
    case (resp)
      RespOkay: return "OKAY";
      RespSlverr: return "SLVERR";
      RespDecerr: return "DECERR";
      default: return "EXOKAY";
    endcase
  endfunction

  function automatic int resp_rank(bit [1:0] resp);
    case (resp)
      RespDecerr: return 2;
      RespSlverr: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit subset16(bit [15:0] inner, bit [15:0] outer);
    return (inner & ~outer) == 16'd0;
  endfunction

  // AXI4 beat addresses
  function automatic bit [47:0] beat_addr(bit [47:0] start, bit [7:0] len, bit [2:0] size,
                                          bit [1:0] burst, int beat);
    longint bytes;
    longint total;
    bit [47:0] aligned;
    bit [47:0] lower;
    bytes   = 64'd1 << size;
    aligned = start & ~48'(bytes - 1);
    case (burst)
      BurstFixed: return start;
      BurstWrap: begin
        total = bytes * (longint'(len) + 1);
        lower = start & ~48'(total - 1);
        return lower + 48'((longint'(aligned - lower) + longint'(beat) * bytes) % total);
      end
      default: begin
        if (beat == 0) return start;
        return aligned + 48'(longint'(beat) * bytes);
      end
    endcase
  endfunction

  // Byte lanes an AXI master may drive for one beat
  function automatic bit [15:0] beat_lanes(bit [47:0] addr, bit [2:0] size);
    int bytes;
    int first;
    int last;
    bit [15:0] lanes;
    bytes = 1 << size;
    first = int'(addr[3:0]);
    last  = (first & ~(bytes - 1)) + bytes - 1;
    lanes = '0;
    for (int k = first; k <= last; k++) lanes[k] = 1'b1;
    return lanes;
  endfunction

  // One line request of a burst
  typedef struct {
    int         first_beat;
    int         beats;
    bit [47:0]  addr;
    int         home;
    bit [47:0]  mem_addr;
    bit [1:0]   resp;
    bit         remote;
    bit         served;
    bit         mem_error;
    bit         denied;
    // The label check may have used either of two page tags
    bit         either;
    bit [511:0] data;
    bit [63:0]  mask;
    bit         unknown;
  } lc_tb_line_t;

  // Result of the region and partition decode
  typedef struct {
    bit [1:0]  resp;
    int        fault;
    int        home;
    int        domain;
    bit [27:0] offset;
    bit        sem;
  } lc_tb_decode_t;

  typedef struct {
    bit        valid;
    bit [1:0]  cls;
    bit [3:0]  domains;
    bit        home;
    bit [15:0] base;
    bit [15:0] limit;
  } lc_tb_region_t;

  typedef struct {
    bit       valid;
    bit [1:0] domain;
    bit [7:0] label;
  } lc_tb_partition_t;

  // One AXI burst or coherent request
  class lc_tb_txn;
    static int           next_serial;
    int                  serial;
    int                  die;
    bit                  write;
    bit                  coh;
    int                  domain;
    bit          [  3:0] pid;
    bit          [  7:0] id;
    bit          [ 47:0] addr;
    bit          [  7:0] len;
    bit          [  2:0] size;
    bit          [  1:0] burst;
    bit          [  2:0] prot;
    bit          [127:0] wdata          [$];
    bit          [ 15:0] wstrb          [$];
    bit          [  2:0] coh_op;
    bit          [  7:0] tag;
    int                  stream;
    int                  index;

    longint              not_before;
    longint              present_cycle;
    longint              accept_cycle;
    longint              w_cycle;
    longint              done_cycle;
    longint              beat_cycle     [$];
    bit          [  1:0] resp;
    bit                  session_risk;
    bit                  force_present;
    bit                  overlap_ok;
    bit                  defer_commit;
    bit                  abandoned;
    bit                  busy_held;
    bit          [ 41:0] busy_keys      [$];
    bit                  predicted;
    int                  beats_seen;
    bit                  touches_memory;
    lc_tb_line_t         lines          [$];
    bit          [127:0] rdata          [$];
    bit          [  1:0] rresp          [$];
    lc_tb_sem_rec        sem;

    function new();
      serial = next_serial++;
      present_cycle = -1;
      accept_cycle = -1;
      w_cycle = -1;
      done_cycle = -1;
      not_before = 0;
      size = 3'd4;
      burst = BurstIncr;
      stream = -1;
    endfunction

    function int beats();
      return int'(len) + 1;
    endfunction

    // Same request, fresh results, for the paired system
    function lc_tb_txn copy();
      lc_tb_txn t;
      t = new();
      t.die = die;
      t.write = write;
      t.coh = coh;
      t.domain = domain;
      t.pid = pid;
      t.id = id;
      t.addr = addr;
      t.len = len;
      t.size = size;
      t.burst = burst;
      t.prot = prot;
      t.wdata = wdata;
      t.wstrb = wstrb;
      t.coh_op = coh_op;
      t.tag = tag;
      t.stream = stream;
      t.index = index;
      t.not_before = not_before;
      t.force_present = force_present;
      if (sem != null) begin
        t.sem = new();
        t.sem.op = sem.op;
        t.sem.sem = sem.sem;
        t.sem.die = sem.die;
        t.sem.domain = sem.domain;
        t.sem.pid = sem.pid;
        t.sem.what = sem.what;
      end
      t.overlap_ok = overlap_ok;
      t.defer_commit = defer_commit;
      return t;
    endfunction

    function string describe();
      if (coh)
        return $sformatf(
            "coh#%0d die%0d d%0d op%0d tag%02h addr %012h", serial, die, domain, coh_op, tag, addr
        );
      return $sformatf(
          "%s#%0d die%0d d%0d pid%0d id%02h addr %012h len %0d size %0d burst %0d",
          write ? "wr" : "rd",
          serial,
          die,
          domain,
          pid,
          id,
          addr,
          len,
          size,
          burst
      );
    endfunction
  endclass

  // Tables and registers of one die, as software programmed them
  class lc_tb_die_cfg;
    bit [47:0] window_base;
    bit [47:0] mem_base;
    lc_tb_region_t region[16];
    lc_tb_partition_t partition[16];
    bit [31:0] label[256];
    bit [7:0] tag[bit [15:0]];
    bit [1:0] slot_owner[16];
    longint schedule_changed_at = -1000;
    bit [1:0] home_owner[20];
    bit [1:0] rsp_owner[20];
    bit [1:0] group_owner[16];
    bit [7:0] cfg_label;
    bit [31:0] rw_value[bit [15:0]];
    bit [12:0] tag_index;
    bit [63:0] tag_data;
    bit [31:0] sem_label[32];
    bit [31:0] shadow[bit [15:0]];
    bit [15:0] trk_drain;
    // Set by the first write that sets HOME_CTRL.enable, cleared by reset
    bit locked;

    function new();
      reset();
    endfunction

    function void reset();
      window_base = '0;
      mem_base = '0;
      foreach (region[r]) region[r] = '{default: 0};
      foreach (partition[p]) partition[p] = '{default: 0};
      foreach (label[i]) label[i] = '0;
      tag.delete();
      cfg_label = '0;
      tag_index = '0;
      tag_data  = '0;
      rw_value.delete();
      rw_value[RegReplayTimeout] = 32'd400;
      rw_value[RegLinkdownTimeout] = 32'd20000;
      rw_value[RegSchedule] = 32'h7464_6464;
      rw_value[RegHomeCalLo] = 32'h6178_5617;
      rw_value[RegHomeCalHi] = 32'h0000_0085;
      rw_value[RegRspCalLo] = 32'h6178_5617;
      rw_value[RegRspCalHi] = 32'h0000_0085;
      rw_value[RegTrkGroups] = 32'hFEA9_5540;
      rw_value[RegSemIrqEnable] = 32'hF;
      rw_value[RegSfWays] = 32'hFEA9_5540;
      trk_drain = '0;
      locked = 1'b0;
      foreach (sem_label[i]) sem_label[i] = '0;
      decode_calendars();
      shadow.delete();
      foreach (rw_value[a]) if (shadowed(a)) shadow[a] = rw_value[a];
    endfunction

    // Registers with a shadow copy at 0x1000 + offset
    static function bit shadowed(bit [15:0] addr);
      if (addr >= RegWindowBaseLo && addr <= RegTrkGroups) return 1'b1;
      if (addr >= RegPartition && addr < RegPartition + 16'h40) return 1'b1;
      if (addr >= RegRegionBase && addr < RegRegionBase + 16'h100) return addr[3:0] != 4'hC;
      if (addr >= RegLabel && addr < RegLabel + 16'h400) return 1'b1;
      return addr inside {RegTrkDrain, RegSfWays, RegSfDrain};
    endfunction

    function bit [31:0] shadow_value(bit [15:0] addr);
      if (shadow.exists(addr)) return shadow[addr];
      return 32'h0;
    endfunction

    // Registers of the tables that must match between the dies
    static function bit must_match(bit [15:0] addr);
      if (addr == RegSchedule) return 1'b1;
      if (addr >= RegPartition && addr < RegPartition + 16'h40) return 1'b1;
      return addr >= RegRegionBase && addr < RegRegionBase + 16'h100 && addr[3:0] != 4'hC;
    endfunction

    function bit [31:0] active_value(bit [15:0] addr);
      if (rw_value.exists(addr)) return rw_value[addr];
      return 32'h0;
    endfunction

    // A switch that changes no must-match table is taken by the die alone
    function bit one_die_switch();
      for (int a = 0; a < 16'h200; a += 4)
        if (must_match(16'(a)) && shadow_value(16'(a)) != active_value(16'(a))) return 1'b0;
      return 1'b1;
    endfunction

    // A switch taken: every shadow becomes active
    function void apply_switch();
      bit [31:0] copy[bit [15:0]];
      copy = shadow;
      foreach (copy[a]) write_reg(a, copy[a]);
    endfunction

    function void decode_calendars();
      bit [31:0] schedule;
      bit [39:0] home;
      bit [39:0] rsp;
      bit [31:0] groups;
      schedule = rw_value[RegSchedule];
      home = {rw_value[RegHomeCalHi][7:0], rw_value[RegHomeCalLo]};
      rsp = {rw_value[RegRspCalHi][7:0], rw_value[RegRspCalLo]};
      groups = rw_value[RegTrkGroups];
      for (int s = 0; s < 16; s++) begin
        if (slot_owner[s] != schedule[2*s+:2]) schedule_changed_at = cycle_now;
        slot_owner[s] = schedule[2*s+:2];
      end
      for (int t = 0; t < 20; t++) begin
        home_owner[t] = home[2*t+:2];
        rsp_owner[t]  = rsp[2*t+:2];
      end
      for (int g = 0; g < 16; g++) group_owner[g] = groups[2*g+:2];
    endfunction

    function bit [7:0] page_tag(bit [15:0] page);
      if (tag.exists(page)) return tag[page];
      return 8'd0;
    endfunction

    function int slots_of(int domain);
      int count = 0;
      for (int s = 0; s < 16; s++) if (slot_owner[s] == 2'(domain)) count++;
      return count;
    endfunction

    // Label of a requester, or label 0 for the configuration check
    function bit [31:0] requester_label(bit [3:0] pid);
      if (partition[pid].valid) return label[partition[pid].label];
      return label[0];
    endfunction

    // A direct write of a shadowed table, refused once HOME_CTRL.enable was set
    function bit direct_write_locked(bit [15:0] addr);
      return locked && addr < RegShadow && shadowed(addr);
    endfunction

    function bit cfg_write_allowed(bit [3:0] pid);
      bit [31:0] requester;
      bit [31:0] target;
      requester = requester_label(pid);
      target = label[cfg_label];
      return subset16(requester[31:16], target[31:16]) && subset16(target[15:0], requester[15:0]);
    endfunction

    // Apply a permitted register write
    function void write_reg(bit [15:0] addr, bit [31:0] data);
      if (addr >= RegShadow) begin
        if (addr < RegShadow + RegShadow && shadowed(addr - RegShadow))
          shadow[addr-RegShadow] = data & readback_mask(addr - RegShadow);
        return;
      end
      if (shadowed(addr)) shadow[addr] = data & readback_mask(addr);
      if (addr >= RegPartition && addr < RegPartition + 16'h40) begin
        int p = int'((addr - RegPartition) >> 2);
        partition[p].valid = data[31];
        partition[p].domain = data[9:8];
        partition[p].label = data[7:0];
        rw_value[addr] = data & 32'h8000_03FF;
      end else if (addr >= RegRegionBase && addr < RegRegionBase + 16'h100) begin
        int r = int'((addr - RegRegionBase) >> 4);
        case (addr[3:0])
          4'h0: begin
            region[r].base = data[15:0];
            rw_value[addr] = data & 32'h0000_FFFF;
          end
          4'h4: begin
            region[r].limit = data[15:0];
            rw_value[addr]  = data & 32'h0000_FFFF;
          end
          4'h8: begin
            region[r].valid = data[31];
            region[r].cls = data[1:0];
            region[r].domains = data[7:4];
            region[r].home = data[8];
            rw_value[addr] = data & 32'h8000_01F3;
          end
          default: ;
        endcase
      end else if (addr >= RegLabel && addr < RegLabel + 16'h400) begin
        label[(addr-RegLabel)>>2] = data;
        rw_value[addr] = data;
      end else if (addr >= RegSemLabel && addr < RegSemState) begin
        sem_label[(addr-RegSemLabel)>>2] = data;
        rw_value[addr] = data;
      end else begin
        case (addr)
          RegCfgLabel: begin
            cfg_label = data[7:0];
            rw_value[addr] = data & 32'hFF;
          end
          RegReplayTimeout: rw_value[addr] = data & 32'hFFFF;
          RegLinkdownTimeout: rw_value[addr] = data & 32'hFF_FFFF;
          RegWindowBaseLo: begin
            window_base[31:28] = data[31:28];
            rw_value[addr] = data & 32'hF000_0000;
          end
          RegWindowBaseHi: begin
            window_base[47:32] = data[15:0];
            rw_value[addr] = data & 32'hFFFF;
          end
          RegMemBaseLo: begin
            mem_base[31:28] = data[31:28];
            rw_value[addr]  = data & 32'hF000_0000;
          end
          RegMemBaseHi: begin
            mem_base[47:32] = data[15:0];
            rw_value[addr]  = data & 32'hFFFF;
          end
          RegSchedule, RegHomeCalLo, RegRspCalLo, RegTrkGroups: begin
            rw_value[addr] = data;
            decode_calendars();
          end
          RegHomeCalHi, RegRspCalHi: begin
            rw_value[addr] = data & 32'hFF;
            decode_calendars();
          end
          RegIrqEnable: rw_value[addr] = data & 32'hFF;
          RegSwitchEpoch: rw_value[addr] = data;
          RegTrkDrain: begin
            trk_drain = data[15:0];
            rw_value[addr] = data & 32'hFFFF;
          end
          RegSfWays: rw_value[addr] = data;
          RegSfDrain: rw_value[addr] = data & 32'hFFFF;
          RegHomeCtrl: begin
            if (data[0]) locked = 1'b1;
            rw_value[addr] = {30'd0, locked, data[0]};
          end
          RegSemIrqEnable: rw_value[addr] = data & 32'hF;
          RegTagIndex: begin
            tag_index = data[12:0];
            rw_value[addr] = data & 32'h1FFF;
          end
          RegTagDataLo: tag_data[31:0] = data;
          RegTagDataHi: tag_data[63:32] = data;
          RegTagCmd: begin
            if (data == 32'd1) begin
              for (int k = 0; k < 8; k++) tag[{tag_index, 3'(k)}] = tag_data[8*k+:8];
            end else if (data == 32'd2) begin
              for (int k = 0; k < 8; k++) tag_data[8*k+:8] = page_tag({tag_index, 3'(k)});
            end
          end
          default: ;
        endcase
      end
    endfunction

    // Expected value of a register with the bits that can be predicted
    function bit predict_read(bit [15:0] addr, int die, output bit [31:0] value,
                              output bit [31:0] mask);
      value = '0;
      mask  = '0;
      if (addr == RegId) begin
        value = IdValue;
        mask  = '1;
      end else if (addr == RegDie) begin
        value = 32'(die);
        mask  = 32'h1;
      end else if (addr == RegTagDataLo) begin
        value = tag_data[31:0];
        mask  = '1;
      end else if (addr == RegTagDataHi) begin
        value = tag_data[63:32];
        mask  = '1;
      end else if (addr >= RegShadow && addr < RegShadow + RegShadow && shadowed(addr - RegShadow)) begin
        value = shadow_value(addr - RegShadow);
        mask  = readback_mask(addr - RegShadow);
      end else if (rw_value.exists(addr)) begin
        value = rw_value[addr];
        mask  = readback_mask(addr);
      end else if (readback_mask(addr) != 0) begin
        mask = readback_mask(addr);
      end else if (!defined_reg(addr)) begin
        mask = '1;
      end
      return mask != 0;
    endfunction

    static function bit [31:0] readback_mask(bit [15:0] addr);
      if (addr >= RegPartition && addr < RegPartition + 16'h40) return 32'h8000_03FF;
      if (addr >= RegRegionBase && addr < RegRegionBase + 16'h100) begin
        case (addr[3:0])
          4'h0, 4'h4: return 32'h0000_FFFF;
          4'h8: return 32'h8000_01F3;
          default: return 32'h0;
        endcase
      end
      if (addr >= RegLabel && addr < RegLabel + 16'h400) return '1;
      if (addr >= RegSemLabel && addr < RegSemState) return '1;
      case (addr)
        RegCfgLabel: return 32'hFF;
        RegReplayTimeout: return 32'hFFFF;
        RegLinkdownTimeout: return 32'hFF_FFFF;
        RegWindowBaseLo, RegMemBaseLo: return 32'hF000_0000;
        RegWindowBaseHi, RegMemBaseHi: return 32'hFFFF;
        RegSchedule, RegHomeCalLo, RegRspCalLo, RegTrkGroups: return '1;
        RegHomeCalHi, RegRspCalHi: return 32'hFF;
        RegIrqEnable: return 32'hFF;
        RegSwitchEpoch: return 32'hFFFF;
        RegTrkDrain, RegSfDrain: return 32'hFFFF;
        RegSfWays: return '1;
        RegHomeCtrl: return 32'h3;
        RegSemIrqEnable: return 32'hF;
        RegTagIndex: return 32'h1FFF;
        default: return 32'h0;
      endcase
    endfunction

    static function bit defined_reg(bit [15:0] addr);
      if (addr <= RegReplays + 16'hC) return 1'b1;
      if (addr >= RegSwitchEpoch && addr <= RegPeerWord3) return 1'b1;
      if (addr >= RegShadow && addr < RegShadow + RegShadow) return shadowed(addr - RegShadow);
      if (addr >= RegPartition && addr < RegPartition + 16'h40) return 1'b1;
      if (addr >= RegRegionBase && addr < RegRegionBase + 16'h100) return addr[3:0] != 4'hC;
      if (addr >= RegTagIndex && addr <= RegTagCmd) return 1'b1;
      if (addr >= RegLabel && addr < RegLabel + 16'h400) return 1'b1;
      if (addr >= RegSemLabel && addr <= RegSemIrqEnable) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  typedef class lc_tb_apb_cmd;

  // A page tag write that a test announces while accesses to the page are in
  // flight. Its command gives the cycle the APB transfer completed.
  class lc_tb_tag_write;
    bit [15:0] page;
    bit [7:0] old_tag;
    bit [7:0] new_tag;
    lc_tb_apb_cmd cmd;
  endclass

  // Reference model of the two-die system
  class lc_tb_model;
    lc_tb_die_cfg cfg[2];
    bit home_classifies;
    lc_tb_tag_write tag_writes[2][$];
    lc_tb_die_cfg before_reset[2];
    longint reset_cycle[2];
    bit [511:0] mem[2][bit [41:0]];
    bit unknown[2][bit [41:0]];
    bit mem_err[2][bit [41:0]];

    function new();
      cfg[0] = new();
      cfg[1] = new();
    endfunction

    // A die reset clears its tables; requests accepted before it may still
    // have been served under the old ones
    function void die_reset(int die, longint cycle);
      before_reset[die] = cfg[die];
      reset_cycle[die] = cycle;
      cfg[die] = new();
    endfunction

    function lc_tb_die_cfg home_cfg(int home, lc_tb_txn t);
      if (t.session_risk && before_reset[home] != null && t.accept_cycle >= 0 &&
          t.accept_cycle < reset_cycle[home])
        return before_reset[home];
      return cfg[home];
    endfunction

    function bit [511:0] read_line(int die, bit [47:0] mem_addr);
      bit [ 41:0] key;
      bit [511:0] line;
      key = mem_addr[47:6];
      if (mem[die].exists(key)) return mem[die][key];
      for (int w = 0; w < 4; w++) line[128*w+:128] = mem_init_word(die, {key, 2'(w), 4'h0});
      return line;
    endfunction

    function void write_line(int die, bit [47:0] mem_addr, bit [511:0] data, bit [63:0] mask);
      bit [511:0] line;
      line = read_line(die, mem_addr);
      for (int k = 0; k < 64; k++) if (mask[k]) line[8*k+:8] = data[8*k+:8];
      mem[die][mem_addr[47:6]] = line;
    endfunction

    function bit line_unknown(int die, bit [47:0] mem_addr);
      return unknown[die].exists(mem_addr[47:6]);
    endfunction

    function int request_domain(int die, bit [3:0] pid);
      if (cfg[die].partition[pid].valid) return int'(cfg[die].partition[pid].domain);
      return int'(pid[1:0]);
    endfunction

    // Decode of a burst at the requesting die, by its first address
    // A caller without a burst shape gets the multi-beat shape, which is never
    // a semaphore operation
    function lc_tb_decode_t decode(int die, bit [47:0] addr, bit [3:0] pid, bit write = 1'b0,
                                   bit [7:0] len = 8'd1);
      lc_tb_decode_t result;
      lc_tb_die_cfg c;
      longint delta;
      int hit;
      bit [15:0] page;
      c = cfg[die];
      result.resp = RespOkay;
      result.fault = -1;
      result.home = -1;
      result.domain = request_domain(die, pid);
      result.offset = '0;
      result.sem = 1'b0;
      if (addr < c.window_base || longint'(addr - c.window_base) >= WindowBytes) begin
        result.resp  = RespDecerr;
        result.fault = FaultDecode;
        return result;
      end
      delta = longint'(addr - c.window_base);
      result.offset = 28'(delta);
      page = result.offset[27:12];
      hit = -1;
      for (int r = 0; r < 16; r++) begin
        if (hit < 0 && c.region[r].valid && c.region[r].base <= page && page <= c.region[r].limit)
          hit = r;
      end
      if (hit < 0) begin
        result.resp  = RespDecerr;
        result.fault = FaultDecode;
        return result;
      end
      if (!c.partition[pid].valid || c.region[hit].cls == ClassCoherent ||
          c.region[hit].cls == ClassReserved ||
          !c.region[hit].domains[c.partition[pid].domain]) begin
        result.resp  = RespSlverr;
        result.fault = FaultRegion;
        return result;
      end
      if (c.region[hit].cls == ClassSem) begin
        if (len != 0 || (!write && result.offset[5:4] != 2'd0) ||
            (write && result.offset[5:4] > 2'd1)) begin
          result.resp  = RespSlverr;
          result.fault = FaultRegion;
          return result;
        end
        result.sem  = 1'b1;
        result.home = sem_home(int'(result.offset[11:6]));
        return result;
      end
      result.home = int'(c.region[hit].home);
      return result;
    endfunction

    // Response code of a coherent request that the requesting die's port
    // answers itself: classification errors, and write-backs and evicts of
    // lines homed on that die. A write-back's first response turn starts at
    // least eight cycles after acceptance. Requests served by a home return
    // -1, because this model has no coherent reference.
    function int coh_expect(int die, bit [47:0] addr, bit [3:0] pid, bit [2:0] op,
                            output int min_delay);
      lc_tb_die_cfg c;
      bit [15:0] page;
      int hit;
      c = cfg[die];
      min_delay = 4;
      if (op > 3'd4) return int'(RespSlverr);
      if (addr < c.window_base || longint'(addr - c.window_base) >= WindowBytes)
        return int'(RespDecerr);
      page = 16'((addr - c.window_base) >> 12);
      hit = -1;
      for (int r = 0; r < 16; r++)
        if (hit < 0 && c.region[r].valid && c.region[r].base <= page && page <= c.region[r].limit)
          hit = r;
      if (hit < 0) return int'(RespDecerr);
      if (!c.partition[pid].valid || c.region[hit].cls != ClassCoherent ||
          !c.region[hit].domains[c.partition[pid].domain])
        return int'(RespSlverr);
      if (int'(c.region[hit].home) != die || op < 3'd3) return -1;
      if (op == 3'd3) min_delay = 8;
      return int'(RespOkay);
    endfunction

    // The home's own check of a plain request: its region table must give the
    // page to a valid non-coherent region homed there that the domain may use,
    // and its partition entry must name the same domain
    function bit home_tables_allow(lc_tb_die_cfg c, int home, bit [3:0] pid, bit [15:0] page,
                                   int domain);
      int hit;
      hit = -1;
      for (int r = 0; r < 16; r++)
        if (hit < 0 && c.region[r].valid && c.region[r].base <= page && page <= c.region[r].limit)
          hit = r;
      if (hit < 0) return 1'b0;
      if (int'(c.region[hit].home) != home || c.region[hit].cls != 2'd0) return 1'b0;
      if (!c.region[hit].domains[domain]) return 1'b0;
      return c.partition[pid].valid && int'(c.partition[pid].domain) == domain;
    endfunction

    function bit label_allows(int home, bit [3:0] pid, bit [15:0] page, bit write,
                              input lc_tb_die_cfg use_cfg = null, input int tag = -1);
      lc_tb_die_cfg c;
      bit [31:0] page_label;
      bit [31:0] requester;
      c = use_cfg != null ? use_cfg : cfg[home];
      if (!c.partition[pid].valid) return 1'b0;
      page_label = c.label[tag >= 0 ? 8'(tag) : c.page_tag(page)];
      requester  = c.label[c.partition[pid].label];
      if (write)
        return subset16(
            requester[31:16], page_label[31:16]
        ) && subset16(
            page_label[15:0], requester[15:0]
        );
      return subset16(
          page_label[31:16], requester[31:16]
      ) && subset16(
          requester[15:0], page_label[15:0]
      );
    endfunction

    // Page tags that the check of an access answered now may have used: the
    // tag in effect when it was accepted, and the new tag of every announced
    // write that completed after that. A write that completed in or after the
    // cycle of the answer came too late. An access accepted in or after the
    // completion cycle takes the new tag with no margin, because its check
    // at the home comes after it has crossed the link.
    function void check_tags(int home, lc_tb_die_cfg use_cfg, bit [15:0] page, longint accepted,
                             ref bit [7:0] tags[$]);
      bit [7:0] current;
      bit announced;
      longint completed;
      tags.delete();
      current = use_cfg.page_tag(page);
      announced = 1'b0;
      for (int k = tag_writes[home].size() - 1; k >= 0; k--) begin
        lc_tb_tag_write w;
        w = tag_writes[home][k];
        if (w.page != page) continue;
        if (!announced) current = w.new_tag;
        announced = 1'b1;
        if (w.cmd.end_cycle >= 0 && !w.cmd.slverr) completed = w.cmd.end_cycle;
        else completed = cycle_now;
        if (completed >= cycle_now) begin
          current = w.old_tag;
        end else if (completed > accepted) begin
          tags.push_back(current);
          current = w.old_tag;
        end else begin
          break;
        end
      end
      tags.push_back(current);
    endfunction

    // Split a burst into line requests, walking the beats in burst order
    function void split(lc_tb_txn t);
      lc_tb_line_t line;
      bit [47:0] a;
      t.lines.delete();
      for (int i = 0; i < t.beats(); i++) begin
        a = beat_addr(t.addr, t.len, t.size, t.burst, i);
        if (t.lines.size() == 0 || t.lines[$].addr[47:6] != a[47:6] || t.lines[$].beats == 4) begin
          line = '{default: 0};
          line.first_beat = i;
          line.beats = 0;
          line.addr = {a[47:6], 6'd0};
          line.home = -1;
          t.lines.push_back(line);
        end
        t.lines[$].beats++;
      end
    endfunction

    // A home checks a request from the peer again against its own region
    // and partition tables, which differ from the requester's only after a
    // one-sided switch. A request they refuse is denied there and changes
    // nothing.
    function bit home_refuses(lc_tb_txn t, lc_tb_decode_t d);
      lc_tb_decode_t h;
      if (!home_classifies || d.resp != RespOkay || d.sem || d.home == t.die) return 1'b0;
      h = decode(d.home, cfg[d.home].window_base + 48'(d.offset), t.pid, t.write, t.len);
      return h.resp != RespOkay || h.sem || h.home != d.home || h.domain != d.domain;
    endfunction

    // Outcome of every line of a burst, from the current tables and memory
    function void predict(lc_tb_txn t);
      lc_tb_decode_t d;
      bit refused;
      bit [47:0] a;
      int lane_base;
      bit [15:0] page;
      bit [7:0] tags[$];
      bit tables_allow;
      bit allowed;
      bit refused_label;
      split(t);
      d = decode(t.die, t.addr, t.pid, t.write, t.len);
      refused = home_refuses(t, d);
      foreach (t.lines[i]) begin
        t.lines[i].resp = refused ? RespSlverr : d.resp;
        if (d.resp != RespOkay || d.sem || refused) continue;
        t.lines[i].served = 1'b1;
        t.lines[i].home = d.home;
        t.lines[i].remote = d.home != t.die;
        t.lines[i].mem_addr = home_cfg(d.home, t).mem_base +
            48'(t.lines[i].addr - cfg[t.die].window_base);
        page = 16'((t.lines[i].addr - cfg[t.die].window_base) >> 12);
        tables_allow = home_tables_allow(home_cfg(d.home, t), d.home, t.pid, page, d.domain);
        check_tags(d.home, home_cfg(d.home, t), page, t.accept_cycle, tags);
        allowed = 1'b0;
        refused_label = 1'b0;
        foreach (tags[k]) begin
          if (label_allows(d.home, t.pid, page, t.write, home_cfg(d.home, t), int'(tags[k])))
            allowed = 1'b1;
          else refused_label = 1'b1;
        end
        t.lines[i].denied = refused_label || !tables_allow;
        t.lines[i].either = refused_label && allowed && tables_allow;
        t.lines[i].mem_error = mem_err[d.home].exists(t.lines[i].mem_addr[47:6]);
        t.lines[i].unknown = line_unknown(d.home, t.lines[i].mem_addr);
        if (t.lines[i].denied || t.lines[i].mem_error) t.lines[i].resp = RespSlverr;
        if (!t.write) begin
          t.lines[i].data = read_line(d.home, t.lines[i].mem_addr);
        end else begin
          t.lines[i].mask = '0;
          for (int b = 0; b < t.lines[i].beats; b++) begin
            int beat = t.lines[i].first_beat + b;
            a = beat_addr(t.addr, t.len, t.size, t.burst, beat);
            lane_base = int'(a[5:4]) * 16;
            for (int k = 0; k < 16; k++) begin
              if (t.wstrb[beat][k]) begin
                t.lines[i].mask[lane_base+k] = 1'b1;
                t.lines[i].data[8*(lane_base+k)+:8] = t.wdata[beat][8*k+:8];
              end
            end
          end
        end
      end
      t.predicted = 1'b1;
    endfunction

    // The B response tells which way the undecided lines of a write went,
    // unless another line of the burst failed too. Such lines become unknown.
    function void settle_write(lc_tb_txn t, bit [1:0] resp);
      bit other_error;
      other_error = 1'b0;
      foreach (t.lines[i])
        if ((!t.lines[i].either && t.lines[i].resp != RespOkay) || t.lines[i].mem_error)
          other_error = 1'b1;
      foreach (t.lines[i]) begin
        if (!t.lines[i].either) continue;
        t.lines[i].denied = resp != RespOkay;
        t.lines[i].resp = t.lines[i].denied || t.lines[i].mem_error ? RespSlverr : RespOkay;
        if (t.lines[i].denied && other_error)
          unknown[t.lines[i].home][t.lines[i].mem_addr[47:6]] = 1'b1;
      end
    endfunction

    function bit [1:0] worst_resp(lc_tb_txn t);
      bit [1:0] worst = RespOkay;
      foreach (t.lines[i])
      if (resp_rank(t.lines[i].resp) > resp_rank(worst)) worst = t.lines[i].resp;
      return worst;
    endfunction

    // Apply a completed write; lost lines become unknown
    function void commit_write(lc_tb_txn t, bit lost);
      foreach (t.lines[i]) begin
        if (!t.lines[i].served) continue;
        if (lost && t.lines[i].remote) begin
          unknown[t.lines[i].home][t.lines[i].mem_addr[47:6]] = 1'b1;
        end else if (t.lines[i].resp == RespOkay) begin
          write_line(t.lines[i].home, t.lines[i].mem_addr, t.lines[i].data, t.lines[i].mask);
          if (t.lines[i].mask == '1) unknown[t.lines[i].home].delete(t.lines[i].mem_addr[47:6]);
        end
      end
    endfunction

    function void forget(lc_tb_txn t);
      if (!t.predicted) predict(t);
      foreach (t.lines[i])
      if (t.lines[i].served) unknown[t.lines[i].home][t.lines[i].mem_addr[47:6]] = 1'b1;
    endfunction
  endclass

  // The register model's tables as the semaphore model reads them
  class lc_tb_sem_cfg_tables extends lc_tb_sem_tables;
    lc_tb_model model;

    function new(lc_tb_model m);
      model = m;
    endfunction

    virtual function bit partition_valid(int die, bit [3:0] pid);
      return model.cfg[die].partition[pid].valid;
    endfunction

    // The home keeps a label copy per partition entry, valid or not
    virtual function bit [31:0] partition_label(int die, bit [3:0] pid);
      return model.cfg[die].label[model.cfg[die].partition[pid].label];
    endfunction

    virtual function bit [31:0] sem_label(int n);
      return model.cfg[sem_home(n)].sem_label[n%32];
    endfunction
  endclass

  // Command to the APB master
  class lc_tb_apb_cmd;
    int            sys;
    int            die;
    bit            write;
    bit     [15:0] addr;
    bit     [31:0] data;
    bit     [ 3:0] pid;
    bit            done;
    bit     [31:0] rdata;
    bit            slverr;
    longint        start_cycle;
    longint        end_cycle;
  endclass

  // Bit error to be injected by the PHY
  class lc_tb_err_cmd;
    int            dir;
    int            slot;
    int            domain;
    int            beat;
    int            bit_index;
    bit            nonnull;
    bit            match_line;
    bit     [21:0] line;
    int            match_opcode = -1;
    longint        at_cycle;
    longint        not_before;
    bit            done;
    longint        hit_cycle;
    int            hit_slot;
  endclass

  // Request packet seen on the wire
  typedef struct {
    longint    cycle;
    int        dir;
    int        slot;
    bit [3:0]  seq;
    bit [4:0]  opcode;
    bit [6:0]  tracker;
    bit [21:0] line;
    bit [3:0]  pid;
    bit [71:0] body;
  } lc_tb_wire_t;

  // Beats 0 and 1 of a training slot as they left a die, which hold the
  // whole payload. The cycle is that of beat 0.
  typedef struct {
    longint     cycle;
    int         dir;
    bit [127:0] beat;
    bit [127:0] beat1;
  } lc_tb_train_t;

  // Memory write address seen at the memory model
  typedef struct {
    longint    cycle;
    int        die;
    bit [7:0]  id;
    bit [47:0] addr;
  } lc_tb_mem_aw_t;

  // Response event for the calendar check
  typedef struct {
    longint cycle;
    int     domain;
    int     turn_cycle;
    int     kind;
  } lc_tb_cal_event_t;

  // Everything one two-die system shares between its models and the test
  class lc_tb_env;
    int sys;
    lc_tb_model model;

    // Cluster queues and outstanding requests
    lc_tb_txn ar_q[2][4][$];
    lc_tb_txn aw_q[2][4][$];
    lc_tb_txn coh_q[2][4][$];
    lc_tb_txn rd_out[2][4][$];
    lc_tb_txn wr_out[2][4][$];
    lc_tb_txn coh_out[2][4][$];
    lc_tb_txn done_log[$];
    int completed[2][4];
    bit windowed;
    int window_len;

    // Lines with requests in flight
    int rd_busy[bit [41:0]];
    int wr_busy[bit [41:0]];
    int wr_owner[bit [41:0]];

    // Reset, PHY and memory controls
    bit clock_on;
    bit rst_n[2];
    bit phy_up;
    bit phy_side_down[2];
    bit mem_jitter;
    int mem_latency[2];
    bit mem_range_check[2];
    int mem_collisions;
    bit [127:0] mem_store[2][bit [43:0]];
    lc_tb_apb_cmd apb_q[2][$];
    bit init_seen[2];
    longint reset_release[2];

    // Link monitor results
    bit tx_locked[2];
    int tx_pos[2];
    bit tx_up[2];
    lc_tb_err_cmd err_q[$];
    lc_tb_err_cmd err_done[$];
    lc_tb_wire_t wire_log[$];
    bit log_wire;
    bit log_wire_all;
    bit log_train;
    lc_tb_train_t train_log[$];
    int slot_tally[2][4][TallyKinds];
    bit [1:0] last_kind[2][4];

    // Port values the tests look at
    bit [3:0] ar_flags[2];
    bit [3:0] aw_flags[2];
    bit [3:0] coh_flags[2];
    bit irq[2];
    bit [3:0] irq_domain[2];
    longint irq_rise[2][4][$];
    longint irq_fall[2][4][$];
    longint tx_up_cycle[2];

    // Semaphores and the transmit frame seen by the link monitor
    lc_tb_sem_model sem_model;
    lc_tb_sem_cfg_tables sem_tables;
    lc_tb_sem_probe sem_probe;
    longint tx_base[2];
    longint sem_irq_touched[2];

    // Cluster response stalls and write data ahead of its address
    int stall_percent;
    int long_stall_percent;
    bit [63:0] stall_seed;
    int stall_cycles[2][2];
    int stalls_long[2][2];
    int stall_runs[2][2];
    bit hold_ready[2][2];
    int held_cycles[2][2];
    bit [3:0] w_early;
    int aw_delay_max;
    int w_early_cycles[2];
    int w_early_bursts[2];
    bit log_mem_aw;
    lc_tb_mem_aw_t mem_aw_log[$];

    // Calendar check
    bit cal_record;
    lc_tb_cal_event_t rsp_events[2][$];
    lc_tb_cal_event_t home_events[2][$];

    function new(int sys_index);
      sys = sys_index;
      model = new();
      sem_tables = new(model);
      sem_model = new();
      sem_model.tables = sem_tables;
      sem_probe = new();
      sem_irq_touched = '{-100, -100};
      window_len = 72;
      phy_up = 1'b0;
      mem_latency = '{MemLatency, MemLatency};
      mem_range_check[0] = 1'b1;
      mem_range_check[1] = 1'b1;
      clock_on = 1'b0;
      rst_n[0] = 1'b0;
      rst_n[1] = 1'b0;
    endfunction

    function string tag();
      return $sformatf("sys%0d", sys);
    endfunction

    // Traffic
    function void push(lc_tb_txn t);
      if (t.coh) coh_q[t.die][t.domain].push_back(t);
      else if (t.write) aw_q[t.die][t.domain].push_back(t);
      else ar_q[t.die][t.domain].push_back(t);
    endfunction

    function int pending(int die = -1);
      int count = 0;
      for (int x = 0; x < 2; x++) begin
        if (die >= 0 && die != x) continue;
        for (int d = 0; d < 4; d++)
        count += ar_q[x][d].size() + aw_q[x][d].size() + coh_q[x][d].size() +
              rd_out[x][d].size() + wr_out[x][d].size() + coh_out[x][d].size();
      end
      return count;
    endfunction


    // Lines a request touches, for the in-flight rule
    function void busy_lines(lc_tb_txn t, ref bit [41:0] keys[$]);
      lc_tb_decode_t d;
      bit [47:0] a;
      keys.delete();
      if (t.coh) return;
      d = model.decode(t.die, t.addr, t.pid, t.write, t.len);
      if (d.resp != RespOkay || d.sem) return;
      for (int i = 0; i < t.beats(); i++) begin
        a = beat_addr(t.addr, t.len, t.size, t.burst, i);
        if (keys.size() == 0 || keys[$] != a[47:6]) keys.push_back(a[47:6]);
      end
    endfunction

    function bit can_present(lc_tb_txn t);
      bit [41:0] keys[$];
      int owner;
      owner = t.die * 4 + t.domain;
      if (t.overlap_ok) return 1'b1;
      busy_lines(t, keys);
      foreach (keys[i]) begin
        if (t.write) begin
          if (rd_busy.exists(keys[i])) return 1'b0;
          if (wr_busy.exists(keys[i]) && wr_owner[keys[i]] != owner) return 1'b0;
        end else if (wr_busy.exists(keys[i])) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function void hold_lines(lc_tb_txn t);
      busy_lines(t, t.busy_keys);
      foreach (t.busy_keys[i]) begin
        if (t.write) begin
          if (wr_busy.exists(t.busy_keys[i])) wr_busy[t.busy_keys[i]]++;
          else wr_busy[t.busy_keys[i]] = 1;
          wr_owner[t.busy_keys[i]] = t.die * 4 + t.domain;
        end else begin
          if (rd_busy.exists(t.busy_keys[i])) rd_busy[t.busy_keys[i]]++;
          else rd_busy[t.busy_keys[i]] = 1;
        end
      end
      t.busy_held = 1'b1;
    endfunction

    function void release_lines(lc_tb_txn t);
      bit [41:0] key;
      if (!t.busy_held) return;
      foreach (t.busy_keys[i]) begin
        key = t.busy_keys[i];
        if (t.write && wr_busy.exists(key)) begin
          wr_busy[key]--;
          if (wr_busy[key] == 0) wr_busy.delete(key);
        end else if (!t.write && rd_busy.exists(key)) begin
          rd_busy[key]--;
          if (rd_busy[key] == 0) rd_busy.delete(key);
        end
      end
      t.busy_held = 1'b0;
    endfunction

    // Scoreboard: requests accepted at the cluster port
    function void on_accept(lc_tb_txn t, longint cycle);
      t.accept_cycle = cycle;
      if (!t.coh) sem_accept(t, cycle);
      if (t.coh) coh_out[t.die][t.domain].push_back(t);
      else if (t.write) wr_out[t.die][t.domain].push_back(t);
      else rd_out[t.die][t.domain].push_back(t);
    endfunction

    function void finish(lc_tb_txn t, longint cycle);
      t.done_cycle = cycle;
      release_lines(t);
      completed[t.die][t.domain]++;
      done_log.push_back(t);
      if (verbose)
        tb_info($sformatf(
                "%s done %s resp %s lat %0d",
                tag(),
                t.describe(),
                resp_name(
                    t.resp
                ),
                cycle - t.accept_cycle
                ));
    endfunction

    function void record_rsp(int die, int domain, longint cycle, int turn_cycle, int kind);
      lc_tb_cal_event_t e;
      if (!cal_record) return;
      e.cycle = cycle;
      e.domain = domain;
      e.turn_cycle = turn_cycle;
      e.kind = kind;
      rsp_events[die].push_back(e);
    endfunction

    function void record_home(int die, int domain, longint cycle, int kind);
      lc_tb_cal_event_t e;
      if (!cal_record) return;
      e.cycle = cycle;
      e.domain = domain;
      e.turn_cycle = -1;
      e.kind = kind;
      home_events[die].push_back(e);
    endfunction

    // Scoreboard: one R beat
    function void on_r(int die, bit [7:0] rid, bit [127:0] data, bit [1:0] resp, bit last,
                       longint cycle);
      lc_tb_txn t;
      int d;
      int beat;
      int line_index;
      bit [47:0] a;
      bit [127:0] expect_data;
      bit [1:0] expect_resp;
      bit check_data;
      d = int'(rid[7:6]);
      if (rd_out[die][d].size() == 0) begin
        tb_error(
            $sformatf(
            "%s die%0d: R beat id %02h with no read outstanding in domain %0d", tag(), die, rid, d
            ));
        return;
      end
      t = rd_out[die][d][0];
      if (t.abandoned) return;
      if (rid != t.id) begin
        tb_error($sformatf(
                 "%s die%0d: R beat id %02h, expected id %02h of %s (order per domain)",
                 tag(),
                 die,
                 rid,
                 t.id,
                 t.describe()
                 ));
      end
      if (t.sem != null) begin
        void'(rd_out[die][d].pop_front());
        record_rsp(die, d, cycle, 0, 0);
        if (!last) tb_error($sformatf("%s die%0d: %s R beat without rlast", tag(), die, t.describe()));
        sem_done(t, resp, data, cycle);
        return;
      end
      if (t.beats_seen == 0) model.predict(t);
      beat = t.beats_seen;
      line_index = 0;
      foreach (t.lines[i]) if (beat >= t.lines[i].first_beat) line_index = i;
      if (beat == t.lines[line_index].first_beat) record_rsp(die, d, cycle, 0, 0);
      else record_rsp(die, d, cycle, beat - t.lines[line_index].first_beat, 0);
      // A line that may have been checked under either tag takes the outcome
      // of its first beat, and its later beats must agree
      if (t.lines[line_index].either && beat == t.lines[line_index].first_beat) begin
        t.lines[line_index].denied = resp != RespOkay && !t.lines[line_index].mem_error;
        t.lines[line_index].resp =
            t.lines[line_index].denied || t.lines[line_index].mem_error ? RespSlverr : RespOkay;
      end
      a = beat_addr(t.addr, t.len, t.size, t.burst, beat);
      expect_resp = t.lines[line_index].resp;
      check_data = !t.lines[line_index].unknown;
      if (expect_resp == RespOkay) expect_data = t.lines[line_index].data[128*a[5:4]+:128];
      else expect_data = '0;
      if (t.lines[line_index].mem_error && !t.lines[line_index].remote && !t.lines[line_index].denied)
        check_data = 1'b0;
      if (t.session_risk && t.lines[line_index].remote && resp == RespSlverr) begin
        expect_resp = RespSlverr;
        expect_data = '0;
        check_data  = 1'b1;
      end
      if (resp != expect_resp)
        tb_error($sformatf(
                 "%s die%0d: %s beat %0d resp %s, expected %s",
                 tag(),
                 die,
                 t.describe(),
                 beat,
                 resp_name(
                     resp
                 ),
                 resp_name(
                     expect_resp
                 )
                 ));
      if (check_data && data != expect_data)
        tb_error($sformatf(
                 "%s die%0d: %s beat %0d data %032h, expected %032h",
                 tag(),
                 die,
                 t.describe(),
                 beat,
                 data,
                 expect_data
                 ));
      if (last != (beat == t.beats() - 1))
        tb_error($sformatf("%s die%0d: %s beat %0d rlast %0d", tag(), die, t.describe(), beat, last
                 ));
      t.rdata.push_back(data);
      t.rresp.push_back(resp);
      t.beat_cycle.push_back(cycle);
      if (resp_rank(resp) > resp_rank(t.resp)) t.resp = resp;
      t.beats_seen++;
      if (t.beats_seen == t.beats()) begin
        void'(rd_out[die][d].pop_front());
        finish(t, cycle);
      end
    endfunction

    // Scoreboard: one B response
    function void on_b(int die, bit [7:0] bid, bit [1:0] resp, longint cycle);
      lc_tb_txn t;
      int d;
      bit [1:0] expect_resp;
      bit lost;
      d = int'(bid[7:6]);
      record_rsp(die, d, cycle, 0, 1);
      if (wr_out[die][d].size() == 0) begin
        tb_error($sformatf(
                 "%s die%0d: B id %02h with no write outstanding in domain %0d", tag(), die, bid, d
                 ));
        return;
      end
      t = wr_out[die][d].pop_front();
      if (t.abandoned) return;
      if (bid != t.id)
        tb_error($sformatf(
                 "%s die%0d: B id %02h, expected id %02h of %s (order per domain)",
                 tag(),
                 die,
                 bid,
                 t.id,
                 t.describe()
                 ));
      if (t.sem != null) begin
        sem_done(t, resp, '0, cycle);
        return;
      end
      model.predict(t);
      model.settle_write(t, resp);
      expect_resp = model.worst_resp(t);
      lost = 1'b0;
      if (t.session_risk && resp == RespSlverr) begin
        foreach (t.lines[i]) if (t.lines[i].remote) lost = 1'b1;
        if (lost) expect_resp = RespSlverr;
      end
      if (resp != expect_resp)
        tb_error($sformatf(
                 "%s die%0d: %s bresp %s, expected %s",
                 tag(),
                 die,
                 t.describe(),
                 resp_name(
                     resp
                 ),
                 resp_name(
                     expect_resp
                 )
                 ));
      t.resp = resp;
      t.beat_cycle.push_back(cycle);
      // A test that orders same-line writes itself commits them in home order
      if (!t.defer_commit) model.commit_write(t, lost);
      finish(t, cycle);
    endfunction

    // Scoreboard: coherent responses
    function void on_coh_rsp(int die, bit [7:0] rtag, bit [1:0] resp, bit [1:0] state, bit has_data,
                             longint cycle);
      lc_tb_txn t;
      int d;
      int min_delay;
      int expected;
      d = int'(rtag[7:6]);
      record_rsp(die, d, cycle, 0, 2);
      if (coh_out[die][d].size() == 0) begin
        tb_error($sformatf("%s die%0d: coherent response tag %02h unexpected", tag(), die, rtag));
        return;
      end
      t = coh_out[die][d].pop_front();
      if (t.abandoned) return;
      if (rtag != t.tag)
        tb_error($sformatf(
                 "%s die%0d: coherent response tag %02h, expected %02h", tag(), die, rtag, t.tag));
      expected = model.coh_expect(die, t.addr, t.pid, t.coh_op, min_delay);
      if (expected < 0)
        tb_error($sformatf("%s die%0d: coherent response tag %02h to a request this testbench cannot predict",
                           tag(), die, rtag));
      else if (resp != 2'(expected) || state != 2'd0 || has_data)
        tb_error($sformatf(
                 "%s die%0d: coherent response resp %s state %0d data %0d, expected %s, I, no data",
                 tag(),
                 die,
                 resp_name(
                     resp
                 ),
                 state,
                 has_data,
                 resp_name(
                     2'(expected)
                 )
                 ));
      if (cycle - t.accept_cycle < min_delay)
        tb_error($sformatf(
                 "%s die%0d: coherent response %0d cycles after the request",
                 tag(),
                 die,
                 cycle - t.accept_cycle
                 ));
      t.resp = resp;
      finish(t, cycle);
    endfunction

    // Semaphore operations: the classification at the requesting die decides
    // whether a burst is one, and the semaphore model checks its answer
    function void sem_accept(lc_tb_txn t, longint cycle);
      lc_tb_decode_t d;
      lc_tb_sem_rec r;
      d = model.decode(t.die, t.addr, t.pid, t.write, t.len);
      if (!d.sem) begin
        t.sem = null;
        return;
      end
      if (t.sem == null) t.sem = new();
      r = t.sem;
      r.sem = int'(d.offset[11:6]);
      r.die = t.die;
      r.domain = d.domain;
      r.pid = t.pid;
      if (!t.write) r.op = SemAcquire;
      else if (d.offset[5:4] == 2'd0) r.op = SemRelease;
      else r.op = t.wstrb[0][0] && t.wdata[0][0] ? SemSubscribe : SemUnsubscribe;
      r.accept_cycle = cycle;
      r.phase = tx_locked[t.die] ? int'(((cycle - tx_base[t.die]) % 80 + 80) % 80) : -1;
      sem_model.open(r);
    endfunction

    function void sem_done(lc_tb_txn t, bit [1:0] resp, bit [127:0] data, longint cycle);
      lc_tb_sem_rec r;
      string why;
      r = t.sem;
      r.done_cycle = cycle;
      r.w_cycle = t.w_cycle;
      t.resp = resp;
      t.beats_seen = 1;
      t.beat_cycle.push_back(cycle);
      if (!t.write) begin
        t.rdata.push_back(data);
        t.rresp.push_back(resp);
      end
      if (t.session_risk && resp == RespSlverr && sem_home(r.sem) != t.die) begin
        sem_model.drop(r);
        finish(t, cycle);
        return;
      end
      if (resp == RespOkay && !t.write) r.seen = data[0] ? SeenGranted : SeenBusy;
      else if (resp == RespOkay) r.seen = SeenOkay;
      else r.seen = SeenError;
      if (resp != RespOkay && resp != RespSlverr)
        tb_error($sformatf("%s die%0d: %s answered %s", tag(), t.die, r.describe(), resp_name(resp)));
      if (!t.write && data[127:1] != '0)
        tb_error($sformatf("%s die%0d: %s R data %032h, only bit 0 may be set", tag(), t.die,
                           r.describe(), data));
      if (!t.write && resp != RespOkay && data[0])
        tb_error($sformatf("%s die%0d: %s answered SLVERR with R data bit 0 set", tag(), t.die,
                           r.describe()));
      if (verbose)
        tb_info($sformatf("%s %s answered %s in cycle %0d%s", tag(), r.describe(), sem_seen_name(r.seen),
                          cycle, r.overlapped ? ", overlapped" : ""));
      if (!sem_model.close(r, why)) tb_error($sformatf("%s %s", tag(), why));
      sem_probe.add(r);
      finish(t, cycle);
    endfunction

    // irq_domain_o may be high only while a notification is possible
    function bit sem_irq_allowed(int die, int d);
      bit [31:0] enable;
      enable = model.cfg[die].rw_value[RegSemIrqEnable];
      if (cycle_now - sem_irq_touched[die] < 4) return 1'b1;
      if (!enable[d]) return 1'b0;
      if (sem_model.pending[die][d] != '0 || sem_model.unsure[die][d] != '0 ||
          sem_model.releases_open > 0)
        return 1'b1;
      for (int n = 0; n < NumSems; n++) if (sem_model.waiting[n].size() > 0) return 1'b1;
      return 1'b0;
    endfunction

    // A die reset drops what its cluster had in flight
    function void die_reset(int die);
      sem_model.die_reset(die);
      sem_irq_touched[die] = cycle_now;
      for (int d = 0; d < 4; d++) begin
        foreach (rd_out[die][d][i]) abandon(rd_out[die][d][i]);
        foreach (wr_out[die][d][i]) abandon(wr_out[die][d][i]);
        foreach (coh_out[die][d][i]) abandon(coh_out[die][d][i]);
        rd_out[die][d].delete();
        wr_out[die][d].delete();
        coh_out[die][d].delete();
      end
    endfunction

    function void abandon(lc_tb_txn t);
      t.abandoned = 1'b1;
      release_lines(t);
      if (t.write) model.forget(t);
    endfunction

    // Requests to the peer in flight may now be lost with their session
    function void mark_session_risk(int die);
      for (int d = 0; d < 4; d++) begin
        foreach (rd_out[die][d][i]) rd_out[die][d][i].session_risk = 1'b1;
        foreach (wr_out[die][d][i]) wr_out[die][d][i].session_risk = 1'b1;
        foreach (ar_q[die][d][i]) ar_q[die][d][i].session_risk = 1'b1;
        foreach (aw_q[die][d][i]) aw_q[die][d][i].session_risk = 1'b1;
      end
    endfunction

    // Memory contents of the testbench store
    function bit [127:0] mem_word(int die, bit [47:0] addr);
      if (mem_store[die].exists(addr[47:4])) return mem_store[die][addr[47:4]];
      return mem_init_word(die, {addr[47:4], 4'h0});
    endfunction

    // Compare the memory models against the reference model
    function int check_memory();
      int mismatches = 0;
      bit [511:0] line;
      bit [127:0] word;
      for (int die = 0; die < 2; die++) begin
        foreach (model.mem[die][key]) begin
          if (model.unknown[die].exists(key)) continue;
          line = model.mem[die][key];
          for (int w = 0; w < 4; w++) begin
            word = mem_word(die, {key, 2'(w), 4'h0});
            if (word != line[128*w+:128]) begin
              mismatches++;
              if (mismatches <= 4)
                tb_error($sformatf(
                         "%s die%0d memory at %012h holds %032h, model %032h",
                         tag(),
                         die,
                         {
                           key, 2'(w), 4'h0
                         },
                         word,
                         line[128*w+:128]
                         ));
            end
          end
        end
      end
      return mismatches;
    endfunction

    // Whether every event lies in its owner's turn at frame offset k.
    // Responses sit in RSP_CAL turns (a line's beats from the first cycle, B
    // and coherent responses in the first cycle). A memory AR leaves in the
    // first cycle of a HOME_CAL turn of its domain, an AW in the first cycle
    // of the turn after one, and a turn carries at most one of each.
    function bit calendar_fits(int die, bit home, int k);
      lc_tb_cal_event_t events[$];
      bit [1:0] owner[20];
      int position;
      int turn;
      longint last_turn[2];
      if (home) begin
        events = home_events[die];
        foreach (owner[t]) owner[t] = model.cfg[die].home_owner[t];
      end else begin
        events = rsp_events[die];
        foreach (owner[t]) owner[t] = model.cfg[die].rsp_owner[t];
      end
      last_turn = '{-1, -1};
      foreach (events[i]) begin
        position = int'((events[i].cycle + 80 - k) % 80);
        turn = position / 4;
        if (home) begin
          if (events[i].kind == 1) turn = (turn + 19) % 20;
          if (position % 4 != 0) return 1'b0;
          if ((events[i].cycle + 80 - k) / 4 == last_turn[events[i].kind]) return 1'b0;
          last_turn[events[i].kind] = (events[i].cycle + 80 - k) / 4;
        end else if (position % 4 != events[i].turn_cycle) begin
          return 1'b0;
        end
        if (owner[turn] != 2'(events[i].domain)) return 1'b0;
      end
      return 1'b1;
    endfunction

    // One frame offset for both calendars of die 0, and the same offset plus
    // the PHY delay on die 1
    function bit check_calendars(output int offset);
      offset = -1;
      for (int k = 0; k < 80; k++) begin
        if (calendar_fits(
                0, 1'b0, k
            ) && calendar_fits(
                0, 1'b1, k
            ) && calendar_fits(
                1, 1'b0, (k + PhyDelay) % 80
            ) && calendar_fits(
                1, 1'b1, (k + PhyDelay) % 80
            )) begin
          offset = k;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Which calendar has no offset at all, for the failure message
    function string calendar_misfits();
      string result;
      result = "";
      for (int die = 0; die < 2; die++) begin
        for (int home = 0; home < 2; home++) begin
          bit any;
          any = 1'b0;
          for (int k = 0; k < 80; k++) if (calendar_fits(die, 1'(home), k)) any = 1'b1;
          if (!any) result = {result, $sformatf(" die%0d %s", die, home ? "HOME_CAL" : "RSP_CAL")};
        end
      end
      return result == "" ? " (each fits alone, not together)" : {" (no offset for", result, ")"};
    endfunction
  endclass

  lc_tb_env envs[Systems];

  // Pages used by the standard tables
  localparam bit [15:0] PagesHome0 = 16'h0000;
  localparam bit [15:0] PagesHome1 = 16'h4000;
  localparam bit [15:0] PageCoherent = 16'h8000;
  localparam bit [15:0] PageSem = 16'h8100;
  localparam bit [15:0] PageDomain1Only = 16'h8200;
  localparam bit [15:0] PageShadowed = 16'h8300;
  localparam bit [15:0] PageInvalidRegion = 16'hA000;
  localparam bit [15:0] PageNoRegion = 16'hC000;

  // Random traffic of one domain on one die
  class lc_tb_gen;
    lc_tb_env env;
    lc_tb_rng rng;
    int die;
    int domain;
    bit [3:0] pids[$];
    int count;
    int gap_min;
    int gap_max;
    int write_percent;
    int remote_percent;
    int error_percent;
    int coh_percent;
    int long_percent;
    int max_beats;
    bit single_line;
    int pool_lines;
    longint start;
    int stream;
    int made;

    function new(lc_tb_env e, int die_index, int domain_index, bit [63:0] seed);
      env = e;
      die = die_index;
      domain = domain_index;
      rng = new(seed);
      pids.push_back(4'(domain));
      pids.push_back(4'(domain + 4));
      pids.push_back(4'(domain + 8));
      count = 50;
      gap_min = 0;
      gap_max = 40;
      write_percent = 50;
      remote_percent = 50;
      error_percent = 0;
      coh_percent = 0;
      long_percent = 10;
      max_beats = 256;
      pool_lines = 512;
      stream = die * 4 + domain;
    endfunction

    // Window address of a line in this generator's own pages
    function bit [47:0] pool_line(int home, int line);
      bit [15:0] page;
      page = (home == 0 ? PagesHome0 : PagesHome1) + 16'h0400 + 16'(stream) * 16'h0100 +
          16'(line / 64);
      return env.model.cfg[die].window_base + {20'd0, page, 6'(line % 64), 6'd0};
    endfunction

    function bit [47:0] error_addr();
      bit [47:0] base;
      base = env.model.cfg[die].window_base;
      case (rng.range(
          0, 5
      ))
        0: return base - 48'h40 * 48'(rng.range(1, 100));
        1: return base + 48'(WindowBytes) + 48'h40 * 48'(rng.range(0, 100));
        2: return base + {20'd0, PageNoRegion + 16'(rng.range(0, 255)), 12'(rng.range(0, 63) * 64)};
        3: return base + {20'd0, PageCoherent + 16'(rng.range(0, 255)), 12'd0};
        4: return base + {20'd0, PageSem + 16'(rng.range(0, 255)), 12'(rng.range(0, 63) * 64)};
        default: return base + {20'd0, PageInvalidRegion + 16'(rng.range(0, 255)), 12'd0};
      endcase
    endfunction

    // Choose burst shape at an address, never crossing 4 KiB
    function void shape(lc_tb_txn t, bit [47:0] line_addr);
      int kind;
      int bytes;
      int beats;
      int room;
      if (single_line) begin
        t.addr  = line_addr;
        t.size  = 3'd4;
        t.burst = BurstIncr;
        t.len   = 8'd3;
        return;
      end
      kind   = int'(rng.range(0, 9));
      t.size = 3'(rng.range(0, 4));
      if (rng.chance(60)) t.size = 3'd4;
      bytes = 1 << t.size;
      if (kind < 6) begin
        t.burst = BurstIncr;
        beats = rng.chance(long_percent) ? int'(rng.range(1, max_beats)) :
            int'(rng.range(1, max_beats < 16 ? max_beats : 16));
        t.addr = line_addr + 48'(rng.range(0, 63));
        room = 4096 - int'(t.addr[11:0]);
        if (beats * bytes > room) beats = room / bytes;
        if (beats < 1) beats = 1;
        t.len = 8'(beats - 1);
      end else if (kind < 8) begin
        int choices[4] = '{2, 4, 8, 16};
        t.burst = BurstWrap;
        beats   = choices[rng.range(0, 3)];
        t.len   = 8'(beats - 1);
        t.addr  = line_addr + 48'(rng.range(0, 63));
        t.addr  = t.addr & ~48'(bytes - 1);
      end else begin
        t.burst = BurstFixed;
        t.len   = 8'(rng.range(0, 15));
        t.addr  = line_addr + 48'(rng.range(0, 63));
      end
    endfunction

    function void fill_data(lc_tb_txn t, bit partial);
      bit [47:0] a;
      bit [15:0] lanes;
      t.wdata.delete();
      t.wstrb.delete();
      for (int i = 0; i < t.beats(); i++) begin
        a = beat_addr(t.addr, t.len, t.size, t.burst, i);
        lanes = beat_lanes(a, t.size);
        if (partial && rng.chance(30)) lanes = lanes & 16'(rng.next64());
        t.wdata.push_back({rng.next64(), rng.next64()});
        t.wstrb.push_back(lanes);
      end
    endfunction

    function lc_tb_txn make(longint when);
      lc_tb_txn t;
      int home;
      int line;
      t = new();
      t.die = die;
      t.stream = stream;
      t.index = made++;
      t.pid = pids[rng.range(0, pids.size()-1)];
      t.domain = env.model.request_domain(die, t.pid);
      t.not_before = when;
      t.prot = 3'(rng.range(0, 7));
      if (rng.chance(coh_percent)) begin
        t.coh = 1'b1;
        t.coh_op = 3'(rng.range(0, 4));
        t.tag = {2'(t.domain), 6'(rng.range(0, 63))};
        home = rng.chance(remote_percent) ? 1 - die : die;
        t.addr = pool_line(home, int'(rng.range(0, pool_lines - 1)));
        return t;
      end
      t.write = rng.chance(write_percent);
      t.id = {2'(t.domain), 6'(rng.range(0, 63))};
      home = rng.chance(remote_percent) ? 1 - die : die;
      line = int'(rng.range(0, pool_lines - 1));
      shape(t, pool_line(home, line));
      if (rng.chance(error_percent)) begin
        t.addr  = error_addr();
        t.burst = BurstIncr;
        t.size  = 3'd4;
        t.len   = 8'(rng.range(0, 7));
        if ((int'(t.len) + 1) * 16 > 4096 - int'(t.addr[11:0]))
          t.len = 8'((4096 - int'(t.addr[11:0])) / 16 - 1);
        // A single beat in lane 0 or 1 of a semaphore page is an operation,
        // and lane 2 keeps it an error
        if (t.len == 0 && t.addr[27:12] >= PageSem && t.addr[27:12] <= PageSem + 16'hFF)
          t.addr[5:4] = 2'd2;
      end
      if (t.write) fill_data(t, !single_line);
      return t;
    endfunction

    // Make every request now and queue them with their earliest cycles
    function void run();
      longint when;
      when = start;
      for (int i = 0; i < count; i++) begin
        when += longint'(rng.range(gap_min, gap_max));
        env.push(make(when));
      end
    endfunction
  endclass

endpackage
