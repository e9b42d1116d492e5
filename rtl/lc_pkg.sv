// Liatris-C2C shared types, link formats and default tables

package lc_pkg;

  // Configuration
  //
  // Every size of the block lives here. The link format fixes the widths
  // below, so a smaller configuration (the formal harness uses 2 domains,
  // 4 slots and 4 trackers) leaves the upper bits of those fields at zero.
  typedef struct packed {
    int unsigned num_domains;
    int unsigned slots_per_frame;
    int unsigned beats_per_slot;
    int unsigned num_trackers;
    int unsigned tracker_group;
    int unsigned replay_depth;
    int unsigned tx_queue_depth;
    int unsigned home_turns;
    int unsigned turn_cycles;
    int unsigned staging_lines;
    int unsigned region_entries;
    int unsigned partition_entries;
    int unsigned label_entries;
    int unsigned tag_entries;
    int unsigned sf_sets;
    int unsigned sf_ways;
    int unsigned num_sems;
    int unsigned snoop_bound;
  } lc_cfg_t;

  localparam lc_cfg_t LcDefaultCfg = '{
      num_domains: 4,
      slots_per_frame: 16,
      beats_per_slot: 5,
      num_trackers: 128,
      tracker_group: 8,
      replay_depth: 8,
      tx_queue_depth: 16,
      home_turns: 20,
      turn_cycles: 4,
      staging_lines: 64,
      region_entries: 16,
      partition_entries: 16,
      label_entries: 256,
      tag_entries: 65536,
      sf_sets: 1024,
      sf_ways: 16,
      num_sems: 64,
      snoop_bound: 32
  };

  // Fixed widths
  localparam int unsigned MaxDomains = 4;
  localparam int unsigned MaxSlots = 16;
  localparam int unsigned MaxTurns = 20;
  localparam int unsigned MaxGroups = 16;
  localparam int unsigned MaxRegions = 16;
  localparam int unsigned MaxPartitions = 16;

  localparam int unsigned DataWidth = 128;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned AddrWidth = 48;
  localparam int unsigned AxiIdWidth = 8;
  localparam int unsigned MemIdWidth = 8;
  localparam int unsigned PartIdWidth = 4;
  localparam int unsigned DomainWidth = 2;
  localparam int unsigned TrackerWidth = 7;
  localparam int unsigned LineWidth = 512;
  localparam int unsigned LineBytes = LineWidth / 8;
  localparam int unsigned LineBeats = LineWidth / DataWidth;
  localparam int unsigned LineOffsetWidth = 22;
  localparam int unsigned WindowOffsetWidth = 28;
  localparam int unsigned PageWidth = 16;
  localparam int unsigned LinesPerPageWidth = 6;
  localparam int unsigned TagWidth = 8;
  localparam int unsigned TagsPerWord = 8;
  localparam int unsigned TagWordIndexWidth = 13;
  localparam int unsigned LabelIndexWidth = 8;
  localparam int unsigned LabelHalfWidth = 16;
  localparam int unsigned OpcodeWidth = 5;
  localparam int unsigned PktWidth = 84;
  localparam int unsigned ShortPktWidth = 42;
  localparam int unsigned SeqWidth = 4;
  localparam int unsigned SlotIndexWidth = 4;
  localparam int unsigned BeatIndexWidth = 3;
  localparam int unsigned FrameCycleWidth = 7;
  localparam int unsigned TurnIndexWidth = 5;
  localparam int unsigned TurnCycleWidth = 2;
  localparam int unsigned EpochWidth = 32;
  localparam int unsigned SessionWidth = 8;
  localparam int unsigned CrcWidth = 32;
  localparam int unsigned SlotCtrlWidth = 44;
  localparam int unsigned SlotWidth = 640;

  localparam int unsigned FrameCycles = 80;
  localparam int unsigned LabelLatency = 3;
  localparam int unsigned ApbAddrWidth = 16;
  localparam int unsigned ApbDataWidth = 32;

  localparam logic [CrcWidth-1:0] CrcPoly = 32'h04C1_1DB7;
  localparam logic [31:0] TrainSync = 32'h4C43_5452;

  typedef logic [DomainWidth-1:0] domain_t;
  typedef logic [TrackerWidth-1:0] tracker_t;
  typedef logic [LineOffsetWidth-1:0] line_offset_t;
  typedef logic [PartIdWidth-1:0] part_id_t;
  typedef logic [LineWidth-1:0] line_data_t;
  typedef logic [LineBytes-1:0] line_mask_t;
  typedef logic [SeqWidth-1:0] seq_t;

  // AXI and link response codes share the AXI encoding
  typedef enum logic [1:0] {
    LC_RESP_OKAY   = 2'b00,
    LC_RESP_EXOKAY = 2'b01,
    LC_RESP_SLVERR = 2'b10,
    LC_RESP_DECERR = 2'b11
  } lc_resp_e;

  typedef enum logic [1:0] {
    LC_BURST_FIXED = 2'b00,
    LC_BURST_INCR  = 2'b01,
    LC_BURST_WRAP  = 2'b10
  } lc_burst_e;

  // Region classes
  typedef enum logic [1:0] {
    LC_CLASS_NONCOH   = 2'd0,
    LC_CLASS_COHERENT = 2'd1,
    LC_CLASS_SEM      = 2'd2,
    LC_CLASS_RESERVED = 2'd3
  } lc_class_e;

  // Slot control field
  typedef enum logic [1:0] {
    LC_SLOT_NULL   = 2'd0,
    LC_SLOT_HEADER = 2'd1,
    LC_SLOT_DATA   = 2'd2,
    LC_SLOT_TRAIN  = 2'd3
  } lc_slot_kind_e;

  typedef struct packed {
    logic [CrcWidth-1:0] crc;
    lc_slot_kind_e       kind;
    seq_t                seq;
    seq_t                ack_seq;
    logic                ack_valid;
    logic                nak;
  } lc_slot_ctrl_t;

  // Packet opcodes
  //
  // Codes 8 to 30 are allocated to the coherence, semaphore and control
  // messages so that the receive decode never changes when they are added.
  typedef enum logic [OpcodeWidth-1:0] {
    LC_OP_NONE        = 5'd0,
    LC_OP_RD          = 5'd1,
    LC_OP_WR          = 5'd2,
    LC_OP_WMASK       = 5'd3,
    LC_OP_RD_RSP      = 5'd4,
    LC_OP_WR_RSP      = 5'd5,
    LC_OP_RD_SHARED   = 5'd8,
    LC_OP_RD_UNIQUE   = 5'd9,
    LC_OP_CLEAN_UNIQ  = 5'd10,
    LC_OP_WRITE_BACK  = 5'd11,
    LC_OP_EVICT       = 5'd12,
    LC_OP_SNP_SHARED  = 5'd13,
    LC_OP_SNP_INV     = 5'd14,
    LC_OP_SNP_RSP     = 5'd15,
    LC_OP_SNP_RSP_DAT = 5'd16,
    LC_OP_COH_RSP     = 5'd17,
    LC_OP_COH_RSP_DAT = 5'd18,
    LC_OP_PROBE       = 5'd19,
    LC_OP_PROBE_RSP   = 5'd20,
    LC_OP_COH_DONE    = 5'd21,
    LC_OP_ORPHAN_WB   = 5'd22,
    LC_OP_ANSWER_WRITTEN = 5'd23,
    LC_OP_ANSWER_TAKEN = 5'd27,
    LC_OP_SEM_OP      = 5'd24,
    LC_OP_SEM_RSP     = 5'd25,
    LC_OP_SEM_NOTIFY  = 5'd26,
    LC_OP_RECOVERED   = 5'd30
  } lc_opcode_e;

  // Packets
  typedef struct packed {
    lc_opcode_e     opcode;
    tracker_t       tracker;
    logic [71:0]    body;
  } lc_pkt_t;

  // Short form, the upper half of a packet. Every packet but WMASK and
  // SEM_NOTIFY keeps its body below bit 42 at zero, so it can ride beside a
  // data packet in beat 0 of a data slot.
  typedef logic [ShortPktWidth-1:0] short_pkt_t;

  // Each function looks at part of the packet only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic lc_pkt_short(lc_pkt_t pkt);
    return pkt.opcode != LC_OP_WMASK && pkt.opcode != LC_OP_SEM_NOTIFY &&
        pkt[PktWidth-ShortPktWidth-1:0] == '0;
  endfunction

  function automatic short_pkt_t lc_pkt_to_short(lc_pkt_t pkt);
    return pkt[PktWidth-1-:ShortPktWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic lc_pkt_t lc_pkt_from_short(short_pkt_t short_pkt);
    return lc_pkt_t'({short_pkt, (PktWidth - ShortPktWidth)'(0)});
  endfunction

  typedef struct packed {
    line_offset_t   line;
    part_id_t       pid;
    logic [2:0]     prot;
    logic [42:0]    reserved;
  } lc_req_body_t;

  typedef struct packed {
    line_mask_t     mask;
    logic [7:0]     reserved;
  } lc_mask_body_t;

  typedef struct packed {
    lc_resp_e       resp;
    logic [69:0]    reserved;
  } lc_rsp_body_t;

  // Training slot payload, placed from bit 595 of the slot downwards
  // (beat 0 bits 83:0, then beats 1 to 4), the rest zero
  typedef struct packed {
    logic [31:0]                     sync;
    logic [SlotIndexWidth-1:0]       slot;
    logic [EpochWidth-1:0]           epoch;
    logic                            die_id;
    logic                            fresh;
    logic                            timeout_expired;
    logic [SessionWidth-1:0]         session;
    logic                            new_session;
    logic                            locked;
    logic                            ready;
    logic [EpochWidth-1:0]           start_epoch;
    logic [MaxDomains-1:0][SeqWidth-1:0] expected_seq;
    logic [2*MaxSlots-1:0]           schedule;
  } lc_train_t;

  // Calendar time, driven by lc_lctl
  typedef struct packed {
    logic                         run;
    logic [FrameCycleWidth-1:0]   frame_cycle;
    logic [SlotIndexWidth-1:0]    slot;
    logic [BeatIndexWidth-1:0]    beat;
    logic [TurnIndexWidth-1:0]    turn;
    logic [TurnCycleWidth-1:0]    turn_cycle;
    logic [EpochWidth-1:0]        epoch;
  } lc_time_t;

  // Tables
  typedef struct packed {
    logic                 valid;
    lc_class_e            cls;
    logic [MaxDomains-1:0] domain_mask;
    logic                 home_die;
    logic [PageWidth-1:0] base_page;
    logic [PageWidth-1:0] limit_page;
  } lc_region_t;

  typedef struct packed {
    logic                        valid;
    domain_t                     domain;
    logic [LabelIndexWidth-1:0]  label_index;
  } lc_partition_t;

  localparam int unsigned MaxWays = 16;

  typedef struct packed {
    logic [MaxSlots-1:0][DomainWidth-1:0]      slot_owner;
    logic [MaxSlots-1:0][DomainWidth-1:0]      rx_slot_owner;
    logic [MaxTurns-1:0][DomainWidth-1:0]      home_owner;
    logic [MaxTurns-1:0][DomainWidth-1:0]      rsp_owner;
    logic [MaxGroups-1:0][DomainWidth-1:0]     group_owner;
    logic [MaxGroups-1:0]                      group_drain;
    logic [MaxWays-1:0][DomainWidth-1:0]       sf_way_owner;
    logic [MaxWays-1:0]                        sf_way_drain;
    lc_region_t [MaxRegions-1:0]               region;
    lc_partition_t [MaxPartitions-1:0]         partition;
    logic [AddrWidth-1:0]                      window_base;
    logic [AddrWidth-1:0]                      mem_base;
    logic [LabelIndexWidth-1:0]                cfg_label;
    logic [15:0]                               replay_timeout;
    logic [23:0]                               linkdown_timeout;
  } lc_tables_t;

  // Coherent port
  typedef enum logic [2:0] {
    LC_COH_RD_SHARED    = 3'd0,
    LC_COH_RD_UNIQUE    = 3'd1,
    LC_COH_CLEAN_UNIQUE = 3'd2,
    LC_COH_WRITE_BACK   = 3'd3,
    LC_COH_EVICT        = 3'd4
  } lc_coh_op_e;

  typedef enum logic [1:0] {
    LC_MESI_I = 2'd0,
    LC_MESI_S = 2'd1,
    LC_MESI_E = 2'd2,
    LC_MESI_M = 2'd3
  } lc_mesi_e;

  typedef enum logic {
    LC_SNP_SHARED = 1'b0,
    LC_SNP_INV    = 1'b1
  } lc_snp_op_e;

  localparam int unsigned CohTagWidth = 8;

  typedef struct packed {
    lc_coh_op_e              op;
    logic [CohTagWidth-1:0]  tag;
    logic [AddrWidth-1:0]    addr;
    part_id_t                pid;
    line_data_t              data;
  } lc_coh_req_t;

  typedef struct packed {
    logic [CohTagWidth-1:0]  tag;
    lc_resp_e                resp;
    lc_mesi_e                state;
    logic                    has_data;
    line_data_t              data;
  } lc_coh_rsp_t;

  typedef struct packed {
    lc_snp_op_e              op;
    logic [CohTagWidth-1:0]  id;
    logic [AddrWidth-1:0]    addr;
    domain_t                 domain;
  } lc_snp_t;

  typedef struct packed {
    logic [CohTagWidth-1:0]  id;
    logic                    hit;
    logic                    dirty;
    line_data_t              data;
  } lc_snp_rsp_t;

  // Coherent messages on the link
  //
  // Snoops, probes and their answers carry the home transaction number in
  // the tracker field of the packet.
  localparam int unsigned HtnWidth = TrackerWidth;
  localparam int unsigned ReturnedTrackers = 2;
  // Covers a domain at DomainSlotLimit slots, about 0.11 lines per cycle,
  // over a snoop round trip of up to about 280 cycles
  localparam int unsigned PeerSnoopLimit = 32;
  localparam int unsigned LocalWriteBackSlots = 4;
  localparam int unsigned LocalSnoopLimit = 8;
  // Used by the port's snoop answer delay
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned SnoopAnswerSlack = 8;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned AnswerBuffers = 2;

  typedef logic [HtnWidth-1:0] htn_field_t;

  typedef enum logic [1:0] {
    LC_GRANT_NONE   = 2'd0,
    LC_GRANT_S      = 2'd1,
    LC_GRANT_E      = 2'd2,
    LC_GRANT_UNIQUE = 2'd3
  } lc_grant_e;

  typedef enum logic [1:0] {
    LC_ANSWER_MISS  = 2'd0,
    LC_ANSWER_CLEAN = 2'd1,
    LC_ANSWER_DIRTY = 2'd2
  } lc_answer_e;

  typedef enum logic [1:0] {
    LC_HOME_SNP_SHARED = 2'd0,
    LC_HOME_SNP_INV    = 2'd1,
    LC_HOME_SNP_PROBE  = 2'd2
  } lc_home_snp_op_e;

  typedef struct packed {
    logic     valid;
    tracker_t tracker;
  } lc_returned_t;

  // Requests, write-backs and evicts use lc_req_body_t
  typedef struct packed {
    line_offset_t line;
    logic [49:0]  reserved;
  } lc_snp_body_t;

  typedef struct packed {
    lc_answer_e  answer;
    logic [69:0] reserved;
  } lc_answer_body_t;

  typedef struct packed {
    lc_resp_e                            resp;
    lc_grant_e                           grant;
    lc_returned_t [ReturnedTrackers-1:0] returned;
    logic [51:0]                         reserved;
  } lc_grant_body_t;

  // lc_port to lc_trk, coherent requests and answers to snoops from the link.
  // An answer's releases field is the number of the domain's write-backs and
  // evicts to the peer that must have been sent before it, modulo 256. An answer carries
  // the snooped line, and shared marks the answer to a snoop-shared.
  typedef struct packed {
    domain_t                domain;
    logic                   answer;
    logic [7:0]             releases;
    lc_coh_op_e             op;
    logic [CohTagWidth-1:0] tag;
    line_offset_t           line;
    part_id_t               pid;
    logic                   remote;
    lc_resp_e               err;
    htn_field_t             htn;
    lc_answer_e             answer_kind;
    logic                   probe;
    logic                   shared;
    line_data_t             data;
  } lc_coh_line_req_t;

  // lc_trk to lc_port, coherent responses. Line and partition are kept for
  // the stall report only.
  typedef struct packed {
    domain_t                domain;
    logic [CohTagWidth-1:0] tag;
    line_offset_t           line;
    part_id_t               pid;
    lc_resp_e               resp;
    lc_mesi_e               state;
    logic                   has_data;
    line_data_t             data;
  } lc_coh_line_rsp_t;

  // lc_home to lc_port, snoops of the local cluster for lines homed here
  typedef struct packed {
    domain_t         domain;
    lc_home_snp_op_e op;
    line_offset_t    line;
    htn_field_t      htn;
  } lc_home_snp_t;

  // lc_port to lc_home, their answers at the snoop bound
  typedef struct packed {
    domain_t    domain;
    htn_field_t htn;
    lc_answer_e answer;
    line_data_t data;
  } lc_home_snp_rsp_t;

  // lc_port to lc_home, local write-backs of lines homed here
  typedef struct packed {
    domain_t                                domain;
    logic [$clog2(LocalWriteBackSlots)-1:0] slot;
    line_offset_t                           line;
    part_id_t                               pid;
    line_data_t                             data;
  } lc_local_wb_t;

  // Internal request and response structs (defaults of the type parameters)

  // lc_port to lc_trk, one per 64-byte line
  typedef struct packed {
    domain_t              domain;
    logic                 write;
    logic [AxiIdWidth-1:0] axi_id;
    line_offset_t         line;
    part_id_t             pid;
    logic [2:0]           prot;
    logic                 remote;
    lc_resp_e             err;
    logic                 burst_last;
    logic [2:0]           beats;
    logic [3:0][1:0]      lane;
    line_mask_t           mask;
    line_data_t           data;
    logic                 sem;
  } lc_line_req_t;

  // lc_trk to lc_port, read line or write burst completion
  typedef struct packed {
    domain_t              domain;
    logic [AxiIdWidth-1:0] axi_id;
    line_offset_t         line;
    part_id_t             pid;
    lc_resp_e             resp;
    logic                 burst_last;
    logic [2:0]           beats;
    logic [3:0][1:0]      lane;
    line_data_t           data;
  } lc_line_rsp_t;

  // lc_trk to lc_home, local requests
  typedef struct packed {
    domain_t              domain;
    tracker_t             tracker;
    logic                 write;
    logic                 coh;
    lc_coh_op_e           coh_op;
    line_offset_t         line;
    part_id_t             pid;
    logic [2:0]           prot;
    line_mask_t           mask;
    line_data_t           data;
  } lc_home_req_t;

  // lc_home to lc_trk, local responses
  typedef struct packed {
    domain_t              domain;
    tracker_t             tracker;
    logic                 write;
    lc_resp_e             resp;
    logic                 coh;
    lc_mesi_e             state;
    logic                 has_data;
    line_data_t           data;
  } lc_home_rsp_t;

  // Producers to the lc_sched transmit queues
  typedef struct packed {
    domain_t              domain;
    lc_pkt_t              pkt;
    logic                 has_data;
    line_data_t           data;
  } lc_tx_pkt_t;

  // lc_link receive delivery
  typedef struct packed {
    domain_t              domain;
    lc_pkt_t              pkt;
    line_data_t           data;
  } lc_rx_pkt_t;

  // Label check
  typedef struct packed {
    domain_t              domain;
    logic                 write;
    // A coherent read that asks for ownership must pass both rules
    logic                 ownership;
    line_offset_t         line;
    part_id_t             pid;
  } lc_label_req_t;

  // A read check also reports whether a write would be allowed, which a
  // coherent read needs for its grant
  typedef struct packed {
    logic                 allow;
    logic                 write_allow;
  } lc_label_rsp_t;

  // Link state, driven by lc_lctl
  typedef enum logic [2:0] {
    LC_LINK_RESET  = 3'd0,
    LC_LINK_DESKEW = 3'd1,
    LC_LINK_TRAIN  = 3'd2,
    LC_LINK_UP     = 3'd3,
    LC_LINK_DOWN   = 3'd4
  } lc_link_state_e;

  // Configuration access to lc_label
  typedef enum logic [2:0] {
    LC_LBL_TAG_READ     = 3'd0,
    LC_LBL_TAG_WRITE    = 3'd1,
    LC_LBL_LABEL_READ   = 3'd2,
    LC_LBL_LABEL_WRITE  = 3'd3,
    LC_LBL_CFG_CHECK    = 3'd4,
    LC_LBL_SHADOW_WRITE = 3'd5
  } lc_lbl_op_e;

  typedef struct packed {
    lc_lbl_op_e                   op;
    logic [TagWordIndexWidth-1:0] index;
    logic [63:0]                  wdata;
  } lc_lbl_cfg_req_t;

  // Link status and counters, lc_link and lc_lctl to lc_cfg
  typedef struct packed {
    lc_link_state_e          state;
    logic                    rx_locked;
    logic                    schedule_mismatch;
    logic                    peer_fresh;
    logic                    table_mismatch;
    logic                    table_mismatch_rise;
    logic [SessionWidth-1:0] session;
  } lc_link_status_t;

  // Table switch control word, one inverted bit per slot over eight frames
  localparam int unsigned CtlWordWidth = 128;
  localparam int unsigned CtlPeriodFrames = 8;
  localparam int unsigned CtlEpochWidth = 16;
  localparam int unsigned TableSumWidth = 32;

  typedef struct packed {
    logic [TableSumWidth-1:0]   active_sum;
    logic [TableSumWidth-1:0]   shadow_sum;
    logic                       armed;
    logic                       enabled;
    logic [13:0]                reserved;
    logic [CtlEpochWidth-1:0]   epoch;
    logic [2*MaxSlots-1:0]      schedule;
  } lc_ctl_word_t;

  // Reasons of a SCHEDULE fault
  localparam int unsigned SwitchReasonWidth = 4;
  localparam logic [SwitchReasonWidth-1:0] SwitchTraining = 4'd0;
  localparam logic [SwitchReasonWidth-1:0] SwitchPeerNotArmed = 4'd1;
  localparam logic [SwitchReasonWidth-1:0] SwitchScheduleDiffers = 4'd2;
  localparam logic [SwitchReasonWidth-1:0] SwitchNoWord = 4'd3;
  localparam logic [SwitchReasonWidth-1:0] SwitchArm = 4'd4;
  localparam logic [SwitchReasonWidth-1:0] SwitchNotDrained = 4'd5;
  localparam logic [SwitchReasonWidth-1:0] SwitchRecall = 4'd6;
  localparam logic [SwitchReasonWidth-1:0] SwitchSlots = 4'd7;
  localparam logic [SwitchReasonWidth-1:0] SwitchTablesDiffer = 4'd8;
  localparam logic [SwitchReasonWidth-1:0] SwitchShadowDiffers = 4'd9;

  // Most slots per frame that one domain may hold. Eight replay entries, each
  // held about 70 cycles from slot build to its ack, carry 9 slots per frame
  // (measured at 10 slots), so a schedule that gives a domain more is refused.
  localparam int unsigned DomainSlotLimit = 9;

  // Fault log entries
  typedef enum logic [2:0] {
    LC_FAULT_LABEL_READ  = 3'd0,
    LC_FAULT_LABEL_WRITE = 3'd1,
    LC_FAULT_REGION      = 3'd2,
    LC_FAULT_DECODE      = 3'd3,
    LC_FAULT_CFG_WRITE   = 3'd4,
    LC_FAULT_SCHEDULE    = 3'd5,
    LC_FAULT_PORT        = 3'd6,
    LC_FAULT_SEMAPHORE   = 3'd7
  } lc_fault_e;

  typedef struct packed {
    lc_fault_e            kind;
    domain_t              domain;
    part_id_t             pid;
    line_offset_t         line;
  } lc_fault_t;

  // Default tables
  function automatic lc_tables_t lc_default_tables();
    lc_tables_t t;
    t = '0;
    for (int s = 0; s < MaxSlots; s++) begin
      if (s % 4 == 0) t.slot_owner[s] = 2'd0;
      else if (s % 2 == 1) t.slot_owner[s] = 2'd1;
      else if (s == 14) t.slot_owner[s] = 2'd3;
      else t.slot_owner[s] = 2'd2;
    end
    for (int turn = 0; turn < MaxTurns; turn++) begin
      // Domain 0 takes turn 3 of every five, which a request delivered from
      // either die's domain 0 slots reaches with the least wait
      case (turn % 5)
        0: t.home_owner[turn] = ((turn / 5) % 2 == 0) ? 2'd3 : 2'd1;
        1, 2: t.home_owner[turn] = 2'd1;
        3: t.home_owner[turn] = 2'd0;
        default: t.home_owner[turn] = 2'd2;
      endcase
      t.rsp_owner[turn] = t.home_owner[turn];
    end
    for (int g = 0; g < MaxGroups; g++) begin
      if (g < 3) t.group_owner[g] = 2'd0;
      else if (g < 9) t.group_owner[g] = 2'd1;
      else if (g < 13) t.group_owner[g] = 2'd2;
      else t.group_owner[g] = 2'd3;
    end
    t.rx_slot_owner = t.slot_owner;
    t.group_drain = '0;
    t.sf_way_owner = t.group_owner;
    t.sf_way_drain = '0;
    t.region = '0;
    t.partition = '0;
    t.window_base = '0;
    t.mem_base = '0;
    t.cfg_label = '0;
    t.replay_timeout = 16'd400;
    t.linkdown_timeout = 24'd20000;
    return t;
  endfunction

  // CRC seed of a slot
  function automatic logic [CrcWidth-1:0] lc_crc_seed(
      input logic [SlotIndexWidth-1:0] slot, input domain_t owner, input logic train);
    logic [CrcWidth-1:0] seed;
    seed = 32'hFFFF_FFFF;
    seed[SlotIndexWidth-1:0] = ~slot;
    if (!train) seed[SlotIndexWidth+:DomainWidth] = ~owner;
    return seed;
  endfunction

  // CRC-32 of one 128-bit beat, MSB first, no reflection
  //
  // The serial form is used only at elaboration, to build the XOR masks of
  // the parallel form below. Synthesis keeps most of a 128-step shift chain
  // as logic depth, while the masks give one XOR tree per output bit.
  function automatic logic [CrcWidth-1:0] lc_crc_beat_serial(
      input logic [CrcWidth-1:0] crc_in, input logic [DataWidth-1:0] beat);
    logic [CrcWidth-1:0] crc;
    logic feedback;
    crc = crc_in;
    for (int i = DataWidth - 1; i >= 0; i--) begin
      feedback = crc[CrcWidth-1] ^ beat[i];
      crc = {crc[CrcWidth-2:0], 1'b0};
      if (feedback) crc = crc ^ CrcPoly;
    end
    return crc;
  endfunction

  typedef logic [CrcWidth-1:0][CrcWidth-1:0] crc_state_masks_t;
  typedef logic [CrcWidth-1:0][DataWidth-1:0] crc_data_masks_t;

  function automatic crc_state_masks_t lc_crc_state_masks();
    crc_state_masks_t masks;
    logic [CrcWidth-1:0] column;
    masks = '0;
    for (int i = 0; i < CrcWidth; i++) begin
      column = lc_crc_beat_serial(CrcWidth'(1) << i, '0);
      for (int j = 0; j < CrcWidth; j++) masks[j][i] = column[j];
    end
    return masks;
  endfunction

  function automatic crc_data_masks_t lc_crc_data_masks();
    crc_data_masks_t masks;
    logic [CrcWidth-1:0] column;
    masks = '0;
    for (int i = 0; i < DataWidth; i++) begin
      column = lc_crc_beat_serial('0, DataWidth'(1) << i);
      for (int j = 0; j < CrcWidth; j++) masks[j][i] = column[j];
    end
    return masks;
  endfunction

  localparam crc_state_masks_t CrcStateMasks = lc_crc_state_masks();
  localparam crc_data_masks_t CrcDataMasks = lc_crc_data_masks();

  function automatic logic [CrcWidth-1:0] lc_crc_beat(
      input logic [CrcWidth-1:0] crc_in, input logic [DataWidth-1:0] beat);
    logic [CrcWidth-1:0] crc;
    for (int j = 0; j < CrcWidth; j++) begin
      crc[j] = ^(crc_in & CrcStateMasks[j]) ^ ^(beat & CrcDataMasks[j]);
    end
    return crc;
  endfunction

  // Semaphores
  localparam int unsigned SemWidth = 6;
  localparam int unsigned SemHomed = 32;
  localparam int unsigned SemIndexWidth = 5;
  localparam int unsigned SemSubscribers = 2 * MaxDomains;

  typedef logic [SemWidth-1:0] sem_t;

  typedef enum logic [1:0] {
    LC_SEM_ACQUIRE     = 2'd0,
    LC_SEM_RELEASE     = 2'd1,
    LC_SEM_SUBSCRIBE   = 2'd2,
    LC_SEM_UNSUBSCRIBE = 2'd3
  } lc_sem_op_e;

  // Reason codes of a SEMAPHORE fault
  typedef enum logic [1:0] {
    LC_SEM_FAULT_NONE      = 2'd0,
    LC_SEM_FAULT_LABEL     = 2'd1,
    LC_SEM_FAULT_NOT_OWNER = 2'd2,
    LC_SEM_FAULT_PARTITION = 2'd3
  } lc_sem_fault_e;

  typedef struct packed {
    sem_t           sem;
    part_id_t       pid;
    lc_sem_op_e     op;
    logic [59:0]    reserved;
  } lc_sem_body_t;

  typedef struct packed {
    lc_resp_e       resp;
    logic           granted;
    logic [68:0]    reserved;
  } lc_sem_rsp_body_t;

  typedef struct packed {
    logic [SemHomed-1:0] released;
    logic [39:0]         reserved;
  } lc_sem_notify_body_t;

  // lc_trk to lc_sem, operations homed here
  typedef struct packed {
    domain_t              domain;
    tracker_t             tracker;
    lc_sem_op_e           op;
    sem_t                 sem;
    part_id_t             pid;
  } lc_sem_req_t;

  // lc_sem to lc_trk, answers to those operations
  typedef struct packed {
    domain_t              domain;
    tracker_t             tracker;
    lc_resp_e             resp;
    logic                 granted;
  } lc_sem_rsp_t;

endpackage
