// Small configuration, tables and stimulus tags of the formal harness

package lc_fv_pkg;
  import lc_pkg::*;

  // Sizes not used by lc_sched, lc_rply and lc_trk keep their defaults
  localparam lc_cfg_t FvCfg = '{
      num_domains: 2,
      slots_per_frame: 4,
      beats_per_slot: 5,
      num_trackers: 4,
      tracker_group: 2,
      replay_depth: 2,
      tx_queue_depth: 2,
      home_turns: 5,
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

  localparam int unsigned FvDomains = FvCfg.num_domains;
  localparam int unsigned FvSlots = FvCfg.slots_per_frame;
  localparam int unsigned FvBeats = FvCfg.beats_per_slot;
  localparam int unsigned FvFrame = FvSlots * FvBeats;
  localparam int unsigned FvTurns = FvCfg.home_turns;
  localparam int unsigned FvTrackers = FvCfg.num_trackers;
  localparam int unsigned FvDepth = FvCfg.replay_depth;
  localparam int unsigned FvReplayTimeout = 12;

  // Slot owners 0, 1, 0, 1 and turn owners 0, 1, 1, 0, 1
  localparam logic [FvSlots-1:0] FvSlotOwner = 4'b1010;
  localparam logic [FvTurns-1:0] FvTurnOwner = 5'b10110;

  typedef logic [FrameCycleWidth-1:0] frame_cycle_t;
  localparam int unsigned SerialWidth = 4;
  typedef logic [SerialWidth-1:0] serial_t;
  typedef logic [15:0] free_bits_t;

  // Raw choices of one domain for the lc_sched and lc_rply pair
  typedef struct packed {
    logic [1:0]      prod_valid;
    logic [1:0]      prod_op;
    logic [1:0][1:0] prod_tracker;
    free_bits_t      free;
    seq_t            ack_seq;
    logic            ack_valid;
    logic            nak;
    logic            peer_valid;
    seq_t            peer_seq;
    logic            peer_nak;
  } lc_fv_tx_raw_t;

  // Raw choices of one domain for lc_trk
  typedef struct packed {
    logic       req_valid;
    logic       req_write;
    logic [1:0] req_err;
    logic       req_remote;
    logic       req_partial;
    logic       req_last;
    logic       home_ready;
    logic       tx_ready;
    logic       home_rsp_valid;
    logic [1:0] home_rsp_pick;
    logic       home_rsp_err;
    logic       rx_valid;
    logic [1:0] rx_pick;
    logic       rx_err;
    free_bits_t free;
  } lc_fv_trk_raw_t;

  function automatic lc_tables_t lc_fv_tables();
    lc_tables_t tables;
    tables = '0;
    for (int s = 0; s < FvSlots; s++) tables.slot_owner[s] = domain_t'(FvSlotOwner[s]);
    for (int t = 0; t < FvTurns; t++) begin
      tables.home_owner[t] = domain_t'(FvTurnOwner[t]);
      tables.rsp_owner[t]  = domain_t'(FvTurnOwner[t]);
    end
    for (int g = 0; g < FvTrackers / FvCfg.tracker_group; g++) begin
      tables.group_owner[g] = domain_t'(g % FvDomains);
    end
    tables.replay_timeout   = 16'(FvReplayTimeout);
    tables.linkdown_timeout = 24'd64;
    return tables;
  endfunction

  // Time base of one frame position, as lc_lctl drives it with run high
  function automatic lc_time_t lc_fv_time(input frame_cycle_t frame_cycle,
                                          input logic [EpochWidth-1:0] epoch);
    lc_time_t now;
    now = '0;
    now.run = 1'b1;
    now.frame_cycle = frame_cycle;
    now.epoch = epoch;
    for (int c = 0; c < FvFrame; c++) begin
      if (frame_cycle == frame_cycle_t'(c)) begin
        now.slot = SlotIndexWidth'(c / FvBeats);
        now.beat = BeatIndexWidth'(c % FvBeats);
        now.turn = TurnIndexWidth'(c / 4);
        now.turn_cycle = TurnCycleWidth'(c % 4);
      end
    end
    return now;
  endfunction

  function automatic domain_t lc_fv_tracker_owner(input tracker_t tracker);
    return domain_t'((32'(tracker) / FvCfg.tracker_group) % FvDomains);
  endfunction

  // Tagged line: chunk k carries the serial, k and the producer, so a
  // swapped, shifted or foreign beat never matches
  function automatic line_data_t lc_fv_line(input logic source, input serial_t serial);
    line_data_t line;
    line = '0;
    for (int k = 0; k < LineBeats; k++) begin
      line[k*DataWidth+:SerialWidth] = serial;
      line[k*DataWidth+SerialWidth+:2] = 2'(k);
      line[k*DataWidth+SerialWidth+2] = source;
      line[k*DataWidth+DataWidth-SerialWidth+:SerialWidth] = ~serial;
    end
    return line;
  endfunction

  // Line of free choices, in the lowest and highest bits of every beat
  function automatic line_data_t lc_fv_free_line(input free_bits_t free);
    line_data_t line;
    line = '0;
    for (int k = 0; k < LineBeats; k++) begin
      line[k*DataWidth+:8] = free[7:0];
      line[k*DataWidth+DataWidth-8+:8] = free[15:8];
    end
    return line;
  endfunction

  // Tagged transmit packet: the body repeats producer, serial, opcode and tracker
  function automatic lc_pkt_t lc_fv_pkt(input logic source, input serial_t serial,
                                        input lc_opcode_e opcode, input tracker_t tracker);
    lc_pkt_t pkt;
    pkt = '0;
    pkt.opcode = opcode;
    pkt.tracker = tracker;
    pkt.body[71] = source;
    pkt.body[70-:SerialWidth] = serial;
    pkt.body[62:58] = opcode;
    pkt.body[57:51] = tracker;
    return pkt;
  endfunction

  function automatic logic lc_fv_pkt_ok(input lc_pkt_t pkt);
    return pkt.body[70-SerialWidth:63] == '0 && pkt.body[62:58] == pkt.opcode &&
        pkt.body[57:51] == pkt.tracker && pkt.body[50:0] == '0;
  endfunction

  function automatic logic lc_fv_has_data(input lc_opcode_e opcode);
    return opcode == LC_OP_WR || opcode == LC_OP_RD_RSP;
  endfunction

  function automatic logic lc_fv_is_header(input lc_opcode_e opcode);
    return opcode == LC_OP_RD || opcode == LC_OP_WMASK || opcode == LC_OP_WR_RSP;
  endfunction

  // Severity order of the burst response: DECERR over SLVERR over OKAY
  function automatic lc_resp_e lc_fv_worst(input lc_resp_e a, input lc_resp_e b);
    if (a == LC_RESP_DECERR || b == LC_RESP_DECERR) return LC_RESP_DECERR;
    if (a == LC_RESP_SLVERR || b == LC_RESP_SLVERR) return LC_RESP_SLVERR;
    return LC_RESP_OKAY;
  endfunction

endpackage
