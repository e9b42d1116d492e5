// Tracker allocation
//
// A pick per domain finds its lowest free tracker in the cycle after the
// domain's rotation cycle, and a second pick from the top tells whether a
// spare one is left. The registered results drive req_ready_o in the domain's
// next rotation cycle, where a line request or a coherent request takes the
// picked tracker. Groups being drained are left out of the pick.

module lc_trk_alloc
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type line_req_t = lc_line_req_t,
    parameter type coh_line_req_t = lc_coh_line_req_t,
    localparam int unsigned NumTrackers = Cfg.num_trackers,
    localparam int unsigned IndexWidth = (NumTrackers > 1) ? $clog2(NumTrackers) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Only the rotation fields of the time base and the ownership and drain
    // tables are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_time_t time_i,
    input lc_tables_t tables_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Owner and free flag of every tracker
    input domain_t [NumTrackers-1:0] tracker_domain_i,
    input logic    [NumTrackers-1:0] free_i,

    // Line and coherent requests from lc_port
    input  logic                           req_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_req_t                      req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [MaxDomains-1:0] req_ready_o,
    output logic          [MaxDomains-1:0] req_spare_o,
    input  logic                           coh_req_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  coh_line_req_t                  coh_req_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [MaxGroups-1:0] group_drained_o,

    // The allocation and its fields, and a snoop answer, which takes no tracker
    output logic                          alloc_o,
    output domain_t                       alloc_domain_o,
    output logic         [IndexWidth-1:0] alloc_index_o,
    output logic                          alloc_ok_o,
    output logic                          alloc_coh_o,
    output logic                          alloc_write_o,
    output logic                          alloc_remote_o,
    output lc_resp_e                      alloc_err_o,
    output line_offset_t                  alloc_line_o,
    output part_id_t                      alloc_pid_o,
    output logic         [           2:0] alloc_prot_o,
    output line_mask_t                    alloc_mask_o,
    output line_data_t                    alloc_data_o,
    output lc_sem_op_e                    alloc_sem_op_o,
    output logic                          answer_o
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned GroupSize = Cfg.tracker_group;
  localparam int unsigned DomainListWidth = (NumDomains > 1) ? $clog2(NumDomains) : 1;
  localparam logic [TurnCycleWidth-1:0] LastCycle = TurnCycleWidth'(Cfg.turn_cycles - 1);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [DomainListWidth-1:0] domain_list_t;

  function automatic logic domain_live(domain_t domain);
    return int'(domain) < int'(NumDomains);
  endfunction

  // Pick domain, the one whose rotation cycle has just passed
  logic [TurnCycleWidth-1:0] cycle_prev;
  domain_t pick_domain;
  logic pick_active;

  assign cycle_prev  = (time_i.turn_cycle == '0) ? LastCycle : time_i.turn_cycle - 1'b1;
  assign pick_domain = domain_t'(cycle_prev);
  assign pick_active = domain_live(pick_domain);

  // Free tracker pick, one domain per cycle, the cycle after its allocation
  logic [NumTrackers-1:0] pick_request;
  logic pick_found;
  index_t pick_index;
  logic [NumDomains-1:0] pick_valid_q;
  index_t [NumDomains-1:0] pick_index_q;
  logic [NumDomains-1:0] pick_spare_q;
  logic [NumTrackers-1:0] pick_request_reversed;
  logic pick_high_found;
  index_t pick_high_reversed;
  logic pick_spare;

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      pick_request[t] = free_i[t] && (tracker_domain_i[t] == pick_domain) &&
          !tables_i.group_drain[t/GroupSize];
    end
  end

  lc_trk_pick #(
      .Width(NumTrackers)
  ) u_pick (
      .request_i(pick_request),
      .valid_o  (pick_found),
      .index_o  (pick_index)
  );

  // The highest free tracker differs from the lowest when two are free
  assign pick_request_reversed = {<<{pick_request}};

  lc_trk_pick #(
      .Width(NumTrackers)
  ) u_pick_high (
      .request_i(pick_request_reversed),
      .valid_o  (pick_high_found),
      .index_o  (pick_high_reversed)
  );

  assign pick_spare = pick_high_found &&
      (pick_index != index_t'(NumTrackers - 1) - pick_high_reversed);

  always_comb begin
    req_ready_o = '0;
    req_spare_o = '0;
    for (int d = 0; d < NumDomains; d++) begin
      req_ready_o[d] = pick_valid_q[d] && time_i.run && (time_i.turn_cycle == TurnCycleWidth'(d));
      req_spare_o[d] = pick_spare_q[d];
    end
  end

  // lc_port offers a line request or a coherent request in a rotation cycle,
  // never both
  logic alloc;
  domain_t alloc_domain;
  index_t alloc_index;
  logic alloc_ok;
  logic alloc_coh;
  logic alloc_write;
  logic alloc_remote;
  lc_resp_e alloc_err;
  line_offset_t alloc_line;
  part_id_t alloc_pid;
  logic [2:0] alloc_prot;
  line_mask_t alloc_mask;
  line_data_t alloc_data;

  logic coh_answer;

  assign coh_answer = coh_req_valid_i && coh_req_i.answer;
  assign alloc_coh = coh_req_valid_i && !coh_req_i.answer;
  assign alloc_domain = alloc_coh ? coh_req_i.domain : req_i.domain;
  assign alloc = (req_valid_i || alloc_coh) && req_ready_o[alloc_domain];
  assign alloc_index = pick_index_q[domain_list_t'(alloc_domain)];
  assign alloc_ok = (alloc_err == LC_RESP_OKAY);

  always_comb begin
    if (alloc_coh) begin
      alloc_write = coh_req_i.op == LC_COH_WRITE_BACK;
      alloc_remote = coh_req_i.remote;
      alloc_err = coh_req_i.err;
      alloc_line = coh_req_i.line;
      alloc_pid = coh_req_i.pid;
      alloc_prot = '0;
      alloc_mask = alloc_write ? '1 : '0;
      alloc_data = coh_req_i.data;
    end else begin
      alloc_write = req_i.write;
      alloc_remote = req_i.remote;
      alloc_err = req_i.err;
      alloc_line = req_i.line;
      alloc_pid = req_i.pid;
      alloc_prot = req_i.prot;
      alloc_mask = req_i.mask;
      alloc_data = req_i.data;
    end
  end

  // Semaphore operation from the direction and the lane of the single beat
  lc_sem_op_e alloc_sem_op;

  always_comb begin
    if (!req_i.write) alloc_sem_op = LC_SEM_ACQUIRE;
    else if (req_i.lane[0] == 2'd0) alloc_sem_op = LC_SEM_RELEASE;
    else if (req_i.data[DataWidth]) alloc_sem_op = LC_SEM_SUBSCRIBE;
    else alloc_sem_op = LC_SEM_UNSUBSCRIBE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= '0;
      pick_index_q <= '0;
      pick_spare_q <= '0;
    end else begin
      if (alloc) begin
        pick_valid_q[domain_list_t'(alloc_domain)] <= 1'b0;
        pick_spare_q[domain_list_t'(alloc_domain)] <= 1'b0;
      end
      if (pick_active) begin
        pick_valid_q[domain_list_t'(pick_domain)] <= pick_found;
        pick_index_q[domain_list_t'(pick_domain)] <= pick_index;
        pick_spare_q[domain_list_t'(pick_domain)] <= pick_spare;
      end
    end
  end

  // Drained groups
  logic [MaxGroups-1:0] group_drained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_drained_q <= '0;
    end else begin
      for (int g = 0; g < MaxGroups; g++) begin
        group_drained_q[g] <= 1'b0;
        if (g * GroupSize < NumTrackers) begin
          group_drained_q[g] <= tables_i.group_drain[g];
          for (int t = g * GroupSize; t < (g + 1) * GroupSize && t < NumTrackers; t++) begin
            if (!free_i[t]) group_drained_q[g] <= 1'b0;
          end
        end
      end
    end
  end

  assign group_drained_o = group_drained_q;

  // Outputs
  assign alloc_o = alloc;
  assign alloc_domain_o = alloc_domain;
  assign alloc_index_o = alloc_index;
  assign alloc_ok_o = alloc_ok;
  assign alloc_coh_o = alloc_coh;
  assign alloc_write_o = alloc_write;
  assign alloc_remote_o = alloc_remote;
  assign alloc_err_o = alloc_err;
  assign alloc_line_o = alloc_line;
  assign alloc_pid_o = alloc_pid;
  assign alloc_prot_o = alloc_prot;
  assign alloc_mask_o = alloc_mask;
  assign alloc_data_o = alloc_data;
  assign alloc_sem_op_o = alloc_sem_op;
  assign answer_o = coh_answer;

`ifndef SYNTHESIS
  // The checks sample rst_ni synchronously to disable themselves
  // verilator lint_off SYNCASYNCNET

  // A draining group is never picked, and a drained group stays empty
  a_pick_not_draining :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_found |-> !tables_i.group_drain[32'(pick_index) / GroupSize])
  else $error("lc_trk: tracker picked in a draining group");

  for (genvar g = 0; g < MaxGroups; g++) begin : g_drained_check
    if (g * GroupSize < NumTrackers) begin : g_used
      a_drained_empty :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          group_drained_q[g] && tables_i.group_drain[g] |=> !alloc ||
          32'(alloc_index) / GroupSize != g)
      else $error("lc_trk: allocation in drained group %0d", g);
    end
  end

  // Rotation channel
  a_req_rotation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> time_i.run && time_i.turn_cycle == req_i.domain)
  else $error("lc_trk: line request outside its domain's rotation cycle");

  a_coh_spare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc && alloc_coh && !(coh_req_i.op inside {LC_COH_WRITE_BACK, LC_COH_EVICT}) |->
          pick_spare_q[domain_list_t'(alloc_domain)])
  else $error("lc_trk: coherent read or upgrade took the last free tracker of its domain");

  a_coh_single_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(req_valid_i && coh_req_valid_i))
  else $error("lc_trk: line request and coherent request in one cycle");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
