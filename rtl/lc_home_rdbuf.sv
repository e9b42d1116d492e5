// Home read line buffer
//
// Every read holds the buffer entry of its ARID from the AR until its
// response has left the home. R beats are registered once and written into
// four 128-bit banks by the beat count of their ID, so interleaved data needs
// no ordering. The last beat turns the read into a completion with its final
// response, unless the read belongs to a session that has since been reset,
// in which case the entry is simply freed. A retried coherent read starts
// again on the entry it holds, once the data of its first AR is back.

module lc_home_rdbuf
  import lc_pkg::*;
  import lc_home_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    localparam int unsigned NumTrackers = Cfg.num_trackers,
    localparam int unsigned NumEntries = 2 * NumTrackers
) (
    input logic clk_i,
    input logic rst_ni,
    input logic session_reset_i,

    // Read issued, or issued again by a retry on its own entry
    input logic     start_i,
    input logic     start_retry_i,
    input logic     start_remote_i,
    input tracker_t start_tracker_i,
    input domain_t  start_domain_i,

    // Label result of a read
    input logic     result_i,
    input logic     result_remote_i,
    input tracker_t result_tracker_i,
    input logic     result_allow_i,

    // Memory read data
    input logic                  m_axi_rvalid_i,
    input logic [MemIdWidth-1:0] m_axi_rid_i,
    input logic [ DataWidth-1:0] m_axi_rdata_i,
    input logic [           1:0] m_axi_rresp_i,
    input logic                  m_axi_rlast_i,

    // Completed reads
    output logic          done_valid_o,
    output domain_t       done_domain_o,
    output logic          done_remote_o,
    output lc_home_done_t done_o,

    // Line read-out and release after the response
    input  logic       fetch_i,
    input  logic       fetch_remote_i,
    input  tracker_t   fetch_tracker_i,
    output line_data_t fetch_line_o,
    input  logic       release_i,
    input  logic       release_remote_i,
    input  tracker_t   release_tracker_i,

    output logic [NumEntries-1:0] busy_o,
    output logic [NumEntries-1:0] reading_o
);

  localparam int unsigned TrackerIndexWidth = (NumTrackers > 1) ? $clog2(NumTrackers) : 1;
  localparam int unsigned EntryIndexWidth = TrackerIndexWidth + 1;
  localparam int unsigned BeatCountWidth = $clog2(LineBeats);

  typedef logic [EntryIndexWidth-1:0] entry_t;

  function automatic entry_t entry_of(input logic remote, input tracker_t tracker);
    return {remote, tracker[TrackerIndexWidth-1:0]};
  endfunction

  // Registered R channel
  logic                  beat_valid_q;
  logic [MemIdWidth-1:0] beat_id_q;
  logic [ DataWidth-1:0] beat_data_q;
  logic [           1:0] beat_resp_q;
  logic                  beat_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= m_axi_rvalid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i) begin
      beat_id_q   <= m_axi_rid_i;
      beat_data_q <= m_axi_rdata_i;
      beat_resp_q <= m_axi_rresp_i;
      beat_last_q <= m_axi_rlast_i;
    end
  end

  // Entry state
  logic [NumEntries-1:0] busy_q;
  logic [NumEntries-1:0] in_memory_q;
  logic [NumEntries-1:0] stale_q;
  logic [NumEntries-1:0] allow_q;
  logic [NumEntries-1:0] error_q;
  domain_t [NumEntries-1:0] domain_q;
  logic [NumEntries-1:0][BeatCountWidth-1:0] beat_count_q;

  entry_t start_entry;
  entry_t result_entry;
  entry_t beat_entry;
  entry_t release_entry;
  logic [BeatCountWidth-1:0] beat_index;
  logic beat_remote;
  logic beat_stale;
  logic beat_error;

  assign start_entry = entry_of(start_remote_i, start_tracker_i);
  assign result_entry = entry_of(result_remote_i, result_tracker_i);
  assign beat_entry = {beat_id_q[MemIdWidth-1], beat_id_q[TrackerIndexWidth-1:0]};
  assign release_entry = entry_of(release_remote_i, release_tracker_i);
  assign beat_index = beat_count_q[beat_entry];
  assign beat_remote = beat_id_q[MemIdWidth-1];
  assign beat_stale = stale_q[beat_entry] || (beat_remote && session_reset_i);
  assign beat_error = error_q[beat_entry] || (beat_resp_q != LC_RESP_OKAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      in_memory_q  <= '0;
      stale_q      <= '0;
      allow_q      <= '0;
      error_q      <= '0;
      domain_q     <= '0;
      beat_count_q <= '0;
    end else begin
      // A new session frees waiting responses and marks reads in memory
      if (session_reset_i) begin
        for (int e = NumTrackers; e < NumEntries; e++) begin
          if (in_memory_q[e]) stale_q[e] <= 1'b1;
          else busy_q[e] <= 1'b0;
        end
      end

      if (start_i) begin
        busy_q[start_entry]       <= 1'b1;
        in_memory_q[start_entry]  <= 1'b1;
        stale_q[start_entry]      <= 1'b0;
        allow_q[start_entry]      <= 1'b0;
        error_q[start_entry]      <= 1'b0;
        domain_q[start_entry]     <= start_domain_i;
        beat_count_q[start_entry] <= '0;
      end

      if (result_i) allow_q[result_entry] <= result_allow_i;

      if (beat_valid_q) begin
        beat_count_q[beat_entry] <= beat_index + 1'b1;
        error_q[beat_entry]      <= beat_error;
        if (beat_last_q) begin
          in_memory_q[beat_entry] <= 1'b0;
          if (beat_stale) busy_q[beat_entry] <= 1'b0;
        end
      end

      if (release_i) busy_q[release_entry] <= 1'b0;
    end
  end

  assign busy_o = busy_q;
  assign reading_o = in_memory_q;

  // Completion
  assign done_valid_o = beat_valid_q && beat_last_q && !beat_stale;
  assign done_domain_o = domain_q[beat_entry];
  assign done_remote_o = beat_remote;
  always_comb begin
    done_o         = '0;
    done_o.tracker = tracker_t'(beat_id_q[TrackerIndexWidth-1:0]);
    done_o.resp    = (beat_error || !allow_q[beat_entry]) ? LC_RESP_SLVERR : LC_RESP_OKAY;
  end

  // Line banks, one per beat
  entry_t fetch_entry;
  assign fetch_entry = entry_of(fetch_remote_i, fetch_tracker_i);

  for (genvar b = 0; b < LineBeats; b++) begin : g_bank
    lc_ram_1r1w #(
        .Depth(NumEntries),
        .Width(DataWidth)
    ) u_bank_ram (
        .clk_i  (clk_i),
        .we_i   (beat_valid_q && (beat_index == BeatCountWidth'(b))),
        .waddr_i(beat_entry),
        .wdata_i(beat_data_q),
        .re_i   (fetch_i),
        .raddr_i(fetch_entry),
        .rdata_o(fetch_line_o[b*DataWidth+:DataWidth])
    );
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the reset, which is only an assertion input
  a_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && !start_retry_i |-> !busy_q[start_entry])
  else $error("lc_home_rdbuf: read issued on a busy line buffer entry");

  // The retry reuses the ARID, so the first AR must have returned all its data
  a_retry_after_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && start_retry_i |-> busy_q[start_entry] && !in_memory_q[start_entry])
  else $error("lc_home_rdbuf: retry issued while its entry still waits for data");

  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_q |-> in_memory_q[beat_entry])
  else $error("lc_home_rdbuf: read data for an ID with no read outstanding");

  if (TrackerIndexWidth < TrackerWidth) begin : g_id_range
    a_beat_id_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        beat_valid_q |-> beat_id_q[TrackerWidth-1:TrackerIndexWidth] == '0)
    else $error("lc_home_rdbuf: read data for an ID outside the configuration");
  end

  a_last_on_fourth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_q |-> beat_last_q == (beat_index == BeatCountWidth'(LineBeats - 1)))
  else $error("lc_home_rdbuf: RLAST not on the fourth beat");

  // The label result is back before the last beat can be
  a_result_before_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_i |-> in_memory_q[result_entry])
  else $error("lc_home_rdbuf: label result after the read completed");

  a_release_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i |-> busy_q[release_entry] && !in_memory_q[release_entry])
  else $error("lc_home_rdbuf: release of an entry not waiting for its response");

  a_fetch_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_i |-> busy_q[fetch_entry] && !in_memory_q[fetch_entry])
  else $error("lc_home_rdbuf: line read of an entry not waiting for its response");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
