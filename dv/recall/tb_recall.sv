// Directed tests of the tag and region recall sequencer with lc_cfg

module tb_recall;
  import lc_pkg::*;
  import lc_cfg_pkg::*;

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
  // with two domains in its set, 5 coherent domain 1 over 256 pages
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
    tables.region[5] = region(LC_CLASS_COHERENT, 4'b0010, 1'b0, 16'h1000, 16'h10FF);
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
  logic [PageWidth-1:0] hold_base;
  logic [PageWidth-1:0] hold_limit;
  logic [TagWordIndexWidth-1:0] hold_word;
  logic hold_is_word;
  logic region_start;
  logic [3:0] region_index;
  logic region_end;
  logic region_busy;
  logic region_done;
  logic [3:0] region_last;
  lc_sf_pkg::lc_sf_region_walk_t walk;
  lc_sf_pkg::lc_sf_region_find_t find;
  logic cfg_recall_start;
  lc_lbl_cfg_req_t cfg_recall_req;
  logic [63:0] cfg_recall_old;
  lc_tables_t cfg_tables;

  assign hold_word = hold_base[PageWidth-1:3];
  assign hold_is_word = (hold_base[2:0] == 3'b000) && (hold_limit == {hold_word, 3'b111});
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
      .tables_i       (cfg_tables),
      .start_i        (start || cfg_recall_start),
      .start_req_i    (start ? start_req : cfg_recall_req),
      .start_old_i    (start ? start_old : cfg_recall_old),
      .region_start_i (region_start),
      .region_i       (region_index),
      .region_end_i   (region_end),
      .busy_o         (busy),
      .pages_o        (pages),
      .region_busy_o  (region_busy),
      .region_done_o  (region_done),
      .region_last_o  (region_last),
      .walk_o         (walk),
      .find_i         (find),
      .hold_valid_o   (hold_valid),
      .hold_base_o    (hold_base),
      .hold_limit_o   (hold_limit),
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
    if (!busy || !hold_valid || hold_word != word || !hold_is_word)
      fail($sformatf("%s: no hold after the start", name));

    limit = cycle + 200000;
    while (busy && cycle < limit) begin
      @(negedge clk);
      if (busy && (!hold_valid || hold_word != word || !hold_is_word))
        fail($sformatf("%s: hold dropped", name));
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

  // Offers of a tag recall only in the page's domain's turns
  int page_domain;
  always @(posedge clk) begin
    if (rst_n && offer_valid && busy) begin
      if (!recalled(offer_line[21:6], 8'd0, 8'd1, page_domain))
        fail($sformatf("offer of line %06h outside a recalled region", offer_line));
      else if (tables.home_owner[frame_cycle/4] != 2'(page_domain))
        fail($sformatf("offer of line %06h in a turn of domain %0d", offer_line,
                       tables.home_owner[frame_cycle/4]));
    end
  end

  // Configuration registers, with a label port that allows every write
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic pready;
  logic [ApbDataWidth-1:0] prdata;
  logic pslverr;
  logic lbl_req_valid;
  lc_lbl_cfg_req_t lbl_req;
  logic lbl_rsp_valid;
  lc_link_status_t link_status;
  logic switch_armed;
  logic [EpochWidth-1:0] switch_epoch;
  logic switch_go;
  logic [MaxWays-1:0] sf_drained;
  logic [1:0] no_fault_valid;
  lc_fault_t [1:0] no_fault;
  int unsigned epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbl_rsp_valid <= 1'b0;
      epoch <= 0;
    end else begin
      lbl_rsp_valid <= lbl_req_valid;
      if (frame_cycle == FrameCycles - 1) epoch <= epoch + 1;
    end
  end

  assign no_fault_valid = '0;
  assign no_fault = '0;
  assign sf_drained = '0;

  lc_time_t cfg_time;
  always_comb begin
    cfg_time = now;
    cfg_time.epoch = EpochWidth'(epoch);
  end

  // The switch controller of both dies, reduced to its decision in frame
  // cycle 71 of the frame before the armed epoch
  assign switch_go = switch_armed && (frame_cycle == 71) && (epoch + 1 == switch_epoch);

  lc_cfg #(
      .Cfg(Cfg)
  ) u_cfg (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .die_id_i         (1'b0),
      .apb_psel_i       (psel),
      .apb_penable_i    (penable),
      .apb_pwrite_i     (pwrite),
      .apb_paddr_i      (paddr),
      .apb_pwdata_i     (pwdata),
      .apb_pstrb_i      (4'hF),
      .apb_pprot_i      (3'd0),
      .apb_pid_i        ('0),
      .apb_pready_o     (pready),
      .apb_prdata_o     (prdata),
      .apb_pslverr_o    (pslverr),
      .tables_o         (cfg_tables),
      .time_i           (cfg_time),
      .init_done_i      (rst_n),
      .lbl_req_valid_o  (lbl_req_valid),
      .lbl_req_o        (lbl_req),
      .lbl_req_ready_i  (1'b1),
      .lbl_rsp_valid_i  (lbl_rsp_valid),
      .lbl_rsp_rdata_i  (64'd0),
      .lbl_rsp_allow_i  (1'b1),
      .link_status_i    (link_status),
      .link_down_count_i(32'd0),
      .crc_error_i      ('0),
      .replay_event_i   ('0),
      .retrain_o        (),
      .fault_valid_i    (no_fault_valid),
      .fault_i          (no_fault),
      .part_label_o     (),
      .sem_reg_raddr_o  (),
      .sem_reg_rdata_i  ('0),
      .sem_reg_write_o  (),
      .sem_reg_waddr_o  (),
      .sem_reg_wdata_o  (),
      .switch_armed_o   (switch_armed),
      .switch_epoch_o   (switch_epoch),
      .switch_schedule_o(),
      .switch_go_i      (switch_go),
      .switch_refuse_i  (1'b0),
      .switch_reason_i  ('0),
      .switch_rx_i      (1'b0),
      .peer_word_i      ('0),
      .group_drained_i  ('0),
      .sf_drained_i     (sf_drained),
      .label_swap_o     (),
      .label_busy_i     (1'b0),
      .recall_start_o   (cfg_recall_start),
      .recall_o         (cfg_recall_req),
      .recall_old_o     (cfg_recall_old),
      .recall_busy_i    (busy),
      .recall_pages_i   (pages),
      .region_start_o   (region_start),
      .region_o         (region_index),
      .region_end_o     (region_end),
      .region_busy_i    (region_busy),
      .region_done_i    (region_done),
      .region_last_i    (region_last),
      .irq_o            (),
      .coh_recovery_o   ()
  );

  task automatic apb(bit write, logic [15:0] addr, logic [31:0] data, output bit error,
                     output logic [31:0] rdata);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    while (!pready) @(negedge clk);
    error = pslverr;
    rdata = prdata;
    @(posedge clk);
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(logic [15:0] addr, logic [31:0] data, string what);
    bit error;
    logic [31:0] rdata;
    apb(1'b1, addr, data, error, rdata);
    if (error) fail($sformatf("%s: write of %08h to %04h returned PSLVERR", what, data, addr));
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [31:0] data);
    bit error;
    apb(1'b0, addr, 0, error, data);
  endtask

  // A refused write answers PSLVERR and logs one CFG_WRITE fault at its address
  task automatic expect_refused(logic [15:0] addr, logic [31:0] data, string what);
    bit error;
    logic [31:0] rdata;
    logic [31:0] status;
    logic [31:0] line;
    apb(1'b1, addr, data, error, rdata);
    if (!error) fail($sformatf("%s: write of %08h to %04h accepted", what, data, addr));
    repeat (3) @(negedge clk);
    read_reg(OffsetFaultStatus, status);
    read_reg(OffsetFaultLine, line);
    if (!status[0] || status[1] || status[6:4] != 3'(LC_FAULT_CFG_WRITE) || line[15:0] != addr)
      fail($sformatf("%s: fault log reads status %08h line %08h", what, status, line));
    write_reg(OffsetFaultStatus, 32'h1, "fault log clear");
  endtask

  task automatic expect_status(logic busy_bit, logic done_bit, int region, string what);
    logic [31:0] status;
    read_reg(OffsetRecallStatus, status);
    if (status[1] != busy_bit || status[2] != done_bit || (region >= 0 && status[19:16] != 4'(region)))
      fail($sformatf("%s: RECALL_STATUS reads %08h", what, status));
  endtask

  // Filter of the peer's lines, per domain, and a walk over it that answers
  // like the filter walk of lc_sf: one set per turn cycle 3 of the domain,
  // the first line of the region in the cycle after, the set read again
  // after a found line has started
  line_offset_t filter[MaxDomains][$];
  int unsigned walk_set;
  bit walked;
  bit walk_ended;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      find <= '0;
      walk_set = 0;
      walked = 1'b0;
    end else begin
      find.found <= 1'b0;
      if (!walk.valid) begin
        walk_set = 0;
        walked = 1'b0;
      end else if (!walked && !walk.line_waits && (frame_cycle % 4 == 3) &&
                   (cfg_tables.home_owner[frame_cycle/4] == walk.domain)) begin
        bit hit;
        hit = 1'b0;
        foreach (filter[walk.domain][i]) begin
          line_offset_t l;
          l = filter[walk.domain][i];
          if (!hit && (l[9:0] == 10'(walk_set)) && (l[21:6] >= walk.base_page) &&
              (l[21:6] <= walk.limit_page)) begin
            hit = 1'b1;
            find.found <= 1'b1;
            find.line <= l;
          end
        end
        if (!hit) begin
          if (walk_set == Cfg.sf_sets - 1) walked = 1'b1;
          else walk_set++;
        end
      end
      find.walked <= walked;
      if (find.walked) walk_ended = 1'b1;
      if (offer_started && region_busy) begin
        for (int d = 0; d < MaxDomains; d++)
          for (int i = filter[d].size() - 1; i >= 0; i--)
            if (filter[d][i] == offer_line) filter[d].delete(i);
      end
    end
  end

  // Region offers only in the region's domain's turns
  int region_domain = -1;
  always @(posedge clk) begin
    if (rst_n && offer_valid && region_busy && region_domain >= 0 &&
        cfg_tables.home_owner[frame_cycle/4] != 2'(region_domain))
      fail($sformatf("region offer of line %06h in a turn of domain %0d", offer_line,
                     cfg_tables.home_owner[frame_cycle/4]));
  end

  function automatic int first_domain(logic [3:0] mask);
    for (int d = 0; d < MaxDomains; d++) if (mask[d]) return d;
    return -1;
  endfunction

  // One region recall: lines of the region in its domain's ways are started,
  // each once in ascending sets, no other line is, and region_done follows
  // the walk and the last open line
  task automatic run_region(int r, line_offset_t lines[MaxDomains][$], int refuse, int open_for,
                            string name);
    line_offset_t expected[$];
    longint unsigned limit;
    longint unsigned begin_cycle;
    int domain;
    lc_region_t reg_entry;

    reg_entry = cfg_tables.region[r];
    domain = first_domain(reg_entry.domain_mask);
    region_domain = domain;
    foreach (lines[d]) filter[d] = lines[d];
    foreach (lines[domain][i])
      if (lines[domain][i][21:6] >= reg_entry.base_page && lines[domain][i][21:6] <= reg_entry.limit_page)
        expected.push_back(lines[domain][i]);
    expected.sort() with (item[9:0]);

    refuse_percent = refuse;
    open_max = open_for;
    seen.delete();
    refusals = 0;
    begin_cycle = cycle;
    walk_ended = 1'b0;

    // A register write acts at the end of its completion cycle, so the hold
    // is checked in the cycle after it
    write_reg(OffsetRegionRecall, 32'h100 | 32'(r), {name, ", start"});
    @(negedge clk);
    if (!hold_valid || hold_base != reg_entry.base_page || hold_limit != reg_entry.limit_page)
      fail($sformatf("%s: hold %0d pages %04h to %04h after the start", name, hold_valid, hold_base,
                     hold_limit));
    expect_status(1'b1, 1'b0, r, {name, ", running"});

    limit = cycle + 400000;
    while (!region_done && cycle < limit) begin
      @(negedge clk);
      if (!hold_valid || hold_base != reg_entry.base_page || hold_limit != reg_entry.limit_page)
        fail($sformatf("%s: hold dropped during the recall", name));
      if (region_done && open_left.size() > 0) fail($sformatf("%s: done with a line open", name));
      if (region_done && !walk_ended) fail($sformatf("%s: done before the walk ended", name));
    end
    if (!region_done) fail($sformatf("%s: region_done never rose", name));
    expect_status(1'b1, 1'b1, r, {name, ", done"});
    if (seen.size() != expected.size())
      fail($sformatf("%s: %0d line starts, expected %0d", name, seen.size(), expected.size()));
    foreach (seen[i])
      if (i < expected.size() && seen[i] != expected[i])
        fail($sformatf("%s: line start %0d is %06h, expected %06h", name, i, seen[i], expected[i]));
    if (cycle - begin_cycle < 4 * (Cfg.sf_sets + expected.size()))
      fail($sformatf("%s: done after %0d cycles, less than a turn per set and line", name,
                     cycle - begin_cycle));
    $display("%s: %0d line starts, %0d refused, %0d cycles", name, seen.size(), refusals,
             cycle - begin_cycle);
  endtask

  task automatic program_regions();
    for (int r = 0; r < 6; r++) begin
      lc_region_t e;
      e = tables.region[r];
      write_reg(OffsetRegion + 16'(16 * r), 32'(e.base_page), "region base");
      write_reg(OffsetRegion + 16'(16 * r + 4), 32'(e.limit_page), "region limit");
      write_reg(OffsetRegion + 16'(16 * r + 8), {e.valid, 22'd0, e.home_die, e.domain_mask, 2'd0,
                                                 2'(e.cls)}, "region attributes");
    end
    @(negedge clk);
    if (cfg_tables.region != tables.region) fail("regions in lc_cfg differ from the reference");
  endtask

  task automatic arm(int lead, bit expect_ok, int reason, string what);
    bit error;
    logic [31:0] rdata;
    logic [31:0] status;
    write_reg(OffsetSwitchEpoch, epoch + lead, {what, ", SWITCH_EPOCH"});
    apb(1'b1, OffsetSwitchCtrl, 32'h1, error, rdata);
    read_reg(OffsetSwitchStatus, status);
    if (expect_ok && (error || !status[0])) fail($sformatf("%s: arm refused, status %08h", what, status));
    if (!expect_ok && (!error || status[0] || !status[3] || status[6:4] != 3'(reason)))
      fail($sformatf("%s: arm answered %0d, status %08h, expected reason %0d", what, error, status,
                     reason));
    if (!expect_ok) write_reg(OffsetFaultStatus, 32'h1, "fault log clear");
  endtask

  task automatic region_tests();
    line_offset_t lines[MaxDomains][$];
    logic [31:0] status;
    int unsigned epoch_armed;

    // Peer lines: region 0 (pages 0x100 to 0x10F, domain 0) in sets 0, 5,
    // 0x3C1 and 0x3FF, region 5 (domain 1) three times in set 3, region 4
    // in domains 2 and 3, and lines of other pages or domains beside them
    lines[0] = '{22'h4000, 22'h4005, 22'h4405, 22'h43C1, 22'h43FF, 22'h8005};
    lines[1] = '{22'h4006, 22'h4007, 22'h40003, 22'h40403, 22'h40803, 22'h44003};
    lines[2] = '{22'h4C10, 22'h4C11, 22'h4CFF};
    lines[3] = '{22'h4105, 22'h4C20};
    link_status = '0;
    link_status.state = LC_LINK_UP;

    // Refusals of a start
    expect_refused(OffsetRegionRecall, 32'h109, "region 9 not valid");
    expect_refused(OffsetRegionRecall, 32'h102, "region 2 non-coherent");
    expect_refused(OffsetRegionRecall, 32'h101, "region 1 homed on the peer");
    expect_refused(OffsetRegionRecall, 32'h300, "start and release together");
    expect_status(1'b0, 1'b0, -1, "after the refusals");
    if (hold_valid) fail("hold after refused starts");

    @(negedge clk);
    refuse_percent = 0;
    open_max = 4000;
    start = 1'b1;
    start_req = '{op: LC_LBL_TAG_WRITE, index: 13'h020, wdata: 64'h0000_0000_0000_0100};
    start_old = '0;
    @(negedge clk);
    start = 1'b0;
    expect_refused(OffsetRegionRecall, 32'h100, "tag recall runs");
    while (busy) @(negedge clk);

    arm(22, 1'b1, 0, "plain arm");
    expect_refused(OffsetRegionRecall, 32'h100, "switch armed");
    expect_refused(OffsetRegionRecall, 32'h200, "release while armed");
    write_reg(OffsetSwitchCtrl, 32'h2, "disarm");

    write_reg(OffsetSfDrain, 32'h1, "drain bit of way 0");
    expect_refused(OffsetRegionRecall, 32'h100, "way drain active");
    write_reg(OffsetSfDrain, 32'h0, "drain bit cleared");

    // A region recall with refusals and long open lines, then the refusals
    // that it causes, then a release
    run_region(0, lines, 30, 300, "region 0");
    if (filter[0].size() != 2) fail($sformatf("%0d lines left in domain 0, expected 2", filter[0].size()));
    expect_refused(OffsetRegionRecall, 32'h104, "region recall holds");
    write_reg(OffsetTagIndex, 32'h020, "TAG_INDEX of a word of region 0");
    expect_refused(OffsetTagCmd, 32'h1, "tag write of a coherent word during a region recall");
    write_reg(OffsetRegionRecall, 32'h200, "release");
    @(negedge clk);
    if (hold_valid || region_busy) fail("release leaves the hold");
    expect_status(1'b0, 1'b0, 0, "released");

    // Three lines of region 5 in one set
    run_region(5, lines, 20, 100, "region 5");
    write_reg(OffsetRegionRecall, 32'h200, "release");

    // A release while the walk runs stops it
    region_domain = 2;
    write_reg(OffsetRegionRecall, 32'h104, "region 4, start");
    expect_refused(OffsetRegionRecall, 32'h104, "region recall runs");
    arm(22, 1'b0, 6, "arm while a region recall runs");
    repeat (500) @(negedge clk);
    write_reg(OffsetRegionRecall, 32'h200, "release during the walk");
    @(negedge clk);
    if (hold_valid || region_busy || walk.valid) fail("release during the walk leaves it running");
    repeat (20) @(negedge clk);
    if (find.found || offer_valid) fail("walk output after the release");

    // The arm needs a completed recall of a changed region, and the hold ends
    // at frame cycle 0 of the epoch
    write_reg(16'h1000 + OffsetRegion + 16'(16 * 4 + 8), 32'h8000_0081, "shadow region 4 to domain 3");
    arm(22, 1'b0, 6, "arm of a region change without a recall");
    run_region(4, lines, 0, 1, "region 4");
    write_reg(16'h1000 + OffsetRegion + 16'(16 * 3 + 8), 32'h8000_0041, "shadow region 3 to domain 2");
    arm(22, 1'b0, 6, "arm of a second changed region");
    write_reg(16'h1000 + OffsetRegion + 16'(16 * 3 + 8), 32'h8000_0081, "shadow region 3 back");
    repeat (3) @(negedge clk);
    arm(22, 1'b1, 0, "arm after the region recall");
    epoch_armed = switch_epoch;
    expect_refused(OffsetRegionRecall, 32'h100, "switch armed after a region recall");
    while (!(epoch == epoch_armed && frame_cycle == 0)) begin
      @(posedge clk);
      #0.1;
      if (!(epoch == epoch_armed && frame_cycle == 0) && !(hold_valid && region_done))
        fail($sformatf("hold ended in epoch %0d frame cycle %0d, switch at %0d", epoch, frame_cycle,
                       epoch_armed));
    end
    if (hold_valid || region_busy) fail("hold still up in frame cycle 0 of the switch epoch");
    expect_refused(OffsetRegionRecall, 32'h100, "switch busy");
    while (u_cfg.staging) @(negedge clk);
    read_reg(OffsetRecallStatus, status);
    if (status[2:1] != 2'b00 || status[19:16] != 4'd4)
      fail($sformatf("RECALL_STATUS reads %08h after the switch", status));
    if (cfg_tables.region[4].domain_mask != 4'b1000) fail("region 4 not switched");

    // A local switch, with the link down, ends the hold at its frame end
    link_status.state = LC_LINK_DOWN;
    write_reg(16'h1000 + OffsetRegion + 16'(16 * 4 + 8), 32'h8000_0041, "shadow region 4 to domain 2");
    run_region(4, lines, 0, 1, "region 4 of domain 3");
    write_reg(OffsetSwitchCtrl, 32'h4, "local switch");
    if (!region_done) fail("hold ended before the local switch");
    while (u_cfg.staging) @(negedge clk);
    @(negedge clk);
    if (hold_valid || region_busy) fail("hold still up after the local switch");
    if (cfg_tables.region[4].domain_mask != 4'b0100) fail("region 4 not switched back");
  endtask

  initial begin
    start = 1'b0;
    start_req = '0;
    start_old = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    link_status = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
    program_regions();

    run_recall(13'h020, 64'h0, 64'h00C8_0000_0000_C800, 0, 1, "two pages of domain 0");
    run_recall(13'h020, 64'h1122_3344_5566_7788, 64'h1122_3344_5566_7788, 0, 1, "no change");
    run_recall(13'h022, 64'h0, 64'hFFFF_FFFF_FFFF_FFFF, 0, 1, "homed on the peer");
    run_recall(13'h024, 64'h0, 64'hFFFF_FFFF_FFFF_FFFF, 0, 1, "non-coherent");
    run_recall(13'h026, 64'h0, 64'h0000_0000_0101_0000, 30, 300, "domain 2 with refusals");
    run_recall(13'h020, 64'h0, 64'h0000_0001_0000_0000, 50, 2000, "region behind region 0");
    run_recall(13'h021, 64'h0, 64'h0101_0101_0101_0101, 10, 50, "eight pages");
    region_tests();

    if (errors == 0) $display("TEST PASSED recall");
    else $display("TEST FAILED recall: %0d errors", errors);
    $finish;
  end

endmodule
