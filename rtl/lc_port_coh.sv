// Coherent requests of the cluster
//
// Every accepted request is classified in a fixed two-cycle pipeline shared by
// all domains. The port answers errors, evicts and write-backs of lines homed
// here itself, handing each such write-back to lc_home, and queues the rest for
// lc_trk, write-backs and evicts in a queue of their own that goes first. One
// answer leaves per response turn, the port's own first, then a response from
// lc_trk.

module lc_port_coh
  import lc_pkg::*;
  import lc_port_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type coh_req_t = lc_coh_req_t,
    parameter type coh_rsp_t = lc_coh_rsp_t,
    parameter type local_wb_t = lc_local_wb_t,
    parameter type coh_line_req_t = lc_coh_line_req_t,
    parameter type coh_line_rsp_t = lc_coh_line_rsp_t,
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic die_id_i,

    // Only the turn, its cycle and run are read, and of the tables the
    // window, regions, partitions and the response calendar
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_time_t time_i,
    input lc_tables_t tables_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic init_done_i,

    input  logic                      coh_req_valid_i,
    output logic                      coh_req_ready_o,
    input  coh_req_t                  coh_req_i,
    output logic     [MaxDomains-1:0] coh_req_can_accept_o,
    output logic                      coh_rsp_valid_o,
    input  logic                      coh_rsp_ready_i,
    output coh_rsp_t                  coh_rsp_o,

    // Write-backs of lines homed here, to lc_home
    output logic                                        local_wb_valid_o,
    output local_wb_t                                   local_wb_o,
    input  logic                                        local_wb_free_valid_i,
    input  domain_t                                     local_wb_free_domain_i,
    input  logic      [$clog2(LocalWriteBackSlots)-1:0] local_wb_free_slot_i,

    // Requests to lc_trk, offered in the domain's rotation cycle when lc_port
    // does not offer a line request there
    output logic          [MaxDomains-1:0] trk_cand_o,
    input  logic                           trk_take_i,
    output coh_line_req_t                  trk_req_o,

    // Responses from lc_trk, presented in the cycle before a response turn
    input  logic                           trk_rsp_valid_i,
    input  coh_line_rsp_t                  trk_rsp_i,
    output logic          [MaxDomains-1:0] trk_rsp_ready_o,
    output logic                           trk_delivered_o,

    // Write-backs and evicts to the peer that a snoop answer for a line must
    // wait for, as a count of the domain's releases sent (modulo 256)
    input  domain_t            answer_domain_i,
    input  line_offset_t       answer_line_i,
    output logic         [7:0] answer_releases_o,

    // Stall report
    output logic      fault_valid_o,
    output lc_fault_t fault_o
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned NumRegions = Cfg.region_entries;
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned WbSlotWidth = $clog2(LocalWriteBackSlots);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  // An answer may be issued in the cycle in which its age reaches its minimum.
  // Ages count from acceptance, so these give answers four and eight cycles on.
  localparam logic [2:0] MinAge = 3'd3;
  localparam logic [2:0] MinAgeWriteBack = 3'd7;
  localparam logic [2:0] AgeAtClassify = 3'd3;

  typedef logic [CohTagWidth-1:0] tag_t;
  typedef logic [WbSlotWidth-1:0] wb_slot_t;

  typedef struct packed {
    lc_coh_op_e           op;
    tag_t                 tag;
    logic [AddrWidth-1:0] addr;
    part_id_t             pid;
    domain_t              domain;
  } request_t;

  typedef struct packed {
    lc_coh_op_e            op;
    tag_t                  tag;
    line_offset_t          line;
    part_id_t              pid;
    domain_t               domain;
    logic                  in_window;
    logic                  partition_ok;
    logic [NumRegions-1:0] hit;
    logic [NumRegions-1:0] coherent;
    logic [NumRegions-1:0] allowed;
    logic [NumRegions-1:0] remote;
  } match_t;

  typedef struct packed {
    tag_t         tag;
    part_id_t     pid;
    line_offset_t line;
    lc_resp_e     resp;
    logic         write_back;
  } answer_t;

  typedef struct packed {
    lc_coh_op_e   op;
    tag_t         tag;
    line_offset_t line;
    part_id_t     pid;
    logic         remote;
    logic [7:0]   number;
  } tracked_t;

  domain_t request_domain_now;
  logic accept;

  assign request_domain_now = request_domain(tables_i, coh_req_i.pid, Cfg.partition_entries);
  assign coh_req_ready_o = coh_req_can_accept_o[request_domain_now];
  assign accept = coh_req_valid_i && coh_req_ready_o;

  // Request capture
  request_t request_d;
  request_t request_q;
  logic request_valid_q;

  always_comb begin
    request_d.op     = coh_req_i.op;
    request_d.tag    = coh_req_i.tag;
    request_d.addr   = coh_req_i.addr;
    request_d.pid    = coh_req_i.pid;
    request_d.domain = request_domain_now;
  end

  lc_port_stage #(
      .data_t(request_t)
  ) u_request_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(accept),
      .data_i (request_d),
      .valid_o(request_valid_q),
      .data_o (request_q)
  );

  // Region compare
  match_t match_d;
  match_t match_q;
  logic match_valid_q;
  // The other classes and the entries past NumRegions are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  region_match_t regions;
  /* verilator lint_on UNUSEDSIGNAL */

  assign regions = region_match(
      tables_i, request_q.addr, request_q.pid, request_q.domain, die_id_i, Cfg.partition_entries
  );

  always_comb begin
    match_d.op = request_q.op;
    match_d.tag = request_q.tag;
    match_d.line = request_q.addr[WindowOffsetWidth-1-:LineOffsetWidth];
    match_d.pid = request_q.pid;
    match_d.domain = request_q.domain;
    match_d.in_window = regions.in_window;
    match_d.partition_ok = regions.partition_ok;
    match_d.hit = regions.hit[NumRegions-1:0];
    match_d.coherent = regions.coherent[NumRegions-1:0];
    match_d.allowed = regions.allowed[NumRegions-1:0];
    match_d.remote = regions.remote[NumRegions-1:0];
  end

  lc_port_stage #(
      .data_t(match_t)
  ) u_match_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(request_valid_q),
      .data_i (match_d),
      .valid_o(match_valid_q),
      .data_o (match_q)
  );

  // Priority pick and the port's answer
  logic [NumRegions-1:0] select;
  logic op_known;
  logic local_home;
  logic class_write_back;
  logic class_port;
  lc_resp_e class_err;
  answer_t class_answer;
  tracked_t class_tracked;

  always_comb begin
    logic lower;
    lower = 1'b0;
    for (int r = 0; r < NumRegions; r++) begin
      select[r] = match_q.hit[r] && !lower;
      lower = lower || match_q.hit[r];
    end
  end

  assign op_known = match_q.op inside {LC_COH_RD_SHARED, LC_COH_RD_UNIQUE, LC_COH_CLEAN_UNIQUE,
                                       LC_COH_WRITE_BACK, LC_COH_EVICT};
  assign local_home = !(|(select & match_q.remote));

  always_comb begin
    if (!op_known) class_err = LC_RESP_SLVERR;
    else if (!match_q.in_window || !(|match_q.hit)) class_err = LC_RESP_DECERR;
    else if (!match_q.partition_ok || !(|(select & match_q.coherent)) ||
             !(|(select & match_q.allowed)))
      class_err = LC_RESP_SLVERR;
    else class_err = LC_RESP_OKAY;
  end

  // Write-backs and evicts of lines homed here end at the port
  assign class_write_back = class_err == LC_RESP_OKAY && local_home &&
      match_q.op == LC_COH_WRITE_BACK;
  assign class_port = class_err != LC_RESP_OKAY ||
      (local_home && match_q.op inside {LC_COH_WRITE_BACK, LC_COH_EVICT});

  always_comb begin
    class_answer.tag = match_q.tag;
    class_answer.pid = match_q.pid;
    class_answer.line = match_q.line;
    class_answer.write_back = class_write_back;
    class_answer.resp = class_err;
    class_tracked.op = match_q.op;
    class_tracked.tag = match_q.tag;
    class_tracked.line = match_q.line;
    class_tracked.pid = match_q.pid;
    class_tracked.remote = !local_home;
    class_tracked.number = '0;
  end

  // Decision in the last cycle before each response turn
  logic [TurnIndexWidth-1:0] next_turn;
  domain_t next_owner;
  logic decide;
  logic out_free;

  assign next_turn = (32'(time_i.turn) == Cfg.home_turns - 1) ? '0 : time_i.turn + 1'b1;
  assign next_owner = tables_i.rsp_owner[next_turn];
  assign decide = time_i.run && time_i.turn_cycle == 2'd3;
  assign out_free = !coh_rsp_valid_o || coh_rsp_ready_i;

  domain_t rotation_domain;

  assign rotation_domain = time_i.turn_cycle;

  answer_t [MaxDomains-1:0] head;
  tracked_t [MaxDomains-1:0] trk_head;
  logic [MaxDomains-1:0][7:0] answer_releases;
  logic [MaxDomains-1:0] trk_take;
  logic [MaxDomains-1:0] issue;
  logic [MaxDomains-1:0] handover;
  wb_slot_t [MaxDomains-1:0] handover_slot;
  line_offset_t [MaxDomains-1:0] wb_line;
  part_id_t [MaxDomains-1:0] wb_pid;
  line_data_t [MaxDomains-1:0] wb_data;

  for (genvar d = 0; d < MaxDomains; d++) begin : g_domain
    if (d < NumDomains) begin : g_used
      answer_t answer_q[Depth];
      logic [2:0] age_q[Depth];
      logic handed_q[Depth];
      logic [PtrWidth-1:0] write_q;
      logic [PtrWidth-1:0] read_q;
      logic [CountWidth-1:0] queued_q;
      logic [CountWidth-1:0] fill_q;
      logic push;
      logic enqueue;
      logic head_ready;
      logic [2:0] head_min_age;

      // Requests for lc_trk
      tracked_t tracked_q[Depth];
      logic [PtrWidth-1:0] trk_write_q;
      logic [PtrWidth-1:0] trk_read_q;
      logic [CountWidth-1:0] trk_fill_q;
      logic trk_enqueue;
      logic [7:0] release_count_q;

      // Write-backs and evicts to the peer, numbered in classification order
      tracked_t release_q[Depth];
      logic [Depth-1:0] release_valid_q;
      logic [PtrWidth-1:0] release_write_q;
      logic [PtrWidth-1:0] release_read_q;
      logic [CountWidth-1:0] release_fill_q;
      logic [7:0] release_taken_q;
      logic release_enqueue;
      logic release_first;
      logic [Depth-1:0] release_match;

      // Write-back line held from acceptance to hand-over, and the home's slots
      logic wb_busy_q;
      logic wb_pending_q;
      logic [PtrWidth-1:0] wb_index_q;
      line_offset_t wb_line_q;
      part_id_t wb_pid_q;
      line_data_t wb_data_q;
      logic [LocalWriteBackSlots-1:0] slot_busy_q;
      logic wb_accept;
      logic slot_free;

      assign push = accept && request_domain_now == domain_t'(d);
      assign enqueue = match_valid_q && match_q.domain == domain_t'(d) && class_port;
      assign trk_enqueue = match_valid_q && match_q.domain == domain_t'(d) && !class_port &&
          !(match_q.op inside {LC_COH_WRITE_BACK, LC_COH_EVICT});
      assign release_enqueue = match_valid_q && match_q.domain == domain_t'(d) && !class_port &&
          match_q.op inside {LC_COH_WRITE_BACK, LC_COH_EVICT};
      assign wb_accept = push && coh_req_i.op == LC_COH_WRITE_BACK;
      assign slot_free = slot_busy_q != '1;

      assign head_min_age = answer_q[read_q].write_back ? MinAgeWriteBack : MinAge;
      assign head_ready = (queued_q != '0) && (age_q[read_q] >= head_min_age) &&
          (!answer_q[read_q].write_back || handed_q[read_q]);
      assign issue[d] = decide && next_owner == domain_t'(d) && head_ready && out_free;
      assign head[d] = answer_q[read_q];
      assign coh_req_can_accept_o[d] = init_done_i && (fill_q < CountWidth'(Depth)) &&
          !wb_busy_q && slot_free;

      // Releases go first. A read that waits for a tracker must not hold back
      // a write-back that a snoop answer waits for.
      assign release_first = release_fill_q != '0;
      assign trk_cand_o[d] = trk_fill_q != '0 || release_first;
      assign trk_head[d] = release_first ? release_q[release_read_q] : tracked_q[trk_read_q];
      assign trk_take[d] = trk_take_i && rotation_domain == domain_t'(d);

      // An answer waits for every release already handed to lc_trk, and for a
      // release of its own line still queued here. Releases of other lines
      // still queued here may wait for a tracker, so the answer passes them.
      always_comb begin
        answer_releases[d] = release_taken_q;
        for (int i = 0; i < Depth; i++) begin
          release_match[i] = release_valid_q[i] && release_q[i].line == answer_line_i;
          if (release_match[i]) answer_releases[d] = release_q[i].number;
        end
      end

      assign handover[d] = time_i.run && time_i.turn_cycle == domain_t'(d) && wb_pending_q;
      assign wb_line[d]  = wb_line_q;
      assign wb_pid[d]   = wb_pid_q;
      assign wb_data[d]  = wb_data_q;

      always_comb begin
        handover_slot[d] = '0;
        for (int s = LocalWriteBackSlots - 1; s >= 0; s--)
        if (!slot_busy_q[s]) handover_slot[d] = wb_slot_t'(s);
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          for (int i = 0; i < Depth; i++) begin
            answer_q[i] <= '0;
            age_q[i] <= '0;
            handed_q[i] <= 1'b0;
            tracked_q[i] <= '0;
          end
          write_q         <= '0;
          read_q          <= '0;
          queued_q        <= '0;
          fill_q          <= '0;
          trk_write_q     <= '0;
          trk_read_q      <= '0;
          trk_fill_q      <= '0;
          release_count_q <= '0;
        end else begin
          for (int i = 0; i < Depth; i++) begin
            if (enqueue && write_q == PtrWidth'(i)) age_q[i] <= AgeAtClassify;
            else if (age_q[i] != MinAgeWriteBack) age_q[i] <= age_q[i] + 1'b1;
          end
          if (enqueue) begin
            answer_q[write_q] <= class_answer;
            handed_q[write_q] <= 1'b0;
            write_q <= (write_q == LastPtr) ? '0 : write_q + 1'b1;
          end
          if (handover[d]) handed_q[wb_index_q] <= 1'b1;
          if (issue[d]) read_q <= (read_q == LastPtr) ? '0 : read_q + 1'b1;
          if (enqueue && !issue[d]) queued_q <= queued_q + 1'b1;
          else if (!enqueue && issue[d]) queued_q <= queued_q - 1'b1;

          if (release_enqueue) release_count_q <= release_count_q + 1'b1;
          if (trk_enqueue) begin
            tracked_q[trk_write_q] <= class_tracked;
            trk_write_q <= (trk_write_q == LastPtr) ? '0 : trk_write_q + 1'b1;
          end
          if (trk_take[d] && !release_first)
            trk_read_q <= (trk_read_q == LastPtr) ? '0 : trk_read_q + 1'b1;
          if (trk_enqueue && !(trk_take[d] && !release_first)) trk_fill_q <= trk_fill_q + 1'b1;
          else if (!trk_enqueue && trk_take[d] && !release_first) trk_fill_q <= trk_fill_q - 1'b1;

          // A request leaves the count when answered here or taken by lc_trk
          fill_q <= fill_q + CountWidth'(push) - CountWidth'(issue[d]) - CountWidth'(trk_take[d]);
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          for (int i = 0; i < Depth; i++) release_q[i] <= '0;
          release_valid_q <= '0;
          release_write_q <= '0;
          release_read_q  <= '0;
          release_fill_q  <= '0;
          release_taken_q <= '0;
        end else begin
          if (release_enqueue) begin
            release_q[release_write_q] <= '{
                op: class_tracked.op,
                tag: class_tracked.tag,
                line: class_tracked.line,
                pid: class_tracked.pid,
                remote: class_tracked.remote,
                number: release_count_q + 1'b1
            };
            release_valid_q[release_write_q] <= 1'b1;
            release_write_q <= (release_write_q == LastPtr) ? '0 : release_write_q + 1'b1;
          end
          if (trk_take[d] && release_first) begin
            release_valid_q[release_read_q] <= 1'b0;
            release_read_q <= (release_read_q == LastPtr) ? '0 : release_read_q + 1'b1;
            release_taken_q <= release_taken_q + 1'b1;
          end
          if (release_enqueue && !(trk_take[d] && release_first))
            release_fill_q <= release_fill_q + 1'b1;
          else if (!release_enqueue && trk_take[d] && release_first)
            release_fill_q <= release_fill_q - 1'b1;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wb_busy_q    <= 1'b0;
          wb_pending_q <= 1'b0;
          wb_index_q   <= '0;
          wb_line_q    <= '0;
          wb_pid_q     <= '0;
          wb_data_q    <= '0;
          slot_busy_q  <= '0;
        end else begin
          if (wb_accept) begin
            wb_busy_q <= 1'b1;
            wb_line_q <= coh_req_i.addr[WindowOffsetWidth-1-:LineOffsetWidth];
            wb_pid_q  <= coh_req_i.pid;
            wb_data_q <= coh_req_i.data;
          end
          if (enqueue && match_q.op == LC_COH_WRITE_BACK) begin
            if (class_write_back) begin
              wb_pending_q <= 1'b1;
              wb_index_q   <= write_q;
            end else begin
              wb_busy_q <= 1'b0;
            end
          end
          if (handover[d]) begin
            wb_busy_q <= 1'b0;
            wb_pending_q <= 1'b0;
          end
          if (trk_take[d] && trk_head[d].op == LC_COH_WRITE_BACK) wb_busy_q <= 1'b0;
          for (int s = 0; s < LocalWriteBackSlots; s++) begin
            if (handover[d] && handover_slot[d] == wb_slot_t'(s)) slot_busy_q[s] <= 1'b1;
            else if (local_wb_free_valid_i && local_wb_free_domain_i == domain_t'(d) &&
                     local_wb_free_slot_i == wb_slot_t'(s))
              slot_busy_q[s] <= 1'b0;
          end
        end
      end

`ifndef SYNTHESIS
      a_slot_free_known :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          local_wb_free_valid_i && local_wb_free_domain_i == domain_t'(d) |->
          slot_busy_q[local_wb_free_slot_i])
      else $error("lc_port_coh: home freed a write-back slot that was not in use");

      a_handover_slot :
      assert property (@(posedge clk_i) disable iff (!rst_ni) handover[d] |-> slot_free)
      else $error("lc_port_coh: write-back handed over without a free slot");

      a_queue_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          queued_q + trk_fill_q + release_fill_q <= fill_q)
      else $error("lc_port_coh: more requests queued than accepted");

      a_take_queued :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          trk_take[d] |-> trk_fill_q != '0 || release_first)
      else $error("lc_port_coh: lc_trk took a request from an empty queue");

      a_release_line_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(release_match))
      else $error("lc_port_coh: two queued releases of one line");
`endif
    end else begin : g_unused
      assign issue[d] = 1'b0;
      assign head[d] = '0;
      assign trk_cand_o[d] = 1'b0;
      assign answer_releases[d] = '0;
      assign trk_head[d] = '0;
      assign trk_take[d] = 1'b0;
      assign handover[d] = 1'b0;
      assign handover_slot[d] = '0;
      assign wb_line[d] = '0;
      assign wb_pid[d] = '0;
      assign wb_data[d] = '0;
      assign coh_req_can_accept_o[d] = 1'b0;
    end
  end

  assign answer_releases_o = answer_releases[answer_domain_i];

  // Request to lc_trk in the domain's rotation cycle
  always_comb begin
    trk_req_o = '0;
    trk_req_o.domain = rotation_domain;
    trk_req_o.op = trk_head[rotation_domain].op;
    trk_req_o.tag = trk_head[rotation_domain].tag;
    trk_req_o.line = trk_head[rotation_domain].line;
    trk_req_o.pid = trk_head[rotation_domain].pid;
    trk_req_o.remote = trk_head[rotation_domain].remote;
    trk_req_o.err = LC_RESP_OKAY;
    if (trk_head[rotation_domain].op == LC_COH_WRITE_BACK)
      trk_req_o.data = wb_data[rotation_domain];
  end

  // Write-back hand-over in the domain's rotation cycle
  assign local_wb_valid_o = handover[rotation_domain];

  always_comb begin
    local_wb_o = '0;
    local_wb_o.domain = rotation_domain;
    local_wb_o.slot = handover_slot[rotation_domain];
    local_wb_o.line = wb_line[rotation_domain];
    local_wb_o.pid = wb_pid[rotation_domain];
    local_wb_o.data = wb_data[rotation_domain];
  end

  // Response register and the request behind it. lc_trk may fill a turn that
  // has no answer of the port's own.
  domain_t rsp_domain_q;
  part_id_t rsp_pid_q;
  line_offset_t rsp_line_q;
  logic rsp_from_trk_q;
  logic trk_load;

  for (genvar d = 0; d < MaxDomains; d++) begin : g_trk_ready
    assign trk_rsp_ready_o[d] = decide && next_owner == domain_t'(d) && out_free && !issue[d];
  end

  assign trk_load = trk_rsp_valid_i && trk_rsp_ready_o[trk_rsp_i.domain];
  assign trk_delivered_o = coh_rsp_valid_o && coh_rsp_ready_i && rsp_from_trk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_rsp_valid_o <= 1'b0;
      coh_rsp_o       <= '0;
      rsp_domain_q    <= '0;
      rsp_pid_q       <= '0;
      rsp_line_q      <= '0;
      rsp_from_trk_q  <= 1'b0;
    end else if (|issue) begin
      coh_rsp_valid_o    <= 1'b1;
      coh_rsp_o          <= '0;
      coh_rsp_o.tag      <= head[next_owner].tag;
      coh_rsp_o.resp     <= head[next_owner].resp;
      coh_rsp_o.state    <= LC_MESI_I;
      coh_rsp_o.has_data <= 1'b0;
      rsp_domain_q       <= next_owner;
      rsp_pid_q          <= head[next_owner].pid;
      rsp_line_q         <= head[next_owner].line;
      rsp_from_trk_q     <= 1'b0;
    end else if (trk_load) begin
      coh_rsp_valid_o    <= 1'b1;
      coh_rsp_o          <= '0;
      coh_rsp_o.tag      <= trk_rsp_i.tag;
      coh_rsp_o.resp     <= trk_rsp_i.resp;
      coh_rsp_o.state    <= trk_rsp_i.state;
      coh_rsp_o.has_data <= trk_rsp_i.has_data;
      coh_rsp_o.data     <= trk_rsp_i.data;
      rsp_domain_q       <= trk_rsp_i.domain;
      rsp_pid_q          <= trk_rsp_i.pid;
      rsp_line_q         <= trk_rsp_i.line;
      rsp_from_trk_q     <= 1'b1;
    end else if (coh_rsp_ready_i) begin
      coh_rsp_valid_o <= 1'b0;
    end
  end

  // One fault per run of stall cycles
  lc_port_stall u_stall (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (coh_rsp_valid_o),
      .ready_i      (coh_rsp_ready_i),
      .domain_i     (rsp_domain_q),
      .pid_i        (rsp_pid_q),
      .line_i       (rsp_line_q),
      .fault_valid_o(fault_valid_o),
      .fault_o      (fault_o)
  );

`ifndef SYNTHESIS
  logic stall;
  logic stall_seen_q;

  assign stall = coh_rsp_valid_o && !coh_rsp_ready_i;

  // After a stall the held answer leaves late, so the turn check stops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stall_seen_q <= 1'b0;
    else if (stall) stall_seen_q <= 1'b1;
  end

  a_one_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(issue))
  else $error("lc_port_coh: two answers in one turn");

  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_rsp_valid_o && !coh_rsp_ready_i |=> coh_rsp_valid_o && $stable(
      coh_rsp_o
  ))
  else $error("lc_port_coh: response changed before it was taken");

  // A queued answer waits while the register is held, so nothing is overwritten
  a_rsp_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stall |-> !(|issue))
  else $error("lc_port_coh: answer issued over a held one");

  a_rsp_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_rsp_valid_o && !stall_seen_q |->
      tables_i.rsp_owner[time_i.turn] == rsp_domain_q && time_i.turn_cycle == '0)
  else $error("lc_port_coh: response outside the first cycle of its domain's turn");

  a_ready_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coh_req_ready_o |-> init_done_i)
  else $error("lc_port_coh: request accepted before initialization");

  a_trk_rsp_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_rsp_valid_i |-> decide && trk_rsp_i.domain == next_owner)
  else $error("lc_port_coh: lc_trk response outside the cycle before its response turn");

  a_trk_rsp_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_rsp_valid_i && !trk_rsp_i.has_data |-> trk_rsp_i.data == '0)
  else $error("lc_port_coh: lc_trk response without data carries data");

  a_wb_rotation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      local_wb_valid_o |-> time_i.run && time_i.turn_cycle == local_wb_o.domain)
  else $error("lc_port_coh: write-back handed over outside its domain's rotation cycle");
`endif

endmodule
