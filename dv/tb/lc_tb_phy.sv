// PHY model between the two dies, with a link monitor and bit error injection

module lc_tb_phy
  import lc_tb_pkg::*;
#(
    parameter int Sys = 0
) (
    input logic clk_i,
    input logic [1:0] rst_ni,

    input  logic [1:0][127:0] tx_i,
    output logic [1:0][127:0] rx_o,
    output logic [1:0]        ready_o,
    input  logic [1:0]        deskew_req_i,
    output logic [1:0]        deskew_done_o
);

  // Slot kinds and the opcode of an empty packet place
  localparam bit [1:0] SlotNull = 2'd0;
  localparam bit [1:0] SlotHeader = 2'd1;
  localparam bit [1:0] SlotData = 2'd2;
  localparam bit [1:0] SlotTrain = 2'd3;
  localparam bit [4:0] OpNone = 5'd0;

  localparam int PipeDepth = 32;
  localparam int DeskewCycles = 8;
  // Cycles after a schedule change in which a slot may still carry the old owner
  localparam int ScheduleSettle = 20;

  // Direction dir carries die dir's transmit beats to die 1 - dir
  bit [127:0] pipe[2][PipeDepth];
  bit [127:0] slot_beats[2][5];
  int position[2];
  bit locked[2];
  bit up[2];
  int armed_beat[2];
  lc_tb_err_cmd armed_cmd[2];
  int deskew_count[2];
  string bad_slot[2];
  int good_after[2];
  int reported;
  // Training log entry that waits for its beat 1
  int train_entry[2];

  function automatic lc_tb_env env();
    if (envs[Sys] == null) envs[Sys] = new(Sys);
    return envs[Sys];
  endfunction

  function automatic void complain(string msg);
    if (reported < 10) tb_error($sformatf("sys%0d link: %s", Sys, msg));
    reported++;
  endfunction

  initial begin
    reported = 0;
    for (int dir = 0; dir < 2; dir++) begin
      locked[dir] = 1'b0;
      up[dir] = 1'b0;
      position[dir] = 0;
      armed_beat[dir] = -1;
      armed_cmd[dir] = null;
      train_entry[dir] = -1;
      for (int i = 0; i < PipeDepth; i++) pipe[dir][i] = '0;
    end
  end

  function automatic void log_beat1(int index, bit [127:0] beat);
    lc_tb_env e;
    e = env();
    e.train_log[index].beat1 = beat;
  endfunction

  // Opcode sets
  function automatic bit sem_opcode(bit [4:0] opcode);
    return opcode inside {OpSemOp, OpSemRsp, OpSemNotify};
  endfunction

  function automatic bit plain_request_opcode(bit [4:0] opcode);
    return opcode inside {OpRd, OpWr};
  endfunction

  // Slot counts by owner, kind and riding packet
  function automatic void tally(int dir, int owner, bit [127:0] beats[5]);
    bit [1:0] kind;
    bit [4:0] opcode;
    int packets;
    int snoops;
    lc_tb_env e;
    e = env();
    kind = beats[0][95:94];
    case (kind)
      SlotNull: e.slot_tally[dir][owner][TallyNull]++;
      SlotData: begin
        opcode = beats[0][41:37];
        if (opcode == OpNone) e.slot_tally[dir][owner][TallyDataAlone]++;
        else e.slot_tally[dir][owner][TallyDataRider]++;
        if (opcode == OpSnpInv) e.slot_tally[dir][owner][TallySnoopRider]++;
      end
      SlotHeader: begin
        packets = 0;
        snoops = 0;
        for (int i = 0; i < 5; i++) begin
          if (beats[i][83:79] != OpNone) packets++;
          if (beats[i][83:79] == OpSnpInv) snoops++;
        end
        e.slot_tally[dir][owner][TallyHeader]++;
        e.slot_tally[dir][owner][TallyHeaderPackets] += packets;
        e.slot_tally[dir][owner][TallySnoopHeader] += snoops;
        if (snoops > 0) e.slot_tally[dir][owner][TallyHeaderSnoop]++;
        if (packets == 1) e.slot_tally[dir][owner][TallyHeaderSingle]++;
        if (beats[0][83:79] == OpSnpInv && e.last_kind[dir][owner] == SlotData)
          e.slot_tally[dir][owner][TallyAloneThenSnoop]++;
      end
      default: ;
    endcase
    e.last_kind[dir][owner] = kind == SlotData && beats[0][41:37] != OpNone ? SlotTrain : kind;
  endfunction

  // Decode and check one complete non-training slot
  function automatic void check_slot(int dir, int slot, bit [127:0] beats[5]);
    bit [1:0] kind;
    bit [83:0] packet;
    bit [4:0] opcode;
    bit [6:0] tracker;
    int packets;
    bit seen_none;
    lc_tb_wire_t record;
    lc_tb_die_cfg cfg;
    cfg = env().model.cfg[dir];
    kind = beats[0][95:94];
    tally(dir, int'(cfg.slot_owner[slot]), beats);
    if (kind == SlotNull) return;
    // A data slot's beat 0 holds the short forms of its data packet and of the riding packet
    packets = kind == SlotHeader ? 5 : 2;
    seen_none = 1'b0;
    for (int i = 0; i < packets; i++) begin
      packet = beats[i][83:0];
      if (kind == SlotData) packet = i == 0 ? {beats[0][83:42], 42'd0} : {beats[0][41:0], 42'd0};
      opcode = packet[83:79];
      tracker = packet[78:72];
      if (opcode == OpNone) begin
        seen_none = 1'b1;
        if (kind == SlotData && i == 0)
          complain($sformatf("die%0d slot %0d: data slot without a packet", dir, slot));
        if (kind == SlotData && i == 1 && beats[0][41:0] != '0)
          complain($sformatf("die%0d slot %0d: empty riding packet not zero", dir, slot));
        continue;
      end
      if (kind == SlotData && i == 1 && (!header_opcode(opcode) || opcode == OpSemNotify ||
                                     opcode == OpWmask))
        complain($sformatf("die%0d slot %0d: opcode %0d riding in a data slot", dir, slot, opcode));
      if (seen_none) complain($sformatf("die%0d slot %0d: header packets not packed from beat 0", dir, slot));
      if (kind == SlotHeader && !header_opcode(opcode))
        complain($sformatf("die%0d slot %0d: opcode %0d in a header slot", dir, slot, opcode));
      if (kind == SlotData && i == 0 && !data_opcode(opcode))
        complain($sformatf("die%0d slot %0d: opcode %0d in a data slot", dir, slot, opcode));
      if (opcode == OpSemNotify) begin
        if (tracker != '0)
          complain($sformatf("die%0d slot %0d: SEM_NOTIFY with tracker %0d", dir, slot, tracker));
        if (packet[39:0] != '0)
          complain($sformatf("die%0d slot %0d: SEM_NOTIFY with body bits 39:0 set", dir, slot));
      end else if (!untracked_opcode(opcode) &&
                   cfg.group_owner[tracker[6:3]] != cfg.slot_owner[slot]) begin
        complain($sformatf("die%0d slot %0d of domain %0d carries tracker %0d of domain %0d", dir,
                           slot, cfg.slot_owner[slot], tracker, cfg.group_owner[tracker[6:3]]));
      end
      if (verbose && sem_opcode(opcode))
        tb_info($sformatf("sys%0d die%0d slot %0d seq %0d: opcode %0d tracker %0d body %018h", Sys, dir,
                          slot, beats[0][93:90], opcode, tracker, packet[71:0]));
      if (env().log_wire_all ||
          (env().log_wire && (plain_request_opcode(opcode) || sem_opcode(opcode)))) begin
        record.cycle = cycle_now;
        record.dir = dir;
        record.slot = slot;
        record.seq = beats[0][93:90];
        record.opcode = opcode;
        record.tracker = tracker;
        record.line = packet[71:50];
        record.pid = packet[49:46];
        record.body = packet[71:0];
        env().wire_log.push_back(record);
      end
    end
  endfunction

  // Which nearby control field the transmitted CRC was computed over
  function automatic string crc_hint(int dir, int slot);
    bit [127:0] beat0;
    for (int field = 0; field < 64; field++) begin
      beat0 = slot_beats[dir][0];
      beat0[89:84] = 6'(field);
      if (slot_crc(beat0, slot_beats[dir][1], slot_beats[dir][2], slot_beats[dir][3],
                   slot_beats[dir][4], 4'(slot), env().model.cfg[dir].slot_owner[slot]) ==
          slot_beats[dir][0][127:96])
        return $sformatf(", CRC matches ack_seq %0d ack_valid %0d nak %0d", field[5:2], field[1],
                         field[0]);
    end
    for (int seed = 0; seed < 64; seed++) begin
      if (slot_crc(slot_beats[dir][0], slot_beats[dir][1], slot_beats[dir][2], slot_beats[dir][3],
                   slot_beats[dir][4], 4'(seed), 2'(seed >> 4)) == slot_beats[dir][0][127:96])
        return $sformatf(", CRC matches slot %0d owner %0d", seed % 16, seed / 16);
    end
    return "";
  endfunction

  // Error injection for the beat at this frame position
  function automatic bit [127:0] inject(int dir, bit [127:0] beat);
    lc_tb_env e;
    int slot;
    int beat_index;
    bit [83:0] packet;
    bit [127:0] result;
    e = env();
    result = beat;
    slot = position[dir] / 5;
    beat_index = position[dir] % 5;

    if (locked[dir] && beat_index == 0) begin
      armed_cmd[dir] = null;
      armed_beat[dir] = -1;
      foreach (e.err_q[i]) begin
        lc_tb_err_cmd cmd;
        cmd = e.err_q[i];
        if (cmd.done || cmd.dir != dir || cmd.at_cycle >= 0 || cycle_now < cmd.not_before)
          continue;
        if (cmd.slot >= 0 && cmd.slot != slot) continue;
        if (cmd.slot < 0 && int'(env().model.cfg[dir].slot_owner[slot]) != cmd.domain) continue;
        if (cmd.nonnull && beat[95:94] == SlotNull) continue;
        if (cmd.nonnull && beat[95:94] == SlotTrain) continue;
        packet = beat[83:0];
        if (cmd.match_line && !(plain_request_opcode(packet[83:79]) && packet[71:50] == cmd.line))
          continue;
        if (cmd.match_opcode >= 0 && packet[83:79] != 5'(cmd.match_opcode)) continue;
        armed_cmd[dir] = cmd;
        armed_beat[dir] = cmd.beat;
        cmd.done = 1'b1;
        cmd.hit_cycle = cycle_now;
        cmd.hit_slot = slot;
        break;
      end
    end
    if (armed_cmd[dir] != null && beat_index == armed_beat[dir]) begin
      result[armed_cmd[dir].bit_index] = ~result[armed_cmd[dir].bit_index];
      if (verbose)
        tb_info($sformatf("sys%0d: bit error dir %0d slot %0d beat %0d bit %0d", Sys, dir, slot,
                          beat_index, armed_cmd[dir].bit_index));
      env().err_done.push_back(armed_cmd[dir]);
      armed_cmd[dir] = null;
      armed_beat[dir] = -1;
    end

    foreach (e.err_q[i]) begin
      if (!e.err_q[i].done && e.err_q[i].dir == dir && e.err_q[i].at_cycle == cycle_now) begin
        result[e.err_q[i].bit_index] = ~result[e.err_q[i].bit_index];
        e.err_q[i].done = 1'b1;
        e.err_q[i].hit_cycle = cycle_now;
        e.err_q[i].hit_slot = locked[dir] ? slot : -1;
        e.err_done.push_back(e.err_q[i]);
      end
    end
    return result;
  endfunction

  // Transmit side: frame tracking, checks and the delay line
  always @(posedge clk_i) begin
    for (int dir = 0; dir < 2; dir++) begin
      bit [127:0] beat;
      bit [31:0] crc;
      bit [1:0] kind;
      bit [1:0] owner;
      int slot;
      bit all_zero;
      beat = tx_i[dir];
      if (train_entry[dir] >= 0 && train_entry[dir] < env().train_log.size())
        log_beat1(train_entry[dir], beat);
      train_entry[dir] = -1;
      if (env().log_train && beat[95:94] == SlotTrain && beat[83:52] == TrainSync) begin
        env().train_log.push_back('{cycle_now, dir, beat, '0});
        train_entry[dir] = env().train_log.size() - 1;
      end

      if (!rst_ni[dir]) begin
        locked[dir] = 1'b0;
        up[dir] = 1'b0;
      end else begin
        if (locked[dir]) position[dir] = (position[dir] + 1) % FrameCycles;
        if (beat[95:94] == SlotTrain && beat[83:52] == TrainSync) begin
          if (!locked[dir] || position[dir] != 5 * int'(beat[51:48])) begin
            position[dir] = 5 * int'(beat[51:48]);
            locked[dir] = 1'b1;
          end
        end
      end

      if (locked[dir]) begin
        slot_beats[dir][position[dir]%5] = beat;
        if (position[dir] % 5 == 4) begin
          slot = position[dir] / 5;
          all_zero = 1'b1;
          for (int b = 0; b < 5; b++) if (slot_beats[dir][b] != '0) all_zero = 1'b0;
          kind = slot_beats[dir][0][95:94];
          owner = kind == SlotTrain ? 2'd0 : env().model.cfg[dir].slot_owner[slot];
          crc = slot_crc(slot_beats[dir][0], slot_beats[dir][1], slot_beats[dir][2],
                         slot_beats[dir][3], slot_beats[dir][4], 4'(slot), owner);
          if (all_zero) begin
            up[dir] = 1'b0;
          end else if (kind == SlotTrain) begin
            up[dir] = 1'b0;
            if (crc != slot_beats[dir][0][127:96]) locked[dir] = 1'b0;
          end else if (crc != slot_beats[dir][0][127:96]) begin
            // A slot sent as the link leaves UP may fail, and slots are
            // decided two ahead, so a bad CRC counts only when three good
            // normal slots follow it
            // The spec leaves open which schedule a slot in build uses when
            // SCHEDULE changes under a running link, so those slots are not
            // checked
            if (up[dir] && env().phy_up && bad_slot[dir] == "" &&
                cycle_now - env().model.cfg[dir].schedule_changed_at > ScheduleSettle)
              bad_slot[dir] = $sformatf("die%0d sent slot %0d with CRC %08h, expected %08h (beat 0 %032h)%s",
                                        dir, slot, slot_beats[dir][0][127:96], crc,
                                        slot_beats[dir][0], crc_hint(dir, slot));
            if (verbose)
              for (int b = 0; b < 5; b++)
                tb_info($sformatf("dir %0d slot %0d beat %0d %032h", dir, slot, b, slot_beats[dir][b]));
            up[dir] = 1'b0;
          end else begin
            if (bad_slot[dir] != "") begin
              good_after[dir]++;
              if (good_after[dir] == 3) begin
                complain(bad_slot[dir]);
                bad_slot[dir] = "";
              end
            end
            if (!up[dir]) env().tx_up_cycle[dir] = cycle_now;
            up[dir] = 1'b1;
            check_slot(dir, slot, slot_beats[dir]);
          end
          if (kind == SlotTrain || all_zero) bad_slot[dir] = "";
          if (bad_slot[dir] == "") good_after[dir] = 0;
        end
      end

      env().tx_locked[dir] = locked[dir];
      env().tx_pos[dir] = position[dir];
      env().tx_base[dir] = cycle_now - longint'(position[dir]);
      env().tx_up[dir] = up[dir];

      // A die whose own PHY is down drives nothing onto its lanes
      if (!env().phy_up || env().phy_side_down[dir]) beat = '0;
      else beat = inject(dir, beat);
      pipe[dir][cycle_now%PipeDepth] = beat;
    end

    // Die 1 sends each beat as die 0's copy of it arrives
    if (up[0] && up[1] && locked[0] && locked[1] && env().phy_up &&
        position[1] != (position[0] + FrameCycles - PhyDelay) % FrameCycles)
      complain($sformatf("frame phase: die0 at %0d, die1 at %0d, expected die1 %0d cycles behind",
                         position[0], position[1], PhyDelay));

    for (int die = 0; die < 2; die++) begin
      if (!env().phy_up || env().phy_side_down[die] || !rst_ni[die]) begin
        deskew_count[die] = 0;
        deskew_done_o[die] <= 1'b0;
      end else if (deskew_req_i[die] && deskew_count[die] < DeskewCycles) begin
        deskew_count[die]++;
        if (deskew_count[die] == DeskewCycles) deskew_done_o[die] <= 1'b1;
      end
    end
  end

  // Receive side, 16 cycles after transmit
  always @(negedge clk_i) begin
    ready_o[0] = env().phy_up && !env().phy_side_down[0];
    ready_o[1] = env().phy_up && !env().phy_side_down[1];
    if (cycle_now >= PhyDelay && env().phy_up) begin
      rx_o[1] = pipe[0][(cycle_now-PhyDelay)%PipeDepth];
      rx_o[0] = pipe[1][(cycle_now-PhyDelay)%PipeDepth];
    end else begin
      rx_o[0] = '0;
      rx_o[1] = '0;
    end
    if (env().phy_side_down[0]) rx_o[0] = '0;
    if (env().phy_side_down[1]) rx_o[1] = '0;
  end

endmodule
