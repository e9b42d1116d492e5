// Directed test of the page tag recall sequencer on its own

module tb_recall;
  import lc_pkg::*;

  localparam lc_cfg_t Cfg = LcDefaultCfg;
  localparam int unsigned LinesPerPage = 64;
  localparam int unsigned TagWordWidth = TagWidth * TagsPerWord;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int errors = 0;

  task automatic fail(string what);
    errors++;
    $display("ERROR %0t: %s", $time, what);
  endtask

  // Calendar, run throughout
  lc_time_t now;
  int unsigned frame_cycle;
  longint unsigned cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cycle <= 0;
      cycle <= 0;
    end else begin
      frame_cycle <= (frame_cycle == FrameCycles - 1) ? 0 : frame_cycle + 1;
      cycle <= cycle + 1;
    end
  end

  always_comb begin
    now = '0;
    now.run = rst_n;
    now.frame_cycle = FrameCycleWidth'(frame_cycle);
    now.slot = SlotIndexWidth'(frame_cycle / 5);
    now.beat = BeatIndexWidth'(frame_cycle % 5);
    now.turn = TurnIndexWidth'(frame_cycle / 4);
    now.turn_cycle = TurnCycleWidth'(frame_cycle % 4);
  end

  // Regions: 0 coherent domain 0 homed here, 1 coherent homed on the peer,
  // 2 non-coherent, 3 coherent domain 3 behind region 0, 4 coherent domain 2
  // with two domains in its set
  lc_tables_t tables;

  function automatic lc_region_t region(lc_class_e cls, logic [3:0] domains, logic home,
                                        logic [15:0] base, logic [15:0] limit);
    lc_region_t r;
    r.valid = 1'b1;
    r.cls = cls;
    r.domain_mask = domains;
    r.home_die = home;
    r.base_page = base;
    r.limit_page = limit;
    return r;
  endfunction

  initial begin
    tables = lc_default_tables();
    tables.region[0] = region(LC_CLASS_COHERENT, 4'b0001, 1'b0, 16'h0100, 16'h010F);
    tables.region[1] = region(LC_CLASS_COHERENT, 4'b0010, 1'b1, 16'h0110, 16'h011F);
    tables.region[2] = region(LC_CLASS_NONCOH, 4'b1111, 1'b0, 16'h0120, 16'h012F);
    tables.region[3] = region(LC_CLASS_COHERENT, 4'b1000, 1'b0, 16'h0104, 16'h0105);
    tables.region[4] = region(LC_CLASS_COHERENT, 4'b1100, 1'b0, 16'h0130, 16'h0133);
  end

  // Reference: the first region holding the page decides
  function automatic bit recalled(logic [15:0] page, logic [7:0] old_tag, logic [7:0] new_tag,
                                  output int domain);
    domain = -1;
    if (old_tag == new_tag) return 1'b0;
    for (int r = 0; r < MaxRegions; r++) begin
      if (tables.region[r].valid && page >= tables.region[r].base_page &&
          page <= tables.region[r].limit_page) begin
        if (tables.region[r].cls != LC_CLASS_COHERENT || tables.region[r].home_die != 1'b0)
          return 1'b0;
        for (int d = 0; d < MaxDomains; d++) begin
          if (tables.region[r].domain_mask[d]) begin
            domain = d;
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  // Device under test
  logic start;
  lc_lbl_cfg_req_t start_req;
  logic [TagWordWidth-1:0] start_old;
  logic busy;
  logic [TagsPerWord-1:0] pages;
  logic hold_valid;
  logic [TagWordIndexWidth-1:0] hold_word;
  logic offer_valid;
  line_offset_t offer_line;
  logic offer_started;
  logic open_q;
  logic apply_valid;
  lc_lbl_cfg_req_t apply;
  logic apply_done;

  lc_home_recall #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .die_id_i       (1'b0),
      .time_i         (now),
      .tables_i       (tables),
      .start_i        (start),
      .start_req_i    (start_req),
      .start_old_i    (start_old),
      .busy_o         (busy),
      .pages_o        (pages),
      .hold_valid_o   (hold_valid),
      .hold_word_o    (hold_word),
      .offer_valid_o  (offer_valid),
      .offer_line_o   (offer_line),
      .offer_started_i(offer_started),
      .open_i         (open_q),
      .apply_valid_o  (apply_valid),
      .apply_o        (apply),
      .apply_done_i   (apply_done)
  );

  // Home side: an offer starts unless refused, and each started line stays
  // open for a while, as a recall transaction waiting for its answers
  int refuse_percent = 0;
  int open_max = 1;
  bit refused;
  int open_left[$];

  always_comb begin
    refused = offer_valid && ($urandom_range(99) < refuse_percent);
    offer_started = offer_valid && !refused;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      foreach (open_left[i]) if (open_left[i] > 0) open_left[i]--;
      while (open_left.size() > 0 && open_left[0] == 0) void'(open_left.pop_front());
      if (offer_started) open_left.push_back($urandom_range(open_max));
      open_q <= open_left.size() > 0;
    end
  end

  // Tag store: the word is written in the next configuration cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) apply_done <= 1'b0;
    else apply_done <= apply_valid && !apply_done && (frame_cycle % 4 == 2);
  end

  // Observation of one recall
  line_offset_t seen[$];
  longint unsigned start_cycle;
  longint unsigned first_offer;
  longint unsigned last_start;
  longint unsigned apply_cycle;
  int refusals;

  always @(posedge clk) begin
    if (rst_n && offer_valid) begin
      if (frame_cycle % 4 != 2) fail($sformatf("offer in turn cycle %0d", frame_cycle % 4));
      if (first_offer == 0) first_offer = cycle;
      if (offer_started) begin
        seen.push_back(offer_line);
        last_start = cycle;
      end
      else refusals++;
    end
    if (rst_n && apply_done) apply_cycle = cycle;
  end

  task automatic run_recall(logic [12:0] word, logic [63:0] old_word, logic [63:0] new_word,
                            int refuse, int open_for, string name);
    line_offset_t expected[$];
    bit [7:0] mask;
    int domain[8];
    longint unsigned limit;

    mask = '0;
    for (int k = 0; k < 8; k++) begin
      mask[k] = recalled({word, 3'(k)}, old_word[8*k+:8], new_word[8*k+:8], domain[k]);
      if (mask[k]) for (int i = 0; i < LinesPerPage; i++) expected.push_back({word, 3'(k), 6'(i)});
    end

    refuse_percent = refuse;
    open_max = open_for;
    seen.delete();
    first_offer = 0;
    apply_cycle = 0;
    refusals = 0;

    @(negedge clk);
    start = 1'b1;
    start_req = '{op: LC_LBL_TAG_WRITE, index: word, wdata: new_word};
    start_old = old_word;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    start_req = '0;
    start_old = '0;
    if (!busy || !hold_valid || hold_word != word) fail($sformatf("%s: no hold after the start", name));

    limit = cycle + 200000;
    while (busy && cycle < limit) begin
      @(negedge clk);
      if (busy && (!hold_valid || hold_word != word)) fail($sformatf("%s: hold dropped", name));
      if (apply_valid && open_left.size() > 0)
        fail($sformatf("%s: new word offered with a recall line open", name));
      if (apply_valid && apply.wdata != new_word) fail($sformatf("%s: wrong new word", name));
    end
    if (busy) fail($sformatf("%s: recall never ended", name));
    if (hold_valid) fail($sformatf("%s: hold outlives the recall", name));
    if (apply_cycle == 0 || cycle != apply_cycle + 1)
      fail($sformatf("%s: recall ended at %0d, word written at %0d", name, cycle, apply_cycle));
    if (pages != mask) fail($sformatf("%s: pages %02h, expected %02h", name, pages, mask));
    if (seen.size() != expected.size())
      fail($sformatf("%s: %0d line starts, expected %0d", name, seen.size(), expected.size()));
    foreach (seen[i])
      if (i < expected.size() && seen[i] != expected[i])
        fail($sformatf("%s: line start %0d is %06h, expected %06h", name, i, seen[i], expected[i]));
    if (first_offer != 0 && first_offer < start_cycle + 11)
      fail($sformatf("%s: first offer %0d cycles after the start", name, first_offer - start_cycle));
    if (mask != '0 && apply_cycle < last_start + 7)
      fail($sformatf("%s: word written %0d cycles after the last start", name,
                     apply_cycle - last_start));
    if (mask == '0 && apply_cycle < start_cycle + 11)
      fail($sformatf("%s: word written %0d cycles after the start", name, apply_cycle - start_cycle));
    $display("%s: %0d pages, %0d line starts, %0d refused, %0d cycles", name, $countones(mask),
             seen.size(), refusals, cycle - start_cycle);
  endtask

  // Offers only in the page's domain's turns
  int page_domain;
  always @(posedge clk) begin
    if (rst_n && offer_valid) begin
      if (!recalled(offer_line[21:6], 8'd0, 8'd1, page_domain))
        fail($sformatf("offer of line %06h outside a recalled region", offer_line));
      else if (tables.home_owner[frame_cycle/4] != 2'(page_domain))
        fail($sformatf("offer of line %06h in a turn of domain %0d", offer_line,
                       tables.home_owner[frame_cycle/4]));
    end
  end

  initial begin
    start = 1'b0;
    start_req = '0;
    start_old = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);

    run_recall(13'h020, 64'h0, 64'h00C8_0000_0000_C800, 0, 1, "two pages of domain 0");
    run_recall(13'h020, 64'h1122_3344_5566_7788, 64'h1122_3344_5566_7788, 0, 1, "no change");
    run_recall(13'h022, 64'h0, 64'hFFFF_FFFF_FFFF_FFFF, 0, 1, "homed on the peer");
    run_recall(13'h024, 64'h0, 64'hFFFF_FFFF_FFFF_FFFF, 0, 1, "non-coherent");
    run_recall(13'h026, 64'h0, 64'h0000_0000_0101_0000, 30, 300, "domain 2 with refusals");
    run_recall(13'h020, 64'h0, 64'h0000_0001_0000_0000, 50, 2000, "region behind region 0");
    run_recall(13'h021, 64'h0, 64'h0101_0101_0101_0101, 10, 50, "eight pages");

    if (errors == 0) $display("TEST PASSED recall");
    else $display("TEST FAILED recall: %0d errors", errors);
    $finish;
  end

endmodule
