// PHY model between the two link stacks: delay, lane control and bit errors

module lc_link_tb_phy
  import lc_pkg::*;
  import lc_link_tb_pkg::*;
#(
    parameter int unsigned Delay = 16,
    parameter int unsigned DeskewCycles = 24
) (
    input logic clk_i,
    input logic rst_ni,

    // Die side, indexed by die
    input  logic       [1:0][DataWidth-1:0] tx_data_i,
    input  lc_time_t   [1:0]                tx_time_i,
    input  lc_tables_t [1:0]                tx_tables_i,
    output logic       [1:0][DataWidth-1:0] rx_data_o,
    output logic       [1:0]                ready_o,
    input  logic       [1:0]                deskew_req_i,
    output logic       [1:0]                deskew_done_o,
    input  logic       [1:0]                up_i
);

  // Error injection, per direction (the sending die)
  typedef struct {
    bit              armed;
    int unsigned     slot;
    int unsigned     beat;
    int unsigned     bit_index;
    longint unsigned after;
  } exact_t;

  typedef struct {
    int unsigned     count;
    bit [15:0]       slot_mask;
    bit [11:0]       ctrl_mask;
    bit [11:0]       ctrl_value;
    int unsigned     beat;
    int unsigned     bit_index;
    longint unsigned after;
    bit              rider;
  } aim_t;

  typedef struct {
    int unsigned   per_million;
    int unsigned   budget;
    lc_link_tb_rng rng;
  } random_t;

  exact_t exact[2][$];
  aim_t aim[2];
  random_t random_errors[2];

  // Slot being corrupted, per direction
  bit hit[2];
  int unsigned hit_beat[2];
  bit [DataWidth-1:0] hit_flip[2];

  // Log of corrupted slots, and their beat 0 cycles per direction
  lc_link_tb_hit_t hits[$];
  bit hit_cycles[2][longint unsigned];
  int unsigned hit_count[2][MaxDomains];

  // Last hit of each slot index, as cycle + 1. Aimed and random errors leave
  // out the slot index hit in the frame before, because a slot index that
  // fails in two frames in a row takes the link down.
  longint unsigned slot_hit_cycle[2][MaxSlots];

  function automatic bit hit_allowed(int unsigned dir, int unsigned slot);
    return slot_hit_cycle[dir][slot] == 0 || cycle + 1 >= slot_hit_cycle[dir][slot] + 120;
  endfunction

  // Lane control, per die
  int unsigned down_left[2];
  bit lanes_up[2];
  int unsigned deskew_left[2];

  longint unsigned cycle;
  logic [Delay-1:0][1:0][DataWidth-1:0] pipe;

  // Control from the test
  task automatic flip_bit(int unsigned dir, int unsigned slot, int unsigned beat,
                          int unsigned bit_index);
    exact_t e;
    e.armed = 1'b1;
    e.slot = slot;
    e.beat = beat;
    e.bit_index = bit_index;
    e.after = cycle;
    exact[dir].push_back(e);
  endtask

  task automatic aim_at(int unsigned dir, int unsigned count, bit [15:0] slot_mask,
                        bit [11:0] ctrl_mask, bit [11:0] ctrl_value, int unsigned beat,
                        int unsigned bit_index);
    aim[dir].count = count;
    aim[dir].slot_mask = slot_mask;
    aim[dir].ctrl_mask = ctrl_mask;
    aim[dir].ctrl_value = ctrl_value;
    aim[dir].beat = beat;
    aim[dir].bit_index = bit_index;
    aim[dir].after = cycle;
    aim[dir].rider = 1'b0;
  endtask

  // Aim at data slots whose beat 0 carries a riding packet
  task automatic aim_at_rider(int unsigned dir, int unsigned count, bit [15:0] slot_mask,
                              int unsigned bit_index);
    aim_at(dir, count, slot_mask, 12'hC00, {LC_SLOT_DATA, 10'd0}, 0, bit_index);
    aim[dir].rider = 1'b1;
  endtask

  task automatic random_at(int unsigned dir, int unsigned per_million, int unsigned budget,
                           int unsigned seed);
    random_errors[dir].per_million = per_million;
    random_errors[dir].budget = budget;
    random_errors[dir].rng = new(seed);
  endtask

  task automatic drop_ready(bit [1:0] dies, int unsigned cycles);
    for (int die = 0; die < 2; die++) if (dies[die]) down_left[die] = cycles;
  endtask

  task automatic clear_errors();
    for (int dir = 0; dir < 2; dir++) begin
      exact[dir].delete();
      aim[dir].count = 0;
      random_errors[dir].budget = 0;
    end
  endtask

  function automatic bit corrupted(int unsigned dir, longint unsigned slot_cycle);
    return hit_cycles[dir].exists(slot_cycle);
  endfunction

  function automatic int unsigned aimed_left(int unsigned dir);
    return aim[dir].count;
  endfunction

  initial begin
    cycle = 0;
    for (int dir = 0; dir < 2; dir++) begin
      aim[dir].count = 0;
      aim[dir].rider = 1'b0;
      random_errors[dir].budget = 0;
      random_errors[dir].rng = new(dir + 1);
      down_left[dir] = 0;
      for (int s = 0; s < MaxSlots; s++) slot_hit_cycle[dir][s] = 0;
      hit[dir] = 1'b0;
      for (int d = 0; d < MaxDomains; d++) begin
        hit_count[dir][d] = 0;
      end
    end
  end

  // Decide at beat 0 whether this slot gets an error
  function automatic bit pick_slot(int unsigned dir, int unsigned slot, logic [DataWidth-1:0] beat0,
                                   output int unsigned beat, output bit [DataWidth-1:0] flip);
    flip = '0;
    for (int i = 0; i < exact[dir].size(); i++) begin
      if (exact[dir][i].slot == slot && cycle >= exact[dir][i].after) begin
        beat = exact[dir][i].beat;
        flip[exact[dir][i].bit_index] = 1'b1;
        exact[dir].delete(i);
        return 1'b1;
      end
    end
    if (aim[dir].count != 0 && cycle >= aim[dir].after && aim[dir].slot_mask[slot] &&
        hit_allowed(dir, slot) &&
        (beat0[95:84] & aim[dir].ctrl_mask) == aim[dir].ctrl_value &&
        (!aim[dir].rider || beat0[41:37] != '0)) begin
      aim[dir].count--;
      beat = aim[dir].beat;
      flip[aim[dir].bit_index] = 1'b1;
      return 1'b1;
    end
    if (random_errors[dir].budget != 0 && hit_allowed(dir, slot) &&
        random_errors[dir].rng.below(
            1_000_000
        ) < random_errors[dir].per_million) begin
      int unsigned bits;
      random_errors[dir].budget--;
      beat = random_errors[dir].rng.below(5);
      bits = 1 + random_errors[dir].rng.below(3);
      for (int i = 0; i < bits; i++) flip[random_errors[dir].rng.below(DataWidth)] = 1'b1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Injection at the sending side, then the delay line
  always @(posedge clk_i) begin
    logic [1:0][DataWidth-1:0] beat_in;
    for (int dir = 0; dir < 2; dir++) begin
      lc_time_t t;
      t = tx_time_i[dir];
      beat_in[dir] = tx_data_i[dir];
      if (!t.run) begin
        hit[dir] = 1'b0;
      end else begin
        if (t.beat == 0) begin
          int unsigned beat;
          bit [DataWidth-1:0] flip;
          hit[dir] = pick_slot(dir, t.slot, tx_data_i[dir], beat, flip);
          hit_beat[dir] = beat;
          hit_flip[dir] = flip;
          if (hit[dir]) begin
            lc_link_tb_hit_t h;
            h.cycle = cycle;
            h.dir = dir;
            h.slot = t.slot;
            h.owner = tx_tables_i[dir].slot_owner[t.slot];
            h.ctrl = tx_data_i[dir][95:84];
            h.beat0 = tx_data_i[dir];
            h.up = up_i[0] && up_i[1];
            hits.push_back(h);
            hit_cycles[dir][cycle] = 1'b1;
            slot_hit_cycle[dir][t.slot] = cycle + 1;
            hit_count[dir][h.owner]++;
          end
        end
        if (hit[dir] && t.beat == hit_beat[dir]) begin
          beat_in[dir] = beat_in[dir] ^ hit_flip[dir];
          hit[dir] = 1'b0;
        end
      end
    end
    pipe <= {pipe[Delay-2:0], beat_in};
    cycle++;
  end

  for (genvar die = 0; die < 2; die++) begin : g_die
    assign rx_data_o[die] = lanes_up[die] ? pipe[Delay-1][1-die] : '0;
    assign ready_o[die]   = lanes_up[die];
  end

  // Lane readiness and the deskew handshake
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int die = 0; die < 2; die++) begin
        lanes_up[die] <= 1'b0;
        deskew_left[die] = 0;
      end
      deskew_done_o <= '0;
    end else begin
      for (int die = 0; die < 2; die++) begin
        if (down_left[die] != 0) down_left[die]--;
        lanes_up[die] <= down_left[die] == 0;
        if (!lanes_up[die]) begin
          deskew_done_o[die] <= 1'b0;
          deskew_left[die] = 0;
        end else if (deskew_req_i[die] && !deskew_done_o[die] && deskew_left[die] == 0) begin
          deskew_left[die] = DeskewCycles;
        end else if (deskew_left[die] != 0) begin
          deskew_left[die]--;
          if (deskew_left[die] == 0) deskew_done_o[die] <= 1'b1;
        end
      end
    end
  end

endmodule
