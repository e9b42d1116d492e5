// Burst classification and first line plan for one address channel
//
// Every accepted AR or AW passes three registered stages at a fixed latency,
// so bursts of different domains never wait for each other. The first stage
// holds the request, the second compares its page against all region entries
// in parallel and walks its first four beats, and the third picks the
// lowest-numbered matching region and decides the response and the first line.
// A burst in a semaphore region is one operation when it is a single beat in
// an operation lane, and its home follows the semaphore number.

module lc_port_classify
  import lc_pkg::*;
  import lc_port_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter bit IsWrite = 1'b0
) (
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic die_id_i,

    // Only the window base, the regions and the partitions are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_tables_t tables_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                      valid_i,
    input domain_t                   domain_i,
    input logic     [AxiIdWidth-1:0] id_i,
    input logic     [ AddrWidth-1:0] addr_i,
    input logic     [  LenWidth-1:0] len_i,
    input logic     [ SizeWidth-1:0] size_i,
    input logic     [           1:0] burst_i,
    input logic     [           2:0] prot_i,
    input part_id_t                  pid_i,

    output logic   valid_o,
    output burst_t burst_o
);

  localparam int unsigned NumRegions = Cfg.region_entries;

  typedef struct packed {
    domain_t               domain;
    logic [AxiIdWidth-1:0] id;
    logic [AddrWidth-1:0]  addr;
    logic [LenWidth-1:0]   len;
    logic [SizeWidth-1:0]  size;
    logic [1:0]            burst;
    logic [2:0]            prot;
    part_id_t              pid;
  } request_t;

  typedef struct packed {
    domain_t               domain;
    logic [AxiIdWidth-1:0] id;
    logic [PageWidth-1:0]  page;
    part_id_t              pid;
    logic [2:0]            prot;
    logic                  in_window;
    logic                  partition_ok;
    logic [NumRegions-1:0] hit;
    logic [NumRegions-1:0] noncoherent;
    logic [NumRegions-1:0] allowed;
    logic [NumRegions-1:0] remote;
    logic [NumRegions-1:0] semaphore;
    logic                  sem_shape_ok;
    logic                  sem_remote;
    walk_t                 walk;
    beat_plan_t            plan;
  } match_t;

  // Request capture
  request_t request_d;
  request_t request_q;
  logic     request_valid_q;

  always_comb begin
    request_d.domain = domain_i;
    request_d.id     = id_i;
    request_d.addr   = addr_i;
    request_d.len    = len_i;
    request_d.size   = size_i;
    request_d.burst  = burst_i;
    request_d.prot   = prot_i;
    request_d.pid    = pid_i;
  end

  lc_port_stage #(
      .data_t(request_t)
  ) u_request_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (request_d),
      .valid_o(request_valid_q),
      .data_o (request_q)
  );

  // Region compare and first beats
  match_t match_d;
  match_t match_q;
  logic match_valid_q;
  logic [PageWidth-1:0] page;
  // The coherent class and the entries past NumRegions are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  region_match_t regions;
  /* verilator lint_on UNUSEDSIGNAL */

  assign page = request_q.addr[WindowOffsetWidth-1-:PageWidth];
  assign regions = region_match(
      tables_i, request_q.addr, request_q.pid, request_q.domain, die_id_i, Cfg.partition_entries
  );

  always_comb begin
    match_d.domain = request_q.domain;
    match_d.id = request_q.id;
    match_d.page = page;
    match_d.pid = request_q.pid;
    match_d.prot = request_q.prot;
    match_d.in_window = regions.in_window;
    match_d.partition_ok = regions.partition_ok;
    match_d.hit = regions.hit[NumRegions-1:0];
    match_d.noncoherent = regions.noncoherent[NumRegions-1:0];
    match_d.allowed = regions.allowed[NumRegions-1:0];
    match_d.remote = regions.remote[NumRegions-1:0];
    match_d.semaphore = regions.semaphore[NumRegions-1:0];

    // Reads in lane 0, writes in lanes 0 and 1, one beat only
    match_d.sem_shape_ok = request_q.len == '0 &&
        (IsWrite ? !request_q.addr[5] : request_q.addr[5:4] == 2'd0);
    match_d.sem_remote = request_q.addr[11] != die_id_i;
    match_d.walk = burst_walk(request_q.len, request_q.size, request_q.burst);
    match_d.plan = plan_beats(request_q.addr[PageAddrWidth-1:0], request_q.len, match_d.walk);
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

  // Priority pick and response
  logic [NumRegions-1:0] select;
  logic any_hit;
  logic select_noncoherent;
  logic select_allowed;
  logic select_remote;
  logic select_semaphore;
  logic select_served;
  lc_resp_e err;

  always_comb begin
    logic lower;
    lower = 1'b0;
    for (int r = 0; r < NumRegions; r++) begin
      select[r] = match_q.hit[r] && !lower;
      lower = lower || match_q.hit[r];
    end
  end

  assign any_hit = |match_q.hit;
  assign select_noncoherent = |(select & match_q.noncoherent);
  assign select_allowed = |(select & match_q.allowed);
  assign select_remote = |(select & match_q.remote);
  assign select_semaphore = |(select & match_q.semaphore);
  assign select_served = select_noncoherent || (select_semaphore && match_q.sem_shape_ok);

  always_comb begin
    if (!match_q.in_window || !any_hit) err = LC_RESP_DECERR;
    else if (!match_q.partition_ok || !select_served || !select_allowed) err = LC_RESP_SLVERR;
    else err = LC_RESP_OKAY;
  end

  assign valid_o = match_valid_q;

  always_comb begin
    burst_o.domain = match_q.domain;
    burst_o.id = match_q.id;
    burst_o.page = match_q.page;
    burst_o.pid = match_q.pid;
    burst_o.prot = match_q.prot;
    burst_o.remote = (err == LC_RESP_OKAY) &&
        (select_semaphore ? match_q.sem_remote : select_remote);
    burst_o.err = err;
    burst_o.sem = (err == LC_RESP_OKAY) && select_semaphore;
    burst_o.walk = match_q.walk;
    burst_o.first = plan_line(match_q.plan);
  end

`ifndef SYNTHESIS
  a_one_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $onehot0(select))
  else $error("lc_port_classify: more than one region selected");

  a_select_lowest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && any_hit |-> (select & match_q.hit) == (match_q.hit & ~(match_q.hit - 1'b1)))
  else $error("lc_port_classify: region pick is not the lowest match");

  a_semaphore_single_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && burst_o.sem |-> burst_o.first.last && burst_o.first.beats == 3'd1 &&
          burst_o.err == LC_RESP_OKAY)
  else $error("lc_port_classify: semaphore operation longer than one beat");
`endif

endmodule
