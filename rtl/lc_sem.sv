// Hardware semaphores homed on this die
//
// We hold the 32 semaphores whose number has bit 5 equal to our die ID, with
// owner, label and subscribers in flops. Every operation is taken in the cycle
// it arrives, one from our own trackers and one from the link, and is decided
// exactly three cycles later: labels are checked in the first stage, and the
// second applies the link operation and then the local one to the state, so
// two operations on one semaphore in one cycle see each other in that order.
// Releases notify the subscribers whose label allows it, through our own
// pending registers or through lc_sem_tx to the peer.

module lc_sem
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type sem_req_t = lc_sem_req_t,
    parameter type sem_rsp_t = lc_sem_rsp_t,
    parameter type tx_pkt_t = lc_tx_pkt_t,
    parameter type rx_pkt_t = lc_rx_pkt_t
) (
    input logic clk_i,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic die_id_i,
    input lc_time_t time_i,
    // Only the partition valid bits are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_tables_t tables_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [MaxPartitions-1:0][31:0] part_label_i,
    input logic session_reset_i,
    input logic peer_fresh_i,

    // Operations homed here from lc_trk, always taken
    input  logic     req_valid_i,
    input  sem_req_t req_i,
    output logic     rsp_valid_o,
    output sem_rsp_t rsp_o,

    // Operations and notifications from the peer, header packets only
    input logic    rx_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input rx_pkt_t rx_pkt_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Answers and notifications to the peer, lc_sched producer 2
    output logic                     tx_valid_o,
    output tx_pkt_t                  tx_pkt_o,
    input  logic    [MaxDomains-1:0] tx_ready_i,

    // Registers, forwarded by lc_cfg
    input  logic [ApbAddrWidth-1:0] reg_raddr_i,
    output logic [ApbDataWidth-1:0] reg_rdata_o,
    input  logic                    reg_write_i,
    input  logic [ApbAddrWidth-1:0] reg_waddr_i,
    input  logic [ApbDataWidth-1:0] reg_wdata_i,

    // Faults: 0 operation from the link, 1 local operation
    output logic      [1:0] fault_valid_o,
    output lc_fault_t [1:0] fault_o,

    output logic [MaxDomains-1:0] irq_domain_o
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned NumLanes = 2;
  localparam int unsigned LaneLink = 0;
  localparam int unsigned LaneLocal = 1;
  localparam int unsigned NumNotifyLanes = 3;
  localparam int unsigned LaneSweep = 2;

  // Register offsets
  localparam logic [ApbAddrWidth-1:0] OffsetSemLabel = 16'h900;
  localparam logic [ApbAddrWidth-1:0] OffsetSemState = 16'h980;
  localparam logic [ApbAddrWidth-1:0] OffsetSemPending = 16'hA00;
  localparam logic [ApbAddrWidth-1:0] OffsetSemIrqEnable = 16'hA20;

  typedef logic [SemIndexWidth-1:0] index_t;
  typedef lc_label_pkg::label_t label_t;

  typedef struct packed {
    logic                                       held;
    logic                                       owner_die;
    part_id_t                                   owner_pid;
    logic [SemSubscribers-1:0]                  subscribed;
    logic [SemSubscribers-1:0][PartIdWidth-1:0] subscriber_pid;
  } sem_state_t;

  typedef struct packed {
    logic       valid;
    domain_t    domain;
    tracker_t   tracker;
    lc_sem_op_e op;
    index_t     index;
    part_id_t   pid;
    logic       die;
  } op_t;

  typedef struct packed {
    logic                                       valid;
    index_t                                     index;
    logic [SemSubscribers-1:0]                  subscribed;
    logic [SemSubscribers-1:0][PartIdWidth-1:0] subscriber_pid;
  } notify_t;

  typedef struct packed {
    sem_state_t    state;
    lc_resp_e      resp;
    logic          granted;
    lc_sem_fault_e fault;
    logic          released;
  } outcome_t;

  // One operation against the state it finds
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic outcome_t apply_op(input sem_state_t state, input op_t op,
                                        input logic partition_ok, input logic label_ok);
    outcome_t result;
    logic [$clog2(SemSubscribers)-1:0] subscriber;
    logic owner;

    subscriber = {op.die, op.domain};
    owner = state.held && state.owner_die == op.die && state.owner_pid == op.pid;

    result.state = state;
    result.resp = LC_RESP_OKAY;
    result.granted = 1'b0;
    result.fault = LC_SEM_FAULT_NONE;
    result.released = 1'b0;

    if (!partition_ok) begin
      result.fault = LC_SEM_FAULT_PARTITION;
    end else if ((op.op == LC_SEM_ACQUIRE || op.op == LC_SEM_RELEASE) && !label_ok) begin
      result.fault = LC_SEM_FAULT_LABEL;
    end else if (op.op == LC_SEM_RELEASE && !owner) begin
      result.fault = LC_SEM_FAULT_NOT_OWNER;
    end else begin
      unique case (op.op)
        LC_SEM_ACQUIRE: begin
          if (!state.held) begin
            result.granted = 1'b1;
            result.state.held = 1'b1;
            result.state.owner_die = op.die;
            result.state.owner_pid = op.pid;
          end
        end
        LC_SEM_RELEASE: begin
          result.released = 1'b1;
          result.state.held = 1'b0;
          result.state.owner_die = 1'b0;
          result.state.owner_pid = '0;
        end
        LC_SEM_SUBSCRIBE: begin
          result.state.subscribed[subscriber] = 1'b1;
          result.state.subscriber_pid[subscriber] = op.pid;
        end
        default: begin
          result.state.subscribed[subscriber] = 1'b0;
          result.state.subscriber_pid[subscriber] = '0;
        end
      endcase
    end

    if (result.fault != LC_SEM_FAULT_NONE) result.resp = LC_RESP_SLVERR;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Valid partition entries of this die
  logic [MaxPartitions-1:0] partition_ok;

  always_comb begin
    for (int p = 0; p < MaxPartitions; p++) begin
      partition_ok[p] = p < int'(Cfg.partition_entries) && tables_i.partition[p].valid;
    end
  end

  sem_state_t [SemHomed-1:0] state_q;
  label_t [SemHomed-1:0] label_q;

  // ---------------------------------------------------------------------------
  // Arrival
  // ---------------------------------------------------------------------------

  op_t [NumLanes-1:0] arrive;
  /* verilator lint_off UNUSEDSIGNAL */
  lc_sem_body_t rx_body;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rx_body = lc_sem_body_t'(rx_pkt_i.pkt.body);

  always_comb begin
    arrive = '0;
    arrive[LaneLink].valid = rx_valid_i && rx_pkt_i.pkt.opcode == LC_OP_SEM_OP &&
        int'(rx_pkt_i.domain) < int'(NumDomains) && !session_reset_i;
    arrive[LaneLink].domain = rx_pkt_i.domain;
    arrive[LaneLink].tracker = rx_pkt_i.pkt.tracker;
    arrive[LaneLink].op = rx_body.op;
    arrive[LaneLink].index = index_t'(rx_body.sem);
    arrive[LaneLink].pid = rx_body.pid;
    arrive[LaneLink].die = !die_id_i;

    arrive[LaneLocal].valid = req_valid_i;
    arrive[LaneLocal].domain = req_i.domain;
    arrive[LaneLocal].tracker = req_i.tracker;
    arrive[LaneLocal].op = req_i.op;
    arrive[LaneLocal].index = index_t'(req_i.sem);
    arrive[LaneLocal].pid = req_i.pid;
    arrive[LaneLocal].die = die_id_i;
  end

  // ---------------------------------------------------------------------------
  // Stage 1: labels
  // ---------------------------------------------------------------------------

  op_t  [NumLanes-1:0] check_q;
  op_t  [NumLanes-1:0] apply_q;
  logic [NumLanes-1:0] apply_partition_ok_q;
  logic [NumLanes-1:0] apply_label_ok_q;
  logic [NumLanes-1:0] check_partition_ok;
  logic [NumLanes-1:0] check_label_ok;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      label_t requester;
      label_t sem_label;
      requester = part_label_i[check_q[l].pid];
      sem_label = label_q[check_q[l].index];
      check_partition_ok[l] = partition_ok[check_q[l].pid];
      check_label_ok[l] = lc_label_pkg::may_read(sem_label, requester) &&
          lc_label_pkg::may_write(sem_label, requester);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= '0;
      apply_q <= '0;
      apply_partition_ok_q <= '0;
      apply_label_ok_q <= '0;
    end else begin
      check_q <= arrive;
      apply_q <= check_q;
      apply_partition_ok_q <= check_partition_ok;
      apply_label_ok_q <= check_label_ok;

      // A new session drops the peer's operations still inside the unit
      if (session_reset_i) begin
        check_q[LaneLink].valid <= 1'b0;
        apply_q[LaneLink].valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: state, link operation first
  // ---------------------------------------------------------------------------

  logic peer_reset;
  sem_state_t [SemHomed-1:0] base_state;
  logic [SemHomed-1:0] peer_released;

  assign peer_reset = session_reset_i && peer_fresh_i;

  // A peer reset frees what the peer held and drops its subscriptions
  always_comb begin
    for (int i = 0; i < SemHomed; i++) begin
      base_state[i] = state_q[i];
      peer_released[i] = peer_reset && state_q[i].held && (state_q[i].owner_die != die_id_i);
      if (peer_reset) begin
        for (int e = 0; e < 2; e++) begin
          if (1'(e) != die_id_i) begin
            base_state[i].subscribed[e*MaxDomains+:MaxDomains] = '0;
          end
        end
      end
      if (peer_released[i]) begin
        base_state[i].held = 1'b0;
        base_state[i].owner_die = 1'b0;
        base_state[i].owner_pid = '0;
      end
    end
  end

  sem_state_t [NumLanes-1:0] lane_in;
  sem_state_t [NumLanes-1:0] lane_out;
  lc_resp_e [NumLanes-1:0] lane_resp;
  logic [NumLanes-1:0] lane_granted;
  lc_sem_fault_e [NumLanes-1:0] lane_fault;
  logic [NumLanes-1:0] lane_released;

  outcome_t [NumLanes-1:0] outcome;
  logic [NumLanes-1:0] live;
  sem_state_t link_in;
  sem_state_t local_in;
  outcome_t link_outcome;
  outcome_t local_outcome;

  // A link operation caught by a new session has no effect at all
  assign live[LaneLink] = apply_q[LaneLink].valid && !session_reset_i;
  assign live[LaneLocal] = apply_q[LaneLocal].valid;

  assign link_in = base_state[apply_q[LaneLink].index];
  assign link_outcome = apply_op(
      link_in, apply_q[LaneLink], apply_partition_ok_q[LaneLink], apply_label_ok_q[LaneLink]
  );
  assign local_in = (live[LaneLink] &&
      apply_q[LaneLink].index == apply_q[LaneLocal].index) ?
      link_outcome.state : base_state[apply_q[LaneLocal].index];
  assign local_outcome = apply_op(
      local_in, apply_q[LaneLocal], apply_partition_ok_q[LaneLocal], apply_label_ok_q[LaneLocal]
  );
  assign outcome[LaneLink] = link_outcome;
  assign outcome[LaneLocal] = local_outcome;
  assign lane_in[LaneLink] = link_in;
  assign lane_in[LaneLocal] = local_in;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    assign lane_out[l] = outcome[l].state;
    assign lane_resp[l] = outcome[l].resp;
    assign lane_granted[l] = outcome[l].granted;
    assign lane_fault[l] = outcome[l].fault;
    assign lane_released[l] = outcome[l].released;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else begin
      for (int i = 0; i < SemHomed; i++) begin
        if (live[LaneLocal] && apply_q[LaneLocal].index == index_t'(i)) begin
          state_q[i] <= lane_out[LaneLocal];
        end else if (live[LaneLink] && apply_q[LaneLink].index == index_t'(i)) begin
          state_q[i] <= lane_out[LaneLink];
        end else begin
          state_q[i] <= base_state[i];
        end
      end
    end
  end

  // Decisions, in cycle a + 3
  logic [NumLanes-1:0] decide_q;
  op_t [NumLanes-1:0] decided_q;
  lc_resp_e [NumLanes-1:0] decided_resp_q;
  logic [NumLanes-1:0] decided_granted_q;
  notify_t [NumNotifyLanes-1:0] notify_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_q <= '0;
      decided_q <= '0;
      decided_resp_q <= {NumLanes{LC_RESP_OKAY}};
      decided_granted_q <= '0;
      fault_valid_o <= '0;
      fault_o <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        decide_q[l] <= live[l];
        decided_q[l] <= apply_q[l];
        decided_resp_q[l] <= lane_resp[l];
        decided_granted_q[l] <= lane_granted[l];
        fault_valid_o[l] <= live[l] && lane_fault[l] != LC_SEM_FAULT_NONE;
        fault_o[l].kind <= LC_FAULT_SEMAPHORE;
        fault_o[l].domain <= apply_q[l].domain;
        fault_o[l].pid <= apply_q[l].pid;
        fault_o[l].line <= {
          4'd0,
          lane_fault[l],
          3'd0,
          apply_q[l].die,
          2'd0,
          apply_q[l].op,
          2'd0,
          die_id_i,
          apply_q[l].index
        };
      end
    end
  end

  // Answers
  assign rsp_valid_o = decide_q[LaneLocal];

  always_comb begin
    rsp_o = '0;
    rsp_o.domain = decided_q[LaneLocal].domain;
    rsp_o.tracker = decided_q[LaneLocal].tracker;
    rsp_o.resp = decided_resp_q[LaneLocal];
    rsp_o.granted = decided_granted_q[LaneLocal];
  end

  // ---------------------------------------------------------------------------
  // Notifications
  // ---------------------------------------------------------------------------

  // Semaphores freed by a peer reset are walked one per cycle afterwards
  logic [SemHomed-1:0] sweep_q;
  index_t sweep_index_q;
  logic sweep_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
      sweep_index_q <= '0;
      sweep_active_q <= 1'b0;
    end else if (peer_reset) begin
      sweep_q <= peer_released;
      sweep_index_q <= '0;
      sweep_active_q <= peer_released != '0;
    end else if (sweep_active_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == index_t'(SemHomed - 1)) sweep_active_q <= 1'b0;
    end
  end

  // Subscribers of each release as the state leaves its operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notify_q <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        notify_q[l].valid <= live[l] && lane_released[l];
        notify_q[l].index <= apply_q[l].index;
        notify_q[l].subscribed <= lane_out[l].subscribed;
        notify_q[l].subscriber_pid <= lane_out[l].subscriber_pid;
      end
      notify_q[LaneSweep].valid <= sweep_active_q && sweep_q[sweep_index_q];
      notify_q[LaneSweep].index <= sweep_index_q;
      notify_q[LaneSweep].subscribed <= state_q[sweep_index_q].subscribed;
      notify_q[LaneSweep].subscriber_pid <= state_q[sweep_index_q].subscriber_pid;
    end
  end

  // Flow check of every subscriber, in cycle a + 3
  logic [MaxDomains-1:0][SemHomed-1:0] local_set;
  logic [MaxDomains-1:0][SemHomed-1:0] remote_set;

  always_comb begin
    local_set  = '0;
    remote_set = '0;
    for (int l = 0; l < NumNotifyLanes; l++) begin
      for (int k = 0; k < SemSubscribers; k++) begin
        part_id_t pid;
        logic allowed;
        pid = notify_q[l].subscriber_pid[k];
        allowed = notify_q[l].valid && notify_q[l].subscribed[k] && partition_ok[pid] &&
            lc_label_pkg::may_read(label_q[notify_q[l].index], part_label_i[pid]);
        if (allowed) begin
          if (1'(k / MaxDomains) == die_id_i) begin
            local_set[k%MaxDomains][notify_q[l].index] = 1'b1;
          end else begin
            remote_set[k%MaxDomains][notify_q[l].index] = 1'b1;
          end
        end
      end
    end
  end

  // Pending bits and interrupt lines
  logic [MaxDomains-1:0][2*SemHomed-1:0] pending_q;
  logic [MaxDomains-1:0] irq_enable_q;
  logic notify_arrive;
  /* verilator lint_off UNUSEDSIGNAL */
  lc_sem_notify_body_t notify_body;
  /* verilator lint_on UNUSEDSIGNAL */

  assign notify_body   = lc_sem_notify_body_t'(rx_pkt_i.pkt.body);
  assign notify_arrive = rx_valid_i && rx_pkt_i.pkt.opcode == LC_OP_SEM_NOTIFY;

  logic [MaxDomains-1:0][2*SemHomed-1:0] pending_set;
  logic [MaxDomains-1:0][2*SemHomed-1:0] pending_clear;

  always_comb begin
    pending_set   = '0;
    pending_clear = '0;
    for (int d = 0; d < MaxDomains; d++) begin
      pending_set[d][die_id_i*SemHomed+:SemHomed] = local_set[d];
      if (notify_arrive && rx_pkt_i.domain == domain_t'(d)) begin
        pending_set[d][(!die_id_i)*SemHomed+:SemHomed] = notify_body.released;
      end
      if (reg_write_i && reg_waddr_i[ApbAddrWidth-1:3] ==
          (OffsetSemPending[ApbAddrWidth-1:3] + (ApbAddrWidth - 3)'(d))) begin
        pending_clear[d][reg_waddr_i[2]*SemHomed+:SemHomed] = reg_wdata_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      irq_enable_q <= '1;
      label_q <= '0;
    end else begin
      pending_q <= (pending_q & ~pending_clear) | pending_set;

      if (reg_write_i && reg_waddr_i == OffsetSemIrqEnable) begin
        irq_enable_q <= reg_wdata_i[MaxDomains-1:0];
      end
      if (reg_write_i && reg_waddr_i[ApbAddrWidth-1:7] == OffsetSemLabel[ApbAddrWidth-1:7]) begin
        label_q[reg_waddr_i[6:2]] <= reg_wdata_i;
      end
    end
  end

  always_comb begin
    for (int d = 0; d < MaxDomains; d++) begin
      irq_domain_o[d] = irq_enable_q[d] && (pending_q[d] != '0);
    end
  end

  // Register reads
  /* verilator lint_off UNUSEDSIGNAL */
  sem_state_t read_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_entry = state_q[reg_raddr_i[6:2]];

  always_comb begin
    reg_rdata_o = '0;
    if (reg_raddr_i[ApbAddrWidth-1:7] == OffsetSemLabel[ApbAddrWidth-1:7]) begin
      reg_rdata_o = label_q[reg_raddr_i[6:2]];
    end else if (reg_raddr_i[ApbAddrWidth-1:7] == OffsetSemState[ApbAddrWidth-1:7]) begin
      reg_rdata_o[31] = read_entry.held;
      reg_rdata_o[15:8] = read_entry.subscribed;
      reg_rdata_o[4] = read_entry.owner_die;
      reg_rdata_o[3:0] = read_entry.owner_pid;
    end else if (reg_raddr_i[ApbAddrWidth-1:5] == OffsetSemPending[ApbAddrWidth-1:5]) begin
      reg_rdata_o = pending_q[reg_raddr_i[4:3]][reg_raddr_i[2]*SemHomed+:SemHomed];
    end else if (reg_raddr_i == OffsetSemIrqEnable) begin
      reg_rdata_o[MaxDomains-1:0] = irq_enable_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Answers and notifications to the peer
  // ---------------------------------------------------------------------------

  lc_sem_tx #(
      .Cfg     (Cfg),
      .tx_pkt_t(tx_pkt_t)
  ) u_tx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_i),
      .session_reset_i (session_reset_i),
      .answer_valid_i  (decide_q[LaneLink]),
      .answer_domain_i (decided_q[LaneLink].domain),
      .answer_tracker_i(decided_q[LaneLink].tracker),
      .answer_resp_i   (decided_resp_q[LaneLink]),
      .answer_granted_i(decided_granted_q[LaneLink]),
      .notify_set_i    (remote_set),
      .tx_valid_o      (tx_valid_o),
      .tx_pkt_o        (tx_pkt_o),
      .tx_ready_i      (tx_ready_i)
  );

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.num_sems == 2 * SemHomed)
    else $error("lc_sem: num_sems must be %0d", 2 * SemHomed);
  end

  // Only operations on semaphores homed here arrive
  a_local_homed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> req_i.sem[SemWidth-1] == die_id_i)
  else $error("lc_sem: local operation on a semaphore homed at the peer");

  a_link_homed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrive[LaneLink].valid |-> rx_body.sem[SemWidth-1] == die_id_i)
  else $error("lc_sem: operation from the link on a semaphore homed there");

  a_local_rotation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> time_i.run && time_i.turn_cycle == req_i.domain)
  else $error("lc_sem: local operation outside its domain's rotation cycle");

  // Every operation is answered exactly three cycles after it arrives
  a_local_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> ##3 rsp_valid_o)
  else $error("lc_sem: local operation not answered three cycles later");

  a_local_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> $past(req_valid_i, 3))
  else $error("lc_sem: local answer without an operation three cycles earlier");

  a_link_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrive[LaneLink].valid ##1 !session_reset_i ##1 !session_reset_i ##1 !session_reset_i
      |-> decide_q[LaneLink])
  else $error("lc_sem: operation from the link not decided three cycles later");

  a_link_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_q[LaneLink] |-> $past(
      arrive[LaneLink].valid, 3
  ))
  else $error("lc_sem: decision without an operation from the link");

  a_session_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      session_reset_i |=> !decide_q[LaneLink] && !notify_q[LaneLink].valid &&
          !fault_valid_o[LaneLink])
  else $error("lc_sem: operation from the link survived a new session");

  // A failed or busy operation changes nothing
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_check
    a_error_no_change :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        apply_q[l].valid && lane_resp[l] != LC_RESP_OKAY |-> lane_out[l] == lane_in[l])
    else $error("lc_sem: failed operation changed the semaphore");

    a_busy_no_change :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        apply_q[l].valid && apply_q[l].op == LC_SEM_ACQUIRE && !lane_granted[l] |->
        lane_out[l] == lane_in[l])
    else $error("lc_sem: busy try-acquire changed the semaphore");

    a_grant_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        apply_q[l].valid && lane_granted[l] |-> !lane_in[l].held && lane_resp[l] == LC_RESP_OKAY)
    else $error("lc_sem: grant of a held semaphore");
  end

  for (genvar i = 0; i < SemHomed; i++) begin : g_state_check
    a_free_no_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !state_q[i].held |-> !state_q[i].owner_die && state_q[i].owner_pid == '0)
    else $error("lc_sem: free semaphore with an owner");
  end
`endif

endmodule
