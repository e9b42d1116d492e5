// Snoop filter and home transaction table types

package lc_sf_pkg;

  import lc_pkg::*;

  // Home transaction table entries per domain
  localparam int unsigned SfEntries = 64;
  // The table's own HTN width, narrower than the packet field of lc_pkg
  /* verilator lint_off VARHIDDEN */
  localparam int unsigned HtnWidth = $clog2(SfEntries);
  /* verilator lint_on VARHIDDEN */

  // Holders of a write-back or evict: one per tracker number, then four local
  // write lines and one orphan buffer per keep slot of the requester in each
  // domain (answer buffers, outstanding snoops and the replay window)
  localparam int unsigned SfLocalHolds = 4;
  localparam int unsigned SfOrphanHolds = AnswerBuffers + PeerSnoopLimit + LcDefaultCfg.replay_depth;
  localparam int unsigned SfHoldSlots = 128 + MaxDomains * (SfLocalHolds + SfOrphanHolds);
  localparam int unsigned HoldSlotWidth = $clog2(SfHoldSlots);

  typedef logic [HtnWidth-1:0] htn_t;
  typedef logic [HoldSlotWidth-1:0] hold_slot_t;

  // Filter entry state, I is 0 so a cleared word is empty
  typedef enum logic [1:0] {
    LC_SF_I = 2'd0,
    LC_SF_S = 2'd1,
    LC_SF_U = 2'd2
  } lc_sf_state_e;

  // Operations started in the home pipeline
  typedef enum logic [2:0] {
    LC_SF_OP_READ_SHARED  = 3'd0,
    LC_SF_OP_READ_UNIQUE  = 3'd1,
    LC_SF_OP_CLEAN_UNIQUE = 3'd2,
    LC_SF_OP_WRITE_BACK   = 3'd3,
    LC_SF_OP_EVICT        = 3'd4,
    LC_SF_OP_RECALL       = 3'd5,
    LC_SF_OP_DIRTY_WRITE  = 3'd6,
    LC_SF_OP_DRAIN        = 3'd7
  } lc_sf_op_e;

  typedef enum logic [1:0] {
    LC_SF_SRC_LOCAL  = 2'd0,
    LC_SF_SRC_PEER   = 2'd1,
    LC_SF_SRC_ORPHAN = 2'd2
  } lc_sf_src_e;

  // Home transaction table entry kinds
  typedef enum logic [2:0] {
    LC_SF_KIND_LOCAL_READ = 3'd0,
    LC_SF_KIND_PEER_READ  = 3'd1,
    LC_SF_KIND_BACK_INV   = 3'd2,
    LC_SF_KIND_RECALL     = 3'd3,
    LC_SF_KIND_WRITE_BACK = 3'd4,
    LC_SF_KIND_EVICT      = 3'd5
  } lc_sf_kind_e;

  typedef enum logic [1:0] {
    LC_SF_SNP_NONE   = 2'd0,
    LC_SF_SNP_SHARED = 2'd1,
    LC_SF_SNP_INV    = 2'd2,
    LC_SF_SNP_PROBE  = 2'd3
  } lc_sf_snoop_e;

  typedef enum logic [1:0] {
    LC_SF_GRANT_NONE        = 2'd0,
    LC_SF_GRANT_S           = 2'd1,
    LC_SF_GRANT_E           = 2'd2,
    LC_SF_GRANT_UNIQUE_ONLY = 2'd3
  } lc_sf_grant_e;

  typedef enum logic [1:0] {
    LC_SF_EV_PEER_ANSWER  = 2'd0,
    LC_SF_EV_LOCAL_ANSWER = 2'd1,
    LC_SF_EV_DONE         = 2'd2,
    LC_SF_EV_WRITE_DONE   = 2'd3
  } lc_sf_event_e;

  // Start request, stage 0
  typedef struct packed {
    domain_t               domain;
    lc_sf_op_e             op;
    lc_sf_src_e            source;
    line_offset_t          line;
    htn_t                  htn;
    logic [AxiIdWidth-1:0] id;
    // A local write-back waits while a peer write-back of its line is held
    logic                  after_peer;
  } lc_sf_req_t;

  // Start result, stage 0, same cycle
  typedef struct packed {
    logic started;
    logic busy;
    logic full;
    htn_t htn;
  } lc_sf_start_t;

  // Label result, stage 3
  typedef struct packed {
    logic allow;
    logic write_allow;
  } lc_sf_label_t;

  // Cancel, stage 1
  typedef struct packed {
    domain_t               domain;
    lc_sf_op_e             op;
    lc_sf_src_e            source;
    line_offset_t          line;
    logic [AxiIdWidth-1:0] id;
  } lc_sf_cancel_t;

  // Actions, stage 3
  typedef struct packed {
    domain_t               domain;
    lc_sf_op_e             op;
    lc_sf_src_e            source;
    line_offset_t          line;
    htn_t                  htn;
    logic [AxiIdWidth-1:0] id;
    logic                  denied;
    logic                  recovery;
    logic                  untracked;
    lc_sf_state_e          filter_old;
    logic                  filter_write;
    lc_sf_state_e          filter_new;
    lc_sf_snoop_e          snoop_local;
    lc_sf_snoop_e          snoop_peer;
    logic                  mem_data;
    logic                  mem_write;
    lc_sf_grant_e          grant;
    logic                  victim;
    line_offset_t          victim_line;
    htn_t                  victim_htn;
    lc_sf_snoop_e          victim_snoop;
  } lc_sf_act_t;

  // Table events
  typedef struct packed {
    domain_t      domain;
    htn_t         htn;
    lc_sf_event_e kind;
    logic         dirty;
    logic         miss;
    // The entry took data from the peer and now waits for its confirmation
    logic         confirm;
  } lc_sf_event_t;

  // Holds
  typedef struct packed {
    hold_slot_t   slot;
    domain_t      domain;
    line_offset_t line;
  } lc_sf_hold_t;

  // Line lookup
  typedef struct packed {
    logic       entry_hit;
    htn_t       htn;
    logic       hold_hit;
    hold_slot_t hold_slot;
  } lc_sf_query_t;

  // Home transaction table entry
  typedef struct packed {
    logic         valid;
    line_offset_t line;
    lc_sf_kind_e  kind;
    lc_sf_op_e    op;
    lc_sf_src_e   source;
    logic         recovery;
    logic         denied;
    logic         writable;
    logic         snoop_shared;
    logic         answer_buffer;
    logic         in_pipe;
    logic         local_snoop;
    logic         peer_snoop;
    logic         write_needed;
    logic         write_busy;
    logic         rsp_pending;
    logic         back_inv_wait;
    logic         back_inv_next;
    logic         back_inv_probe;
    logic         confirm;
  } lc_sf_entry_t;

  // Fields of all tables that are read at a variable entry, one vector each,
  // indexed by {domain, htn}
  localparam int unsigned SfTableEntries = MaxDomains * SfEntries;

  typedef struct packed {
    line_offset_t [SfTableEntries-1:0] line;
    lc_sf_kind_e [SfTableEntries-1:0]  kind;
    logic [SfTableEntries-1:0]         denied;
    logic [SfTableEntries-1:0]         writable;
    logic [SfTableEntries-1:0]         snoop_shared;
    logic [SfTableEntries-1:0]         answer_buffer;
    logic [SfTableEntries-1:0]         in_pipe;
  } lc_sf_fields_t;

  // Back-invalidation of a victim that waited for its own line's peer read
  typedef struct packed {
    htn_t         htn;
    line_offset_t line;
    logic         probe;
  } lc_sf_back_inv_t;

  // Decision of stage 1, before the label result
  typedef struct packed {
    logic         filter_read;
    logic         filter_write;
    lc_sf_state_e filter_new;
    logic         new_way;
    logic         checked;
    logic         untracked;
    lc_sf_snoop_e snoop_local;
    lc_sf_snoop_e snoop_peer;
    logic         mem_data;
    logic         mem_write;
    lc_sf_grant_e grant_writable;
    lc_sf_grant_e grant_read_only;
  } lc_sf_decision_t;

  // Table update of stage 3
  typedef struct packed {
    domain_t domain;
    htn_t    htn;
    logic    denied;
    logic    writable;
    logic    local_snoop;
    logic    peer_snoop;
    logic    snoop_shared;
    logic    answer_buffer;
    logic    write_busy;
    logic    rsp_pending;
    logic    victim;
    logic    victim_behind;
    htn_t    victim_htn;
  } lc_sf_finish_t;

  // Operation in the home pipeline, carried by every stage
  typedef struct packed {
    logic                  valid;
    logic                  sweep;
    logic                  init;
    logic                  drain;
    logic                  kill;
    domain_t               domain;
    lc_sf_op_e             op;
    lc_sf_src_e            source;
    line_offset_t          line;
    htn_t                  htn;
    logic [AxiIdWidth-1:0] id;
    logic                  recovery;
  } lc_sf_operation_t;

  // Turn cycles of the home turn
  localparam int unsigned SfReadCycle = 0;
  localparam int unsigned SfWriteCycle = 1;
  localparam int unsigned SfNoMemoryCycle = 2;
  localparam int unsigned SfConfigCycle = 3;

  function automatic logic sf_is_read(input lc_sf_op_e op);
    return op inside {LC_SF_OP_READ_SHARED, LC_SF_OP_READ_UNIQUE, LC_SF_OP_CLEAN_UNIQUE};
  endfunction

  function automatic logic sf_reads_filter(input lc_sf_op_e op, input lc_sf_src_e source);
    return sf_is_read(op) || op inside {LC_SF_OP_EVICT, LC_SF_OP_RECALL} ||
        (op == LC_SF_OP_WRITE_BACK && source == LC_SF_SRC_PEER);
  endfunction

  function automatic lc_sf_kind_e sf_kind_of(input lc_sf_op_e op, input lc_sf_src_e source);
    if (sf_is_read(op)) begin
      return (source == LC_SF_SRC_PEER) ? LC_SF_KIND_PEER_READ : LC_SF_KIND_LOCAL_READ;
    end
    unique case (op)
      LC_SF_OP_EVICT: return LC_SF_KIND_EVICT;
      LC_SF_OP_RECALL: return LC_SF_KIND_RECALL;
      default: return LC_SF_KIND_WRITE_BACK;
    endcase
  endfunction

  function automatic logic [TurnCycleWidth-1:0] sf_turn_cycle_of(input lc_sf_op_e op);
    if (sf_is_read(op)) return TurnCycleWidth'(SfReadCycle);
    if (op inside {LC_SF_OP_EVICT, LC_SF_OP_RECALL}) return TurnCycleWidth'(SfNoMemoryCycle);
    return TurnCycleWidth'(SfWriteCycle);
  endfunction

  // Region recall walk of the filter, asked for by lc_home_recall. While a
  // found line waits for its start the walk reads no further set.
  typedef struct packed {
    logic                 valid;
    domain_t              domain;
    logic [PageWidth-1:0] base_page;
    logic [PageWidth-1:0] limit_page;
    logic                 line_waits;
  } lc_sf_region_walk_t;

  typedef struct packed {
    logic         found;
    line_offset_t line;
    logic         walked;
  } lc_sf_region_find_t;

endpackage
