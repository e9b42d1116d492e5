// Snoop filter at a reduced size, for its layout

module lc_sf_reduced
  import lc_pkg::*;
  import lc_sf_pkg::*;
#(
    localparam lc_cfg_t ReducedCfg = reduced_cfg(),
    localparam int unsigned Queries = 2,
    localparam int unsigned EventPorts = 9,
    localparam int unsigned HoldPorts = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input lc_time_t                    time_i,
    input lc_tables_t                  tables_i,
    input logic       [MaxDomains-1:0] recovery_i,

    output logic                  init_done_o,
    input  logic [MaxDomains-1:0] sweep_start_i,
    output logic [MaxDomains-1:0] sweep_busy_o,
    output logic [   MaxWays-1:0] drained_o,
    input  logic [MaxDomains-1:0] drain_room_i,

    input  lc_sf_region_walk_t region_walk_i,
    output lc_sf_region_find_t region_find_o,

    input  logic         req_valid_i,
    input  lc_sf_req_t   req_i,
    output lc_sf_start_t start_o,

    output logic          cancel_valid_o,
    output lc_sf_cancel_t cancel_o,

    input  lc_sf_label_t label_i,
    output logic         act_valid_o,
    output lc_sf_act_t   act_o,

    output logic            [MaxDomains-1:0] back_inv_valid_o,
    output lc_sf_back_inv_t [MaxDomains-1:0] back_inv_o,
    input  logic            [MaxDomains-1:0] back_inv_take_i,

    input logic         [EventPorts-1:0]                event_valid_i,
    input lc_sf_event_t [EventPorts-1:0]                event_i,
    input logic         [MaxDomains-1:0][SfEntries-1:0] confirmed_i,

    input logic        [HoldPorts-1:0] hold_valid_i,
    input lc_sf_hold_t [HoldPorts-1:0] hold_i,
    input logic        [HoldPorts-1:0] release_valid_i,
    input hold_slot_t  [HoldPorts-1:0] release_slot_i,

    input  domain_t      [Queries-1:0] query_domain_i,
    input  line_offset_t [Queries-1:0] query_line_i,
    output lc_sf_query_t [Queries-1:0] query_o,

    output lc_sf_entry_t  [MaxDomains-1:0][SfEntries-1:0] entry_o,
    output lc_sf_fields_t                                 fields_o
);

  function automatic lc_cfg_t reduced_cfg();
    lc_cfg_t cfg;
    cfg = LcDefaultCfg;
    cfg.sf_ways = 8;
    return cfg;
  endfunction

  lc_sf #(
      .Cfg       (ReducedCfg),
      .Queries   (Queries),
      .EventPorts(EventPorts)
  ) u_sf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_i),
      .tables_i        (tables_i),
      .recovery_i      (recovery_i),
      .init_done_o     (init_done_o),
      .sweep_start_i   (sweep_start_i),
      .sweep_busy_o    (sweep_busy_o),
      .drained_o       (drained_o),
      .drain_room_i    (drain_room_i),
      .region_walk_i   (region_walk_i),
      .region_find_o   (region_find_o),
      .req_valid_i     (req_valid_i),
      .req_i           (req_i),
      .start_o         (start_o),
      .cancel_valid_o  (cancel_valid_o),
      .cancel_o        (cancel_o),
      .label_i         (label_i),
      .act_valid_o     (act_valid_o),
      .act_o           (act_o),
      .back_inv_valid_o(back_inv_valid_o),
      .back_inv_o      (back_inv_o),
      .back_inv_take_i (back_inv_take_i),
      .event_valid_i   (event_valid_i),
      .event_i         (event_i),
      .confirmed_i     (confirmed_i),
      .hold_valid_i    (hold_valid_i),
      .hold_i          (hold_i),
      .release_valid_i (release_valid_i),
      .release_slot_i  (release_slot_i),
      .query_domain_i  (query_domain_i),
      .query_line_i    (query_line_i),
      .query_o         (query_o),
      .entry_o         (entry_o),
      .fields_o        (fields_o)
  );

endmodule
