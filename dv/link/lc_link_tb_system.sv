// Two link stacks back to back through the PHY model, with producers, checkers and monitors

module lc_link_tb_system
  import lc_pkg::*;
  import lc_link_tb_pkg::*;
#(
    parameter int unsigned Delay = 16
) (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned NumProducers = 2;
  localparam int unsigned BacklogLimit = 8;

  // Control, written by the test away from the rising edge
  logic [1:0] die_rst_n;
  lc_tables_t tables[2];
  logic [1:0] retrain;
  bit offer_when_down;
  bit trace;
  string name;  // prefix of failure messages

  // Stacks
  logic [1:0] stack_rst_n;
  logic [1:0][NumProducers-1:0] prod_valid;
  lc_tx_pkt_t [1:0][NumProducers-1:0] prod_pkt;
  logic [1:0][NumProducers-1:0][MaxDomains-1:0] prod_ready;
  logic [1:0] rx_valid;
  lc_rx_pkt_t [1:0] rx_pkt;
  logic [1:0][MaxDomains-1:0] crc_error;
  logic [1:0][DataWidth-1:0] phy_tx;
  logic [1:0][DataWidth-1:0] phy_rx;
  logic [1:0] phy_ready;
  logic [1:0] deskew_req;
  logic [1:0] deskew_done;
  lc_time_t [1:0] time_now;
  lc_link_state_e [1:0] link_state;
  logic [1:0] link_up;
  logic [1:0] session_reset;
  logic [1:0] session_timeout;
  lc_link_status_t [1:0] status;
  logic [1:0][31:0] link_down_count;
  logic [1:0][MaxDomains-1:0] replay_event;
  logic [1:0][MaxDomains-1:0] window_full;
  lc_tables_t [1:0] tables_packed;
  logic [1:0] both_up;

  for (genvar die = 0; die < 2; die++) begin : g_stack
    assign stack_rst_n[die]   = rst_ni && die_rst_n[die];
    assign tables_packed[die] = tables[die];

    lc_link_tb_stack u_stack (
        .clk_i            (clk_i),
        .rst_ni           (stack_rst_n[die]),
        .die_id_i         (1'(die)),
        .tables_i         (tables_packed[die]),
        .prod_valid_i     (prod_valid[die]),
        .prod_pkt_i       (prod_pkt[die]),
        .prod_ready_o     (prod_ready[die]),
        .rx_valid_o       (rx_valid[die]),
        .rx_pkt_o         (rx_pkt[die]),
        .crc_error_o      (crc_error[die]),
        .phy_tx_data_o    (phy_tx[die]),
        .phy_rx_data_i    (phy_rx[die]),
        .phy_ready_i      (phy_ready[die]),
        .phy_deskew_req_o (deskew_req[die]),
        .phy_deskew_done_i(deskew_done[die]),
        .retrain_i        (retrain[die]),
        .time_o           (time_now[die]),
        .link_state_o     (link_state[die]),
        .link_up_o        (link_up[die]),
        .session_reset_o  (session_reset[die]),
        .session_timeout_o(session_timeout[die]),
        .status_o         (status[die]),
        .link_down_count_o(link_down_count[die]),
        .replay_event_o   (replay_event[die]),
        .window_full_o    (window_full[die])
    );
  end

  assign both_up = {link_state[1] == LC_LINK_UP, link_state[0] == LC_LINK_UP};

  lc_link_tb_phy #(
      .Delay(Delay)
  ) u_phy (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tx_data_i    (phy_tx),
      .tx_time_i    (time_now),
      .tx_tables_i  (tables_packed),
      .rx_data_o    (phy_rx),
      .ready_o      (phy_ready),
      .deskew_req_i (deskew_req),
      .deskew_done_o(deskew_done),
      .up_i         (both_up)
  );

  // Offer of each die, producer and domain
  logic pending[2][NumProducers][MaxDomains];
  lc_tx_pkt_t offer[2][NumProducers][MaxDomains];

  // Stimulus, references and monitors
  lc_link_tb_stream stream[2][MaxDomains];
  lc_link_tb_board board[2][MaxDomains];
  lc_link_tb_wire monitor[2];
  longint unsigned cycle;

  // Counters of design events, per die
  int unsigned crc_errors[2][MaxDomains];
  int unsigned replays[2][MaxDomains];
  int unsigned window_full_cycles[2][MaxDomains];
  int unsigned session_starts[2];
  int unsigned session_timeouts[2];
  int unsigned deliveries[2];
  int unsigned hold_cycles[2];
  int unsigned hold_periods[2];
  bit [1:0] held;

  task automatic build(int unsigned seed);
    for (int die = 0; die < 2; die++) begin
      monitor[die] = new(die, Delay);
      session_starts[die] = 0;
      session_timeouts[die] = 0;
      deliveries[die] = 0;
      hold_cycles[die] = 0;
      hold_periods[die] = 0;
      held[die] = 1'b0;
      for (int d = 0; d < MaxDomains; d++) begin
        stream[die][d] = new(die, d, seed * 8 + die * 4 + d + 1);
        board[die][d] = new();
        crc_errors[die][d] = 0;
        replays[die][d] = 0;
        window_full_cycles[die][d] = 0;
      end
    end
  endtask

  // Give one domain of one die a new stream seed, keeping its rates
  task automatic reseed(int unsigned die, int unsigned domain, int unsigned seed);
    stream[die][domain].rng = new(seed);
  endtask

  task automatic set_rates(int unsigned die, int unsigned domain, int unsigned request_rate,
                           int unsigned response_rate);
    stream[die][domain].set_rate(request_rate, response_rate);
  endtask

  function automatic int unsigned outstanding();
    int unsigned total;
    total = 0;
    for (int die = 0; die < 2; die++)
    for (int d = 0; d < MaxDomains; d++) total += board[die][d].queue.size();
    return total;
  endfunction

  function automatic int unsigned offers_pending();
    int unsigned total;
    total = 0;
    for (int die = 0; die < 2; die++)
    for (int p = 0; p < NumProducers; p++)
    for (int d = 0; d < MaxDomains; d++) total += stream[die][d].backlog[p].size();
    return total;
  endfunction

  // A packet is delivered at receive position (s + 1, i + 1) of a slot s that carried it as
  // packet i, which is Delay + 6 + i cycles after that slot's beat 0 left the sender
  function automatic string delivery_time(int unsigned die, int unsigned domain, int unsigned id);
    int unsigned key;
    key = monitor[1-die].key(domain, id);
    if (!monitor[1-die].due.exists(key)) return "packet never seen on the wire";
    foreach (monitor[1-die].due[key][i]) if (monitor[1-die].due[key][i] == cycle) return "";
    return $sformatf(
        "delivered at cycle %0d, no slot carrying it is due then (first due %0d)",
        cycle,
        monitor[1-die].due[key][0]
    );
  endfunction

  initial begin
    die_rst_n = '0;
    retrain = '0;
    offer_when_down = 1'b0;
    trace = $test$plusargs("trace");
    cycle = 0;
    name = "";
    for (int die = 0; die < 2; die++) tables[die] = lc_default_tables();
    build(1);
  end

  // Producers: one offer per domain and producer, shown only in the domain's rotation cycle
  logic [1:0] offer_gate;

  for (genvar die = 0; die < 2; die++) begin : g_offer
    assign offer_gate[die] = stack_rst_n[die] && time_now[die].run && !session_reset[die] &&
        (offer_when_down || link_up[die]);
    for (genvar p = 0; p < NumProducers; p++) begin : g_producer
      assign prod_valid[die][p] = offer_gate[die] && pending[die][p][time_now[die].turn_cycle];
      assign prod_pkt[die][p]   = offer[die][p][time_now[die].turn_cycle];
    end
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    for (int die = 0; die < 2; die++) begin
      lc_time_t t;
      int unsigned d;
      t = time_now[die];
      d = t.turn_cycle;

      // Offers of this rotation cycle. The stimulus draws once per rotation cycle whatever
      // was accepted, so a run with errors sees the same items at the same times.
      if (rst_ni && t.run) begin
        for (int p = 0; p < NumProducers; p++) begin
          lc_link_tb_stream source;
          source = stream[die][d];
          if (prod_valid[die][p] && prod_ready[die][p][d]) begin
            board[die][d].push(offer[die][p][d], cycle);
            void'(source.backlog[p].pop_front());
          end
          if (source.want(p) && source.backlog[p].size() < BacklogLimit) begin
            source.backlog[p].push_back(source.make(p));
            if (source.wr_due) source.backlog[p].push_back(source.make(p));
          end
          pending[die][p][d] <= source.backlog[p].size() != 0;
          if (source.backlog[p].size() != 0) offer[die][p][d] <= source.backlog[p][0];
        end
      end

      // Delivery against the reference of the peer's stream
      if (stack_rst_n[die] && rx_valid[die]) begin
        string text;
        int unsigned domain;
        domain = rx_pkt[die].domain;
        text   = board[1-die][domain].deliver(rx_pkt[die], cycle);
        deliveries[die]++;
        if (text == "") text = delivery_time(die, domain, packet_id(rx_pkt[die].pkt));
        if (text != "")
          fail($sformatf(
               "%sdie %0d domain %0d delivery at cycle %0d: %s", name, die, domain, cycle, text));
      end

      // Sessions
      if (stack_rst_n[die] && session_reset[die]) begin
        for (int domain = 0; domain < MaxDomains; domain++) board[die][domain].cut();
        monitor[die].cut(cycle);
        session_starts[die]++;
      end
      if (stack_rst_n[die] && session_timeout[die]) session_timeouts[die]++;

      // Calendar holds
      if (stack_rst_n[die] && !t.run) begin
        hold_cycles[die]++;
        if (!held[die]) hold_periods[die]++;
      end
      held[die] = stack_rst_n[die] && !t.run;

      // Design event counters
      for (int domain = 0; domain < MaxDomains; domain++) begin
        if (stack_rst_n[die] && crc_error[die][domain]) crc_errors[die][domain]++;
        if (stack_rst_n[die] && replay_event[die][domain]) replays[die][domain]++;
        if (stack_rst_n[die] && window_full[die][domain]) window_full_cycles[die][domain]++;
      end
    end

    // Wire monitors. An intact ack reaches the peer's receiver Delay cycles after the end of
    // its slot at the earliest.
    for (int die = 0; die < 2; die++) begin
      lc_link_tb_slot_t s;
      if (stack_rst_n[die])
        s = monitor[die].sample(
          cycle, time_now[die], link_state[die], phy_tx[die], tables[die], 1'(die)
        );
      else s = monitor[die].sample_held(cycle, phy_tx[die], tables[die], 1'(die));
      if (s.checked) s.corrupt = u_phy.corrupted(die, s.cycle);
      if (trace && s.checked)
        $display(
            "%0d die %0d slot %0d owner %0d kind %0d seq %0d ack %0d/%0d nak %0d up %0d corrupt %0d",
            s.cycle,
            die,
            s.slot,
            s.owner,
            s.kind,
            s.seq,
            s.ack_seq,
            s.ack_valid,
            s.nak,
            s.up,
            s.corrupt
        );
      if (s.checked && !s.corrupt && s.kind != LC_SLOT_TRAIN)
        monitor[1-die].ack_seen(s.owner, s.ack_seq, cycle + Delay);
      if (monitor[die].error != "" && failures == 0)
        fail($sformatf("%s%s at cycle %0d", name, monitor[die].error, cycle));
    end
  end

  // Offers are undefined until the first rotation cycle
  initial begin
    for (int die = 0; die < 2; die++)
    for (int p = 0; p < NumProducers; p++)
    for (int d = 0; d < MaxDomains; d++) begin
      pending[die][p][d] = 1'b0;
      offer[die][p][d]   = '0;
    end
  end

endmodule
