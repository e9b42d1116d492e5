// Tracker states and response codes
//
// Each tracker runs from FREE through QUEUED, HOME or PEER and LANDING to
// DONE, and back to FREE when its response has been selected or retired. A
// coherent response waits in PORT until the cluster takes it. After a link
// timeout a non-coherent request to the peer is answered with SLVERR and its
// tracker stays in QUARANTINE until the late response or a new session.

module lc_trk_state
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type home_rsp_t = lc_home_rsp_t,
    parameter type sem_rsp_t = lc_sem_rsp_t,
    localparam int unsigned NumTrackers = Cfg.num_trackers,
    localparam int unsigned IndexWidth = (NumTrackers > 1) ? $clog2(NumTrackers) : 1
) (
    input logic clk_i,
    // The checks sample rst_ni synchronously to disable themselves
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic session_reset_i,
    input logic session_timeout_i,
    input logic peer_fresh_i,

    // Request fields of every tracker
    input logic       [NumTrackers-1:0] coh_i,
    input lc_coh_op_e                   coh_op_i[NumTrackers],
    input logic       [NumTrackers-1:0] sem_i,

    // Allocation
    input logic                      alloc_i,
    input logic     [IndexWidth-1:0] alloc_index_i,
    input logic                      alloc_ok_i,
    input lc_resp_e                  alloc_err_i,

    // Dispatch
    input logic                  home_xfer_i,
    input logic [IndexWidth-1:0] home_tracker_i,
    input logic                  tx_first_i,
    input logic [IndexWidth-1:0] tx_tracker_i,

    // Responses
    input logic                                                  local_hit_i,
    input logic           [      IndexWidth-1:0]                 local_index_i,
    // Only the response code and the coherent fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input home_rsp_t                                             home_rsp_i,
    input sem_rsp_t                                              sem_rsp_i,
    input lc_rsp_body_t                                          rx_body_i,
    input lc_grant_body_t                                        grant_body_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                  sem_hit_i,
    input logic           [      IndexWidth-1:0]                 sem_index_i,
    input logic           [      IndexWidth-1:0]                 rx_index_i,
    input logic                                                  rx_hit_i,
    input logic                                                  rx_late_i,
    input logic                                                  rx_grant_hit_i,
    input logic                                                  rx_grant_data_i,
    input logic           [ReturnedTrackers-1:0]                 returned_hit_i,
    input logic           [ReturnedTrackers-1:0][IndexWidth-1:0] returned_index_i,

    // Retirement and selection
    input logic                      retire_i,
    input logic     [IndexWidth-1:0] retire_head_i,
    input logic                      retire_last_i,
    input lc_resp_e                  retire_worst_i,
    input logic                      read_pick_i,
    input logic     [IndexWidth-1:0] read_head_i,
    input logic                      burst_pick_i,
    input logic     [IndexWidth-1:0] burst_pick_head_i,

    // Coherent responses at the port
    input logic                  coh_take_i,
    input logic [IndexWidth-1:0] coh_index_i,
    input logic                  coh_delivered_i,
    input logic                  port_valid_i,
    input logic [IndexWidth-1:0] port_index_i,

    // State of every tracker
    output logic     [NumTrackers-1:0] free_o,
    output logic     [NumTrackers-1:0] queued_o,
    output logic     [NumTrackers-1:0] home_o,
    output logic     [NumTrackers-1:0] peer_o,
    output logic     [NumTrackers-1:0] landing_o,
    output logic     [NumTrackers-1:0] done_o,
    output logic     [NumTrackers-1:0] resend_o,
    output logic     [NumTrackers-1:0] quarantine_o,
    output lc_resp_e                   resp_o        [NumTrackers],
    output lc_mesi_e                   coh_state_o   [NumTrackers],
    output logic     [NumTrackers-1:0] coh_has_data_o
);

  typedef logic [IndexWidth-1:0] index_t;

  typedef enum logic [3:0] {
    TRK_FREE,
    TRK_QUEUED,
    TRK_HOME,
    TRK_PEER,
    TRK_LANDING,
    TRK_DONE,
    TRK_QUARANTINE,
    TRK_PORT,
    TRK_RESEND
  } trk_state_e;

  function automatic lc_mesi_e granted_state(lc_grant_e grant);
    unique case (grant)
      LC_GRANT_S: return LC_MESI_S;
      LC_GRANT_E, LC_GRANT_UNIQUE: return LC_MESI_E;
      default: return LC_MESI_I;
    endcase
  endfunction

  trk_state_e state_q[NumTrackers];
  trk_state_e state_d[NumTrackers];
  lc_resp_e resp_q[NumTrackers];
  lc_resp_e resp_d[NumTrackers];
  logic [NumTrackers-1:0] quarantine_q;
  logic [NumTrackers-1:0] quarantine_d;
  lc_mesi_e coh_state_q[NumTrackers];
  lc_mesi_e coh_state_d[NumTrackers];
  logic [NumTrackers-1:0] coh_has_data_q;
  logic [NumTrackers-1:0] coh_has_data_d;

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      trk_state_e freed;
      logic late_t;

      late_t = rx_late_i && (rx_index_i == index_t'(t));
      quarantine_d[t] = quarantine_q[t] && !session_reset_i && !late_t;
      freed = quarantine_d[t] ? TRK_QUARANTINE : TRK_FREE;
      state_d[t] = state_q[t];
      resp_d[t] = resp_q[t];
      coh_state_d[t] = coh_state_q[t];
      coh_has_data_d[t] = coh_has_data_q[t];

      unique case (state_q[t])
        TRK_FREE: begin
          if (alloc_i && (alloc_index_i == index_t'(t))) begin
            state_d[t] = alloc_ok_i ? TRK_QUEUED : TRK_DONE;
            resp_d[t] = alloc_err_i;
            coh_state_d[t] = LC_MESI_I;
            coh_has_data_d[t] = 1'b0;
          end
        end
        TRK_QUEUED: begin
          if (home_xfer_i && (home_tracker_i == index_t'(t))) begin
            state_d[t] = TRK_HOME;
          end else if (tx_first_i && (tx_tracker_i == index_t'(t))) begin
            state_d[t] = TRK_PEER;
          end
        end
        TRK_HOME: begin
          if (local_hit_i && (local_index_i == index_t'(t))) begin
            state_d[t] = TRK_LANDING;
            resp_d[t]  = home_rsp_i.resp;
            if (home_rsp_i.coh && home_rsp_i.resp == LC_RESP_OKAY) begin
              coh_state_d[t] = home_rsp_i.state;
              coh_has_data_d[t] = home_rsp_i.has_data;
            end
          end else if (sem_hit_i && (sem_index_i == index_t'(t))) begin
            state_d[t] = TRK_LANDING;
            resp_d[t]  = sem_rsp_i.resp;
          end
        end
        TRK_PEER: begin
          if (session_reset_i && peer_fresh_i && coh_i[t] &&
              (coh_op_i[t] inside {LC_COH_WRITE_BACK, LC_COH_EVICT})) begin
            state_d[t] = TRK_RESEND;
          end else if (session_reset_i) begin
            state_d[t] = TRK_DONE;
            resp_d[t]  = LC_RESP_SLVERR;
          end else if (session_timeout_i && !coh_i[t] && !sem_i[t]) begin
            state_d[t] = TRK_DONE;
            resp_d[t] = LC_RESP_SLVERR;
            quarantine_d[t] = 1'b1;
          end else if (rx_hit_i && (rx_index_i == index_t'(t))) begin
            state_d[t] = TRK_LANDING;
            resp_d[t]  = rx_body_i.resp;
          end else if (rx_grant_hit_i && (rx_index_i == index_t'(t))) begin
            state_d[t] = TRK_LANDING;
            resp_d[t]  = grant_body_i.resp;
            if (grant_body_i.resp == LC_RESP_OKAY)
              coh_state_d[t] = granted_state(grant_body_i.grant);
            coh_has_data_d[t] = rx_grant_data_i;
          end
          for (int r = 0; r < ReturnedTrackers; r++) begin
            if (returned_hit_i[r] && (returned_index_i[r] == index_t'(t))) begin
              state_d[t] = TRK_LANDING;
              resp_d[t]  = LC_RESP_OKAY;
            end
          end
        end
        TRK_LANDING: begin
          state_d[t] = TRK_DONE;
        end
        TRK_DONE: begin
          if (retire_i && (retire_head_i == index_t'(t))) begin
            if (retire_last_i) resp_d[t] = retire_worst_i;
            else state_d[t] = freed;
          end
          if ((read_pick_i && (read_head_i == index_t'(t))) ||
              (burst_pick_i && (burst_pick_head_i == index_t'(t)))) begin
            state_d[t] = freed;
          end
          if (coh_take_i && (coh_index_i == index_t'(t))) state_d[t] = TRK_PORT;
        end
        TRK_PORT: begin
          if (coh_delivered_i && port_valid_i && (port_index_i == index_t'(t))) state_d[t] = freed;
        end
        TRK_QUARANTINE: begin
          if (!quarantine_d[t]) state_d[t] = TRK_FREE;
        end
        TRK_RESEND: begin
          if (tx_first_i && (tx_tracker_i == index_t'(t))) state_d[t] = TRK_PEER;
        end
        default: begin
          state_d[t] = TRK_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTrackers; t++) begin
        state_q[t] <= TRK_FREE;
        resp_q[t] <= LC_RESP_OKAY;
        coh_state_q[t] <= LC_MESI_I;
      end
      quarantine_q   <= '0;
      coh_has_data_q <= '0;
    end else begin
      state_q <= state_d;
      resp_q <= resp_d;
      quarantine_q <= quarantine_d;
      coh_state_q <= coh_state_d;
      coh_has_data_q <= coh_has_data_d;
    end
  end

  // Decoded states
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      free_o[t] = state_q[t] == TRK_FREE;
      queued_o[t] = state_q[t] == TRK_QUEUED;
      home_o[t] = state_q[t] == TRK_HOME;
      peer_o[t] = state_q[t] == TRK_PEER;
      landing_o[t] = state_q[t] == TRK_LANDING;
      done_o[t] = state_q[t] == TRK_DONE;
      resend_o[t] = state_q[t] == TRK_RESEND;
    end
  end

  assign quarantine_o = quarantine_q;
  assign resp_o = resp_q;
  assign coh_state_o = coh_state_q;
  assign coh_has_data_o = coh_has_data_q;

`ifndef SYNTHESIS
  for (genvar t = 0; t < NumTrackers; t++) begin : g_state_check
    a_state_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[t] inside {TRK_FREE, TRK_QUEUED, TRK_HOME, TRK_PEER, TRK_LANDING, TRK_DONE,
                           TRK_QUARANTINE, TRK_PORT, TRK_RESEND})
    else $error("lc_trk: illegal tracker state");

    a_quarantine_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        quarantine_q[t] |-> state_q[t] inside {TRK_DONE, TRK_QUARANTINE})
    else $error("lc_trk: quarantined tracker still in use");
  end
`endif

endmodule
