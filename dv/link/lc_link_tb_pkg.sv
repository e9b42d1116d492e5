// Classes of the link testbench: stimulus streams, reference queues and wire monitors

package lc_link_tb_pkg;
  import lc_pkg::*;

  // First failure of the run, reported by the top
  string failure = "";
  int unsigned failures = 0;

  function automatic void fail(string reason);
    if (failures == 0) failure = reason;
    failures++;
  endfunction

  // Stream number of a packet, carried in body bits 71:48 so that it survives
  // the short form
  localparam int unsigned IdLow = 48;
  localparam int unsigned IdWidth = 24;

  function automatic int unsigned packet_id(lc_pkt_t pkt);
    return int'(pkt.body[IdLow+:IdWidth]);
  endfunction

  function automatic bit is_data_opcode(lc_opcode_e op);
    return op == LC_OP_WR || op == LC_OP_RD_RSP;
  endfunction

  function automatic bit is_header_opcode(lc_opcode_e op);
    return op == LC_OP_RD || op == LC_OP_WMASK || op == LC_OP_WR_RSP;
  endfunction

  // Packets of a header or data slot in delivery order, from the link format
  function automatic void slot_packets(lc_slot_kind_e kind, bit [4:0][127:0] beats,
                                       output lc_pkt_t pkts[5]);
    foreach (pkts[i]) pkts[i] = '0;
    if (kind == LC_SLOT_HEADER) begin
      for (int b = 0; b < 5; b++) pkts[b] = lc_pkt_t'(beats[b][83:0]);
    end else if (kind == LC_SLOT_DATA) begin
      pkts[0] = lc_pkt_t'({beats[0][83:42], 42'd0});
      pkts[1] = lc_pkt_t'({beats[0][41:0], 42'd0});
    end
  endfunction

  // Slot CRC from the link format, independent of the CRC functions in lc_pkg
  function automatic bit [31:0] slot_crc(bit [4:0][127:0] beats, int unsigned slot,
                                         int unsigned owner, bit train);
    bit [31:0] crc;
    bit [127:0] beat;
    bit feedback;
    crc = 32'hFFFF_FFFF ^ {26'd0, train ? 2'd0 : 2'(owner), 4'(slot)};
    for (int b = 0; b < 5; b++) begin
      beat = beats[b];
      if (b == 0) beat[127:96] = '0;
      for (int i = 127; i >= 0; i--) begin
        feedback = crc[31] ^ beat[i];
        crc = {crc[30:0], 1'b0};
        if (feedback) crc = crc ^ 32'h04C1_1DB7;
      end
    end
    return crc;
  endfunction

  // Corrupted slot, logged by the PHY model
  typedef struct {
    longint unsigned cycle;
    int unsigned     dir;
    int unsigned     slot;
    int unsigned     owner;
    bit [11:0]       ctrl;
    bit [127:0]      beat0;
    bit              up;
  } lc_link_tb_hit_t;

  // Slot seen on the wire at the sender
  typedef struct {
    bit              checked;
    longint unsigned cycle;
    int unsigned     slot;
    int unsigned     owner;
    lc_slot_kind_e   kind;
    int unsigned     seq;
    int unsigned     ack_seq;
    bit              ack_valid;
    bit              nak;
    bit              up;
    bit              corrupt;
    bit              fresh;
  } lc_link_tb_slot_t;

  class lc_link_tb_rng;
    bit [31:0] state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 32'h1234_5678;
      repeat (8) void'(next());
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      return next() % limit;
    endfunction
  endclass

  // Stimulus of one domain of one die, both producers
  class lc_link_tb_stream;
    int unsigned die;
    int unsigned domain;
    lc_link_tb_rng rng;

    // Chance out of 256 that a producer creates an item in a rotation cycle
    int unsigned rate[2];

    // Chance out of 256 that an item carries data, and that a write is partial
    int unsigned data_share[2];
    int unsigned partial_share;

    // Items created at the next rotation cycles whatever the rate
    int unsigned forced[2];

    int unsigned next_id;
    bit wr_due;
    lc_tx_pkt_t wr_item;

    // Items created and not yet accepted, per producer
    lc_tx_pkt_t backlog[2][$];

    function new(int unsigned die, int unsigned domain, int unsigned seed);
      this.die = die;
      this.domain = domain;
      rng = new(seed);
      rate = '{0, 0};
      forced = '{0, 0};
      data_share = '{96, 128};
      partial_share = 96;
      next_id = 0;
      wr_due = 1'b0;
    endfunction

    function void set_rate(int unsigned request_rate, int unsigned response_rate);
      rate[0] = request_rate;
      rate[1] = response_rate;
    endfunction

    function bit want(int unsigned producer);
      if (forced[producer] != 0) begin
        forced[producer]--;
        return 1'b1;
      end
      return rng.below(256) < rate[producer];
    endfunction

    function bit [511:0] line_data(int unsigned id);
      bit [511:0] line;
      for (int w = 0; w < 16; w++) line[32*w+:32] = rng.next();
      line[31:0] = {die[3:0], domain[3:0], id[23:0]};
      return line;
    endfunction

    function lc_tx_pkt_t base(lc_opcode_e opcode);
      lc_tx_pkt_t item;
      item = '0;
      item.domain = domain_t'(domain);
      item.pkt.opcode = opcode;
      item.pkt.tracker = tracker_t'(rng.below(128));
      item.pkt.body[47:42] = 6'(rng.next());
      item.pkt.body[IdLow+:IdWidth] = next_id[IdWidth-1:0];
      next_id++;
      return item;
    endfunction

    // Producer 0 sends requests, producer 1 responses
    function lc_tx_pkt_t make(int unsigned producer);
      lc_tx_pkt_t item;
      bit data;
      if (producer == 0 && wr_due) begin
        wr_due = 1'b0;
        return wr_item;
      end
      data = rng.below(256) < data_share[producer];
      if (producer == 1) begin
        item = base(data ? LC_OP_RD_RSP : LC_OP_WR_RSP);
        if (data) begin
          item.has_data = 1'b1;
          item.data = line_data(packet_id(item.pkt));
        end
        return item;
      end
      if (!data) return base(LC_OP_RD);
      if (rng.below(256) < partial_share) begin
        item = base(LC_OP_WMASK);
        item.pkt.body[41:0] = {rng.next(), 10'(rng.next())};
        wr_item = base(LC_OP_WR);
        wr_item.pkt.tracker = item.pkt.tracker;
        wr_item.has_data = 1'b1;
        wr_item.data = line_data(packet_id(wr_item.pkt));
        wr_due = 1'b1;
        return item;
      end
      item = base(LC_OP_WR);
      item.has_data = 1'b1;
      item.data = line_data(packet_id(item.pkt));
      return item;
    endfunction
  endclass

  typedef struct {
    lc_tx_pkt_t      item;
    longint unsigned cycle;
  } lc_link_tb_entry_t;

  // Reference of one domain's stream from one die: what its producers handed over
  class lc_link_tb_board;
    lc_link_tb_entry_t queue[$];
    int unsigned delivered;
    int unsigned dropped;
    longint unsigned delivered_at[int unsigned];

    function new();
      delivered = 0;
      dropped   = 0;
    endfunction

    function void push(lc_tx_pkt_t item, longint unsigned cycle);
      lc_link_tb_entry_t entry;
      entry.item  = item;
      entry.cycle = cycle;
      queue.push_back(entry);
    endfunction

    // A new session at the sender drops everything it had accepted
    function void cut();
      dropped += queue.size();
      queue.delete();
    endfunction

    function bit same_packet(lc_link_tb_entry_t entry, lc_rx_pkt_t rx);
      if (entry.item.pkt != rx.pkt) return 1'b0;
      if (entry.item.has_data && entry.item.data != rx.data) return 1'b0;
      return 1'b1;
    endfunction

    // Producers of one domain accepted in the same cycle may enter the queue in either order
    function string deliver(lc_rx_pkt_t rx, longint unsigned cycle);
      int unsigned index;
      if (queue.size() == 0)
        return $sformatf("unexpected packet opcode %0d id %0d", rx.pkt.opcode, packet_id(rx.pkt));
      index = 0;
      if (!same_packet(queue[0], rx)) begin
        string note;
        note = "";
        if (queue[0].item.pkt.opcode == rx.pkt.opcode && packet_id(
                queue[0].item.pkt
            ) == packet_id(
                rx.pkt
            ))
          note = " (contents differ)";
        if (queue.size() > 1 && queue[1].cycle == queue[0].cycle && same_packet(queue[1], rx))
          index = 1;
        else
          return $sformatf(
              "expected opcode %0d id %0d, got opcode %0d id %0d%s",
              queue[0].item.pkt.opcode,
              packet_id(
                  queue[0].item.pkt
              ),
              rx.pkt.opcode,
              packet_id(
                  rx.pkt
              ),
              note
          );
      end
      queue.delete(index);
      delivered_at[packet_id(rx.pkt)] = cycle;
      delivered++;
      return "";
    endfunction
  endclass

  // CRC-32 of the must-match tables as their registers read: SCHEDULE, the
  // partitions, then base, limit and attributes of each region
  function automatic bit [31:0] table_sum(lc_tables_t tables);
    bit [31:0] words[$];
    bit [31:0] crc;
    words.push_back(tables.slot_owner);
    for (int p = 0; p < MaxPartitions; p++)
      words.push_back({tables.partition[p].valid, 21'd0, tables.partition[p].domain,
                       tables.partition[p].label_index});
    for (int r = 0; r < MaxRegions; r++) begin
      words.push_back({16'd0, tables.region[r].base_page});
      words.push_back({16'd0, tables.region[r].limit_page});
      words.push_back({tables.region[r].valid, 22'd0, tables.region[r].home_die,
                       tables.region[r].domain_mask, 2'd0, 2'(tables.region[r].cls)});
    end
    crc = '1;
    foreach (words[k])
      for (int i = 31; i >= 0; i--) crc = {crc[30:0], 1'b0} ^ ((crc[31] ^ words[k][i]) ? 32'h04C1_1DB7 : 32'h0);
    return crc;
  endfunction

  // Monitor of one die's transmit beats, checked against the link format
  class lc_link_tb_wire;
    int unsigned die;
    int unsigned delay;
    string error;

    // Slot being collected
    bit [4:0][127:0] beats;
    int unsigned next_beat;
    bit clean;
    bit all_up;
    bit all_train;
    bit seen_normal;
    bit epoch_known;
    bit [31:0] last_epoch;
    int unsigned epoch_settle;
    int unsigned train_run;
    longint unsigned start_cycle;
    lc_time_t start_time;

    // Table checksum of the control word, and the cycle it or the epoch
    // last changed
    bit [31:0] sum;
    longint unsigned sum_cycle;
    int unsigned ctl_checked;

    // Transmit window per domain, counted since the last session start, the contents of the
    // slots in it and the slot a rewind resends next
    int unsigned sent[MaxDomains];
    int unsigned acked[MaxDomains];
    bit [597:0] content[MaxDomains][16];
    int unsigned replay_next[MaxDomains];
    bit [3:0] pending_ack_seq[$];
    int unsigned pending_ack_domain[$];
    longint unsigned pending_ack_cycle[$];

    // Statistics
    int unsigned fresh[MaxDomains];
    int unsigned resends[MaxDomains];
    int unsigned wraps[MaxDomains];
    int unsigned nulls_full[MaxDomains];
    int unsigned riders[MaxDomains];
    int unsigned train_slots;
    int unsigned late_train;
    int unsigned stale_train;
    int unsigned checked_slots;
    int unsigned first_slot[int unsigned];
    longint unsigned first_cycle[int unsigned];
    longint unsigned due[int unsigned][$];

    function new(int unsigned die, int unsigned delay);
      this.die = die;
      this.delay = delay;
      error = "";
      next_beat = 0;
      train_slots = 0;
      late_train = 0;
      stale_train = 0;
      epoch_known = 1'b0;
      epoch_settle = 0;
      train_run = 0;
      seen_normal = 1'b0;
      checked_slots = 0;
      sum = '0;
      sum_cycle = 0;
      ctl_checked = 0;
      for (int d = 0; d < MaxDomains; d++) begin
        sent[d] = 0;
        acked[d] = 0;
        replay_next[d] = 0;
        fresh[d] = 0;
        resends[d] = 0;
        wraps[d] = 0;
        nulls_full[d] = 0;
        riders[d] = 0;
      end
    endfunction

    function void flag(string text);
      if (error == "") error = $sformatf("die %0d transmit: %s", die, text);
    endfunction

    // Key of a packet in the maps below
    function int unsigned key(int unsigned domain, int unsigned id);
      return (domain << IdWidth) | id;
    endfunction

    // New session: sequence numbers restart from 0 in both directions. Acks that could have
    // reached the receiver before the cut belong to the old session.
    function void cut(longint unsigned cycle);
      for (int d = 0; d < MaxDomains; d++) begin
        sent[d] = 0;
        acked[d] = 0;
        replay_next[d] = 0;
      end
      while (pending_ack_cycle.size() != 0 && pending_ack_cycle[0] <= cycle) begin
        void'(pending_ack_cycle.pop_front());
        void'(pending_ack_seq.pop_front());
        void'(pending_ack_domain.pop_front());
      end
    endfunction

    // An ack of the peer, believed by this die's receiver no earlier than the given cycle
    function void ack_seen(int unsigned domain, int unsigned ack_seq, longint unsigned cycle);
      pending_ack_domain.push_back(domain);
      pending_ack_seq.push_back(4'(ack_seq));
      pending_ack_cycle.push_back(cycle);
    endfunction

    function void apply_acks(longint unsigned cycle);
      while (pending_ack_cycle.size() != 0 && pending_ack_cycle[0] <= cycle) begin
        int unsigned d;
        int unsigned candidate;
        bit found;
        d = pending_ack_domain.pop_front();
        candidate = pending_ack_seq.pop_front() + 1;
        void'(pending_ack_cycle.pop_front());
        found = 1'b0;
        for (int unsigned a = acked[d]; a <= sent[d]; a++) begin
          if (a % 16 == candidate % 16) begin
            acked[d] = a;
            found = 1'b1;
            break;
          end
        end
        if (!found)
          flag($sformatf(
               "domain %0d ack_seq %0d outside the window (acked %0d, sent %0d)",
               d,
               candidate - 1,
               acked[d],
               sent[d]
               ));
      end
    endfunction

    // A training slot is built two slots ahead, so its schedule is not
    // checked in the three slots after the tables changed
    function void check_train(int unsigned slot, lc_time_t t, lc_tables_t tables, bit die_id,
                              bit tables_new);
      bit [595:0] payload;
      lc_train_t train;
      payload = {beats[0][83:0], beats[1], beats[2], beats[3], beats[4]};
      train   = lc_train_t'(payload[595-:$bits(lc_train_t)]);
      if (beats[0][93:84] != '0) flag($sformatf("training slot %0d with seq or ack fields", slot));
      if (train.sync != TrainSync)
        flag($sformatf("training slot %0d sync word %h", slot, train.sync));
      if (int'(train.slot) != slot)
        flag($sformatf("training slot %0d carries slot index %0d", slot, train.slot));
      if (train.die_id != die_id)
        flag($sformatf("training slot %0d carries die %0d", slot, train.die_id));
      if (!tables_new && train.schedule != tables.slot_owner)
        flag($sformatf(
             "training slot %0d schedule %h, active %h", slot, train.schedule, tables.slot_owner));
      if (epoch_settle == 0 && train.epoch != t.epoch)
        flag($sformatf("training slot %0d epoch %0d, sender epoch %0d", slot, train.epoch, t.epoch
             ));
      if (payload[595-$bits(lc_train_t):0] != '0)
        flag($sformatf("training slot %0d payload tail not zero", slot));
    endfunction

    // The link testbench never arms a switch and leaves HOME_CTRL.enable low,
    // so the word is zero but for the active checksum in bits 127:96, which
    // is checked once the tables have been stable for three periods
    function void check_normal(ref lc_link_tb_slot_t s, input lc_time_t t);
      int unsigned d;
      int unsigned index;
      bit [127:0] word;
      d = s.owner;
      word = {sum, 96'd0};
      index = 16 * (t.epoch % 8) + s.slot;
      if (s.up && t.epoch % 8 < 6 && !s.ack_valid)
        flag($sformatf("slot %0d of domain %0d without ack_valid", s.slot, d));
      if (s.up && s.cycle > sum_cycle + 3 * 8 * FrameCycles) begin
        ctl_checked++;
        if (s.ack_valid != !word[index])
          flag($sformatf("slot %0d of epoch %0d: control bit %0d, expected %0d for table sum %h",
                         s.slot, t.epoch, s.ack_valid, !word[index], sum));
      end
      case (s.kind)
        LC_SLOT_NULL: begin
          if (s.seq != 0) flag($sformatf("null slot %0d with seq %0d", s.slot, s.seq));
          if (beats[0][83:0] != '0 || beats[1] != '0 || beats[2] != '0 || beats[3] != '0 ||
              beats[4] != '0)
            flag($sformatf("null slot %0d carries data", s.slot));
          if (sent[d] - acked[d] >= 8) nulls_full[d]++;
        end
        LC_SLOT_HEADER: begin
          bit ended;
          ended = 1'b0;
          for (int b = 0; b < 5; b++) begin
            lc_pkt_t pkt;
            pkt = lc_pkt_t'(beats[b][83:0]);
            if (b != 0 && beats[b][127:84] != '0)
              flag($sformatf("header slot %0d beat %0d upper bits set", s.slot, b));
            if (pkt.opcode == LC_OP_NONE) begin
              if (pkt != '0)
                flag($sformatf("header slot %0d empty packet %0d not zero", s.slot, b));
              if (b == 0) flag($sformatf("header slot %0d without packets", s.slot));
              ended = 1'b1;
            end else begin
              if (ended) flag($sformatf("header slot %0d packet %0d after a gap", s.slot, b));
              if (!is_header_opcode(pkt.opcode))
                flag($sformatf("header slot %0d carries opcode %0d", s.slot, pkt.opcode));
            end
          end
        end
        LC_SLOT_DATA: begin
          lc_pkt_t pkts[5];
          slot_packets(s.kind, beats, pkts);
          if (!is_data_opcode(pkts[0].opcode))
            flag($sformatf("data slot %0d carries opcode %0d", s.slot, pkts[0].opcode));
          if (pkts[1].opcode == LC_OP_NONE) begin
            if (pkts[1] != '0) flag($sformatf("data slot %0d empty rider not zero", s.slot));
          end else begin
            riders[d]++;
            if (!is_header_opcode(pkts[1].opcode) || pkts[1].opcode == LC_OP_WMASK)
              flag($sformatf("data slot %0d rider has opcode %0d", s.slot, pkts[1].opcode));
          end
        end
        default: ;
      endcase
      if (s.kind == LC_SLOT_HEADER || s.kind == LC_SLOT_DATA) begin
        lc_pkt_t pkts[5];
        slot_packets(s.kind, beats, pkts);
        for (int b = 0; b < 5; b++) begin
          if (pkts[b].opcode != LC_OP_NONE)
            due[key(d, packet_id(pkts[b]))].push_back(s.cycle + delay + 6 + b);
        end
        if (s.seq == sent[d] % 16) begin
          if (sent[d] - acked[d] >= 8)
            flag($sformatf(
                 "domain %0d fresh seq %0d with %0d slots unacknowledged",
                 d,
                 s.seq,
                 sent[d] - acked[d]
                 ));
          if (replay_next[d] < sent[d] && acked[d] < sent[d] && replay_next[d] >= acked[d])
            flag($sformatf(
                 "domain %0d fresh seq %0d before the rewind resent seq %0d",
                 d,
                 s.seq,
                 replay_next[d] % 16
                 ));
          s.fresh = 1'b1;
          fresh[d]++;
          if (s.seq == 15) wraps[d]++;
          content[d][s.seq] = slot_content();
          sent[d]++;
          replay_next[d] = sent[d];
          for (int b = 0; b < 5; b++) begin
            if (pkts[b].opcode != LC_OP_NONE && !first_slot.exists(key(d, packet_id(pkts[b])))) begin
              first_slot[key(d, packet_id(pkts[b]))]  = s.slot;
              first_cycle[key(d, packet_id(pkts[b]))] = s.cycle;
            end
          end
        end else begin
          int unsigned index;
          bit found;
          found = 1'b0;
          for (int unsigned a = (sent[d] > 8 ? sent[d] - 8 : 0); a < sent[d]; a++) begin
            if (a % 16 == s.seq) begin
              index = a;
              found = 1'b1;
            end
          end
          resends[d]++;
          if (!found) begin
            flag($sformatf(
                 "domain %0d resend of seq %0d outside the window (sent %0d)", d, s.seq, sent[d]));
          end else begin
            if (content[d][s.seq] != slot_content())
              flag($sformatf("domain %0d resent seq %0d differs from the original", d, s.seq));

            // Go-back-N: a rewind starts at the oldest unacknowledged slot and resends in order.
            // Slots acknowledged meanwhile may be left out.
            if (index > acked[d] && index != replay_next[d])
              flag($sformatf(
                   "domain %0d resent seq %0d while seq %0d was unacknowledged and not resent",
                   d,
                   s.seq,
                   (index < replay_next[d] ? acked[d] : replay_next[d]) % 16
                   ));
            replay_next[d] = index + 1;
          end
        end
      end
    endfunction

    // Kind and payload of the slot being checked, which a resend repeats
    function bit [597:0] slot_content();
      return {beats[0][95:94], beats[0][83:0], beats[1], beats[2], beats[3], beats[4]};
    endfunction

    function void idle();
      clean = 1'b0;
      train_run = 0;
    endfunction

    // In reset the die sends zero beats, and a slot it had begun ends with them on the wire
    function lc_link_tb_slot_t sample_held(longint unsigned cycle, bit [127:0] data,
                                           lc_tables_t tables, bit die_id);
      lc_time_t t;
      lc_link_tb_slot_t s;
      s.checked = 1'b0;
      s.kind = LC_SLOT_NULL;
      s.fresh = 1'b0;
      if (!clean || next_beat == 0 || next_beat > 4) begin
        idle();
        return s;
      end
      t = start_time;
      t.beat = 3'(next_beat);
      return sample (cycle, t, LC_LINK_RESET, data, tables, die_id);
    endfunction

    // One transmit beat; returns the slot when its last beat has gone out
    function lc_link_tb_slot_t sample (longint unsigned cycle, lc_time_t t, lc_link_state_e state,
                                       bit [127:0] data, lc_tables_t tables, bit die_id);
      lc_link_tb_slot_t s;
      bit train;
      s.checked = 1'b0;
      s.kind = LC_SLOT_NULL;
      s.fresh = 1'b0;
      if (!t.run) begin
        clean = 1'b0;
        return s;
      end
      if (t.beat == 0) begin
        next_beat = 0;
        clean = 1'b1;
        all_up = 1'b1;
        all_train = 1'b1;
        start_cycle = cycle;
        start_time = t;
      end
      if (int'(t.beat) != next_beat) clean = 1'b0;
      next_beat = t.beat + 1;
      beats[t.beat] = data;
      if (state != LC_LINK_UP) all_up = 1'b0;
      if (state != LC_LINK_TRAIN) all_train = 1'b0;
      if (t.beat != 4) return s;
      if (!clean) begin
        train_run = 0;
        return s;
      end

      // The epoch field may lag for two slots after die 1 takes die 0's epoch
      if (epoch_known && start_time.epoch != last_epoch &&
          !(start_time.slot == 0 && start_time.epoch == last_epoch + 1))
      begin
        epoch_settle = 2;
        sum_cycle = cycle;
      end
      else if (epoch_settle != 0) epoch_settle--;
      last_epoch  = start_time.epoch;
      epoch_known = 1'b1;

      // Zero beats are sent outside TRAIN and UP, and in the first slots after entering TRAIN
      if (beats == '0) begin
        if (all_up) flag($sformatf("empty slot %0d sent in UP", start_time.slot));
        if (all_train && train_run >= 2)
          flag($sformatf("empty slot %0d sent in TRAIN", start_time.slot));
        if (all_train) stale_train++;
        train_run = all_train ? train_run + 1 : 0;
        return s;
      end

      if (table_sum(tables) != sum) begin
        sum = table_sum(tables);
        sum_cycle = cycle;
      end

      s.cycle = start_cycle;
      s.slot = start_time.slot;
      s.owner = tables.slot_owner[start_time.slot];
      s.kind = lc_slot_kind_e'(beats[0][95:94]);
      s.seq = beats[0][93:90];
      s.ack_seq = beats[0][89:86];
      s.ack_valid = beats[0][85];
      s.nak = beats[0][84];
      s.up = all_up;
      s.corrupt = 1'b0;
      s.checked = 1'b1;
      checked_slots++;
      train = s.kind == LC_SLOT_TRAIN;

      // Outside TRAIN and UP the format is free, and only a slot that the peer would accept
      // is followed for its sequence numbers
      if (beats[0][127:96] != slot_crc(beats, s.slot, s.owner, train)) begin
        if (all_up || all_train)
          flag($sformatf(
               "slot %0d of kind %0d CRC %h, expected %h",
               s.slot,
               s.kind,
               beats[0][127:96],
               slot_crc(
                   beats, s.slot, s.owner, train
               )
               ));
        s.checked = 1'b0;
        train_run = 0;
        return s;
      end

      // Slots are decided two slots ahead, so the first two after an unplanned entry into
      // TRAIN may still be normal slots. Training slots at the start of UP are counted here
      // and judged by link_bringup.
      if (train) begin
        train_slots++;
        check_train(s.slot, start_time, tables, die_id, cycle < sum_cycle + 15);
        if (all_up && seen_normal) flag($sformatf("training slot %0d sent in UP", s.slot));
        if (all_up && !seen_normal) late_train++;
      end else begin
        if (all_train && train_run >= 2)
          flag($sformatf("slot %0d of kind %0d sent in TRAIN", s.slot, s.kind));
        if (all_train) stale_train++;
        apply_acks(start_cycle);
        check_normal(s, start_time);
      end
      train_run   = all_train ? train_run + 1 : 0;
      seen_normal = all_up && (seen_normal || !train);
      return s;
    endfunction
  endclass

endpackage
