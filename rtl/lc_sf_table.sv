// Home transaction tables of every domain and the held write-backs and evicts
//
// Each domain has its own table in flops. Stage 0 looks a line up and takes
// the lowest free entry, stage 1 looks the victim line up and takes the
// highest free entry (or marks the victim's open peer read), and stage 3 sets
// the flags of what the operation sent. Events clear flags, and an entry whose
// flags are all low is freed in the next cycle.

module lc_sf_table
  import lc_pkg::*;
  import lc_sf_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter int unsigned Entries = SfEntries,
    parameter int unsigned HoldSlots = SfHoldSlots,
    parameter int unsigned Queries = 2,
    parameter int unsigned EventPorts = 4,
    parameter int unsigned HoldPorts = 2,
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned AnswerBuffers = 2,
    /* verilator lint_on VARHIDDEN */
    parameter type event_t = lc_sf_event_t,
    parameter type hold_t = lc_sf_hold_t,
    parameter type query_t = lc_sf_query_t,
    parameter type entry_t = lc_sf_entry_t,
    parameter type finish_t = lc_sf_finish_t,
    parameter type back_inv_t = lc_sf_back_inv_t,
    parameter type fields_t = lc_sf_fields_t,
    localparam int unsigned Domains = Cfg.num_domains,
    localparam int unsigned BufferCountWidth = $clog2(AnswerBuffers + 1)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Stage 0 lookup and allocation
    input  domain_t            lookup_domain_i,
    input  line_offset_t       lookup_line_i,
    output logic               lookup_entry_hit_o,
    output logic               lookup_hold_hit_o,
    output logic               lookup_peer_hold_hit_o,
    output logic         [1:0] free_count_o,
    input  logic               alloc_i,
    input  entry_t             alloc_entry_i,
    output htn_t               alloc_htn_o,

    // Dirty write start, stage 0
    input logic    dirty_start_i,
    input domain_t dirty_domain_i,
    input htn_t    dirty_htn_i,

    // Stage 1 victim and cancel
    input  domain_t      victim_domain_i,
    input  line_offset_t victim_line_i,
    output logic         victim_busy_o,
    output logic         victim_behind_o,
    output logic         victim_free_o,
    input  logic         victim_alloc_i,
    input  logic         victim_behind_i,
    input  entry_t       victim_entry_i,
    output htn_t         victim_htn_o,
    input  logic         cancel_i,
    input  domain_t      cancel_domain_i,
    input  htn_t         cancel_htn_i,

    // Stage 3
    input logic    finish_i,
    input finish_t finish_info_i,

    // Answer buffers of the peer port, taken in stage 1 by the domain of
    // the victim search and given back in stage 3 by a denied or dropped
    // snoop-shared
    output logic                  buffer_free_o,
    input  logic                  buffer_take_i,
    input  logic                  buffer_give_i,
    input  domain_t               buffer_give_domain_i,
    input  logic    [Domains-1:0] buffer_reset_i,

    // Back-invalidations that waited for their line's peer read
    output logic      [Domains-1:0] back_inv_valid_o,
    output back_inv_t [Domains-1:0] back_inv_o,
    input  logic      [Domains-1:0] back_inv_take_i,

    // Events
    input logic   [EventPorts-1:0] event_valid_i,
    input event_t [EventPorts-1:0] event_i,

    // Entries whose confirmation to the peer the link has acknowledged
    input logic [MaxDomains-1:0][Entries-1:0] confirmed_i,

    // Holds
    input logic       [HoldPorts-1:0] hold_valid_i,
    input hold_t      [HoldPorts-1:0] hold_i,
    input logic       [HoldPorts-1:0] release_valid_i,
    input hold_slot_t [HoldPorts-1:0] release_slot_i,

    // Queries
    input  domain_t      [Queries-1:0] query_domain_i,
    input  line_offset_t [Queries-1:0] query_line_i,
    output query_t       [Queries-1:0] query_o,

    output entry_t  [MaxDomains-1:0][Entries-1:0] entry_o,
    output fields_t                               fields_o
);

  entry_t [Domains-1:0][Entries-1:0] table_q;

  // Per-field views
  //
  // Single fields read at a variable {domain, htn} come from these vectors. A
  // select on the entry array would make yosys build a multiplexer over the
  // whole table for every read.
  fields_t fields;

  always_comb begin
    fields = '0;
    for (int d = 0; d < Domains; d++) begin
      for (int e = 0; e < Entries; e++) begin
        fields.line[d*Entries+e] = table_q[d][e].line;
        fields.kind[d*Entries+e] = table_q[d][e].kind;
        fields.denied[d*Entries+e] = table_q[d][e].denied;
        fields.writable[d*Entries+e] = table_q[d][e].writable;
        fields.snoop_shared[d*Entries+e] = table_q[d][e].snoop_shared;
        fields.answer_buffer[d*Entries+e] = table_q[d][e].answer_buffer;
        fields.in_pipe[d*Entries+e] = table_q[d][e].in_pipe;
      end
    end
  end

  assign fields_o = fields;

  // Line search in one domain
  //
  // Every entry of every domain is compared and the domain only qualifies the
  // hits. Selecting the domain's table first would cost a multiplexer over the
  // whole 2,880-bit table for every search.
  function automatic logic [Entries-1:0] entry_matches(
      input entry_t [Domains-1:0][Entries-1:0] entries, input domain_t domain,
      input line_offset_t line);
    logic [Entries-1:0] found;
    found = '0;
    for (int d = 0; d < Domains; d++) begin
      for (int e = 0; e < Entries; e++) begin
        if (domain == domain_t'(d) && entries[d][e].valid && entries[d][e].line == line) begin
          found[e] = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // One domain's bit of every entry
  function automatic logic [Entries-1:0] domain_bits(input logic [Domains-1:0][Entries-1:0] bits,
                                                     input domain_t domain);
    logic [Entries-1:0] picked;
    picked = '0;
    for (int d = 0; d < Domains; d++) begin
      if (domain == domain_t'(d)) picked = picked | bits[d];
    end
    return picked;
  endfunction

  // Free entries
  logic [Domains-1:0][Entries-1:0] free;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      for (int e = 0; e < Entries; e++) begin
        free[d][e] = !table_q[d][e].valid;
      end
    end
  end

  // Stage 0 lookup
  logic [Entries-1:0] lookup_entries;
  logic [Entries-1:0] lookup_free;

  assign lookup_entries = entry_matches(table_q, lookup_domain_i, lookup_line_i);
  assign lookup_free = domain_bits(free, lookup_domain_i);
  assign lookup_entry_hit_o = |lookup_entries;
  // Held write-backs and evicts
  logic victim_hold_hit;
  logic [Queries-1:0] query_hold_hit;
  hold_slot_t [Queries-1:0] query_hold_slot;

  lc_sf_hold #(
      .HoldSlots(HoldSlots),
      .HoldPorts(HoldPorts),
      .Queries  (Queries),
      .hold_t   (hold_t)
  ) u_hold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hold_valid_i   (hold_valid_i),
      .hold_i         (hold_i),
      .release_valid_i(release_valid_i),
      .release_slot_i (release_slot_i),
      .lookup_domain_i(lookup_domain_i),
      .lookup_line_i  (lookup_line_i),
      .lookup_hit_o   (lookup_hold_hit_o),
      .lookup_peer_hit_o(lookup_peer_hold_hit_o),
      .victim_domain_i(victim_domain_i),
      .victim_line_i  (victim_line_i),
      .victim_hit_o   (victim_hold_hit),
      .query_domain_i (query_domain_i),
      .query_line_i   (query_line_i),
      .query_hit_o    (query_hold_hit),
      .query_slot_o   (query_hold_slot)
  );

  // Free entries of the domain, counted up to three in a tree
  localparam int unsigned CountLevels = $clog2(Entries);
  localparam int unsigned CountLeaves = 1 << CountLevels;

  for (genvar l = 0; l <= CountLevels; l++) begin : g_free_count
    localparam int unsigned Nodes = CountLeaves >> l;

    logic [Nodes-1:0][1:0] count;

    if (l == 0) begin : g_leaves
      for (genvar n = 0; n < Nodes; n++) begin : g_leaf
        if (n < Entries) begin : g_entry
          assign count[n] = {1'b0, lookup_free[n]};
        end else begin : g_pad
          assign count[n] = '0;
        end
      end
    end else begin : g_nodes
      for (genvar n = 0; n < Nodes; n++) begin : g_node
        logic [2:0] sum;

        assign sum = g_free_count[l-1].count[2*n] + g_free_count[l-1].count[2*n+1];
        assign count[n] = sum[2] ? 2'd3 : sum[1:0];
      end
    end
  end

  assign free_count_o = g_free_count[CountLevels].count[0];

  // Lowest free entry for stage 0
  logic alloc_found;

  lc_trk_pick #(
      .Width(Entries)
  ) u_alloc_pick (
      .request_i(lookup_free),
      .valid_o  (alloc_found),
      .index_o  (alloc_htn_o)
  );

  // Stage 1 victim, which also sees this cycle's stage 0 allocation
  logic victim_alloc_bypass;
  logic [Entries-1:0] victim_entries;
  logic victim_entry_hit;

  assign victim_alloc_bypass = alloc_i && (lookup_domain_i == victim_domain_i) &&
      (alloc_entry_i.line == victim_line_i);
  assign victim_entries = entry_matches(table_q, victim_domain_i, victim_line_i);
  assign victim_entry_hit = |victim_entries;
  assign victim_busy_o = victim_entry_hit || victim_hold_hit || victim_alloc_bypass;

  // A victim whose own peer read is past stage 3 can be back-invalidated
  // behind that read, under its entry, instead of cancelling the new read.
  // An entry that closes in this cycle is left out, because the close would
  // clear the mark.
  logic [Domains-1:0][Entries-1:0] behind_ok_all;
  logic [Entries-1:0] behind_ok;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      for (int e = 0; e < Entries; e++) begin
        behind_ok_all[d][e] = table_q[d][e].kind == LC_SF_KIND_PEER_READ &&
            !table_q[d][e].in_pipe && !table_q[d][e].back_inv_wait &&
            !table_q[d][e].back_inv_next &&
            (table_q[d][e].rsp_pending || table_q[d][e].local_snoop ||
             table_q[d][e].write_needed || table_q[d][e].write_busy);
      end
    end
  end

  assign behind_ok = domain_bits(behind_ok_all, victim_domain_i);

  assign victim_behind_o = |(victim_entries & behind_ok) && !victim_hold_hit &&
      !victim_alloc_bypass;

  // Highest free entry for a new victim, or the victim line's own entry. The
  // entries are updated from masks, and only the HTN for the stage 2
  // register is encoded. A line has one entry at most, so the encode is an OR.
  logic victim_found;
  htn_t victim_free_htn;
  htn_t victim_match_htn;
  logic [Entries-1:0] victim_free_entries;
  logic [Domains-1:0][Entries-1:0] victim_free_first;
  logic [Domains-1:0][Entries-1:0] victim_line_entries;

  assign victim_free_entries = domain_bits(free, victim_domain_i);

  lc_trk_pick #(
      .Width  (Entries),
      .Highest(1'b1)
  ) u_victim_pick (
      .request_i(victim_free_entries),
      .valid_o  (victim_found),
      .index_o  (victim_free_htn)
  );

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      logic above;
      above = 1'b0;
      for (int e = Entries - 1; e >= 0; e--) begin
        victim_free_first[d][e] = free[d][e] && !above && (victim_domain_i == domain_t'(d));
        above = above || free[d][e];
        victim_line_entries[d][e] = (victim_domain_i == domain_t'(d)) && table_q[d][e].valid &&
            (table_q[d][e].line == victim_line_i);
      end
    end
  end

  always_comb begin
    victim_match_htn = '0;
    for (int e = 0; e < Entries; e++) begin
      if (victim_entries[e]) victim_match_htn = victim_match_htn | htn_t'(e);
    end
  end

  assign victim_htn_o = victim_entry_hit ? victim_match_htn : victim_free_htn;

  // Back-invalidations ready to leave, lowest entry first
  for (genvar d = 0; d < Domains; d++) begin : g_back_inv
    logic [Entries-1:0] ready;
    logic [Entries-1:0] probe;
    htn_t htn;

    always_comb begin
      for (int e = 0; e < Entries; e++) begin
        ready[e] = table_q[d][e].valid && table_q[d][e].back_inv_next &&
            !table_q[d][e].in_pipe && !table_q[d][e].back_inv_wait &&
            !table_q[d][e].local_snoop && !table_q[d][e].peer_snoop &&
            !table_q[d][e].write_needed && !table_q[d][e].write_busy &&
            !table_q[d][e].rsp_pending;
        probe[e] = table_q[d][e].back_inv_probe;
      end
    end

    lc_trk_pick #(
        .Width(Entries)
    ) u_pick (
        .request_i(ready),
        .valid_o  (back_inv_valid_o[d]),
        .index_o  (htn)
    );

    always_comb begin
      back_inv_o[d] = '0;
      back_inv_o[d].htn = htn;
      back_inv_o[d].line = fields.line[{domain_t'(d), htn}];
      back_inv_o[d].probe = probe[htn];
    end
  end

  assign victim_free_o = victim_found;

  // Queries
  for (genvar q = 0; q < Queries; q++) begin : g_query
    logic [Entries-1:0] entries;
    logic entry_hit;
    htn_t htn;

    assign entries = entry_matches(table_q, query_domain_i[q], query_line_i[q]);

    lc_trk_pick #(
        .Width(Entries)
    ) u_entry_pick (
        .request_i(entries),
        .valid_o  (entry_hit),
        .index_o  (htn)
    );

    always_comb begin
      query_o[q] = '0;
      query_o[q].entry_hit = entry_hit;
      query_o[q].htn = htn;
      query_o[q].hold_hit = query_hold_hit[q];
      query_o[q].hold_slot = query_hold_slot[q];
    end
  end

  // A local read with write permission takes dirty peer data as M, unless the
  // peer was only downgraded
  logic [EventPorts-1:0] dirty_as_modified;

  always_comb begin
    for (int p = 0; p < EventPorts; p++) begin
      dirty_as_modified[p] =
          fields.kind[{event_i[p].domain, event_i[p].htn}] == LC_SF_KIND_LOCAL_READ &&
          fields.writable[{event_i[p].domain, event_i[p].htn}] &&
          !fields.snoop_shared[{event_i[p].domain, event_i[p].htn}];
    end
  end

  // An answer buffer comes back with a clean or missed answer, or with the
  // memory write of a kept dirty answer, when the home sends answer written
  logic [EventPorts-1:0] buffer_return;

  always_comb begin
    for (int p = 0; p < EventPorts; p++) begin
      buffer_return[p] = event_valid_i[p] &&
          fields.answer_buffer[{event_i[p].domain, event_i[p].htn}] &&
          ((event_i[p].kind == LC_SF_EV_PEER_ANSWER && (!event_i[p].dirty || event_i[p].miss)) ||
           event_i[p].kind == LC_SF_EV_WRITE_DONE);
    end
  end

  // Entry updates
  //
  // Every entry decodes the ports that address it and applies them in a fixed
  // order, later ones winning: the close and the events clear, then stage 3,
  // the back-invalidation take, the buffer reset, the dirty write start and
  // stages 1 and 0 set. They never meet on one flag of one entry, because a
  // closing entry has nothing outstanding and an event answers something that
  // stage 3 sent earlier.
  entry_t [Domains-1:0][Entries-1:0] table_d;

  for (genvar d = 0; d < Domains; d++) begin : g_domain
    for (genvar e = 0; e < Entries; e++) begin : g_entry
      entry_t entry;
      entry_t entry_d;
      logic closing;
      logic [EventPorts-1:0] event_hit;
      logic finish_hit;
      logic finish_victim_hit;
      logic back_inv_hit;
      logic dirty_hit;
      logic cancel_hit;
      logic victim_alloc_hit;
      logic victim_behind_hit;
      logic alloc_hit;

      assign entry = table_q[d][e];

      // Decoded ports
      always_comb begin
        for (int p = 0; p < EventPorts; p++) begin
          event_hit[p] = event_valid_i[p] && event_i[p].domain == domain_t'(d) &&
              event_i[p].htn == htn_t'(e);
        end
      end

      assign closing = entry.valid && !entry.in_pipe && !entry.local_snoop &&
          !entry.peer_snoop && !entry.write_needed && !entry.write_busy && !entry.rsp_pending &&
          !entry.back_inv_wait && !entry.back_inv_next && !entry.confirm;
      assign finish_hit = finish_i && finish_info_i.domain == domain_t'(d) &&
          finish_info_i.htn == htn_t'(e);
      assign finish_victim_hit = finish_i && finish_info_i.domain == domain_t'(d) &&
          finish_info_i.victim_htn == htn_t'(e);
      assign back_inv_hit = back_inv_take_i[d] && back_inv_o[d].htn == htn_t'(e);
      assign dirty_hit = dirty_start_i && dirty_domain_i == domain_t'(d) &&
          dirty_htn_i == htn_t'(e);
      assign cancel_hit = cancel_i && cancel_domain_i == domain_t'(d) && cancel_htn_i == htn_t'(e);
      assign victim_alloc_hit = victim_alloc_i && victim_free_first[d][e];
      assign victim_behind_hit = victim_behind_i && victim_line_entries[d][e];
      assign alloc_hit = alloc_i && lookup_domain_i == domain_t'(d) && alloc_htn_o == htn_t'(e);

      always_comb begin
        entry_d = entry;

        if (closing) entry_d = '0;

        // Events
        for (int p = 0; p < EventPorts; p++) begin
          if (event_hit[p]) begin
            unique case (event_i[p].kind)
              LC_SF_EV_PEER_ANSWER: begin
                entry_d.peer_snoop = 1'b0;
                if (event_i[p].confirm) entry_d.confirm = 1'b1;
                if (buffer_return[p]) entry_d.answer_buffer = 1'b0;
                if (event_i[p].dirty && !dirty_as_modified[p]) entry_d.write_needed = 1'b1;
              end
              LC_SF_EV_LOCAL_ANSWER: begin
                entry_d.local_snoop = 1'b0;
                if (event_i[p].dirty) entry_d.write_needed = 1'b1;
              end
              LC_SF_EV_DONE: begin
                entry_d.rsp_pending = 1'b0;
              end
              default: begin
                entry_d.write_busy = 1'b0;
                if (buffer_return[p]) entry_d.answer_buffer = 1'b0;
                if (event_i[p].confirm) entry_d.confirm = 1'b1;
              end
            endcase
          end
        end

        // Confirmation acknowledged
        if (confirmed_i[d][e]) entry_d.confirm = 1'b0;

        // Stage 3
        if (finish_hit) begin
          entry_d.in_pipe = 1'b0;
          entry_d.denied = finish_info_i.denied;
          entry_d.writable = finish_info_i.writable;
          entry_d.local_snoop = finish_info_i.local_snoop;
          entry_d.peer_snoop = finish_info_i.peer_snoop;
          entry_d.snoop_shared = finish_info_i.snoop_shared;
          entry_d.answer_buffer = finish_info_i.answer_buffer;
          entry_d.write_busy = finish_info_i.write_busy;
          entry_d.rsp_pending = finish_info_i.rsp_pending;
        end
        if (finish_victim_hit && finish_info_i.victim) begin
          entry_d.in_pipe = 1'b0;
          entry_d.peer_snoop = 1'b1;
        end
        if (finish_victim_hit && finish_info_i.victim_behind) begin
          entry_d.back_inv_wait  = 1'b0;
          entry_d.back_inv_next  = 1'b1;
          entry_d.back_inv_probe = finish_info_i.denied;
        end

        // The entry of a finished peer read becomes its line's back-invalidation
        if (back_inv_hit) begin
          entry_d.kind = LC_SF_KIND_BACK_INV;
          entry_d.denied = 1'b0;
          entry_d.writable = 1'b0;
          entry_d.back_inv_next = 1'b0;
          entry_d.back_inv_probe = 1'b0;
          entry_d.peer_snoop = 1'b1;
        end

        // The buffers and copies are gone with a reset peer
        if (buffer_reset_i[d]) begin
          entry_d.answer_buffer = 1'b0;
          entry_d.confirm = 1'b0;
        end

        // Dirty write start
        if (dirty_hit) begin
          entry_d.write_needed = 1'b0;
          entry_d.write_busy   = 1'b1;
        end

        // Stage 1
        if (cancel_hit) entry_d = '0;
        if (victim_alloc_hit) entry_d = victim_entry_i;
        if (victim_behind_hit) entry_d.back_inv_wait = 1'b1;

        // Stage 0
        if (alloc_hit) entry_d = alloc_entry_i;
      end

      assign table_d[d][e] = entry_d;
    end

    // Each domain's table is its own array
    entry_t [Entries-1:0] domain_table_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        domain_table_q <= '0;
      end else begin
        domain_table_q <= table_d[d];
      end
    end

    assign table_q[d] = domain_table_q;
  end

  // Answer buffer count per domain
  logic [Domains-1:0][BufferCountWidth-1:0] buffers_used_q;
  logic [Domains-1:0][BufferCountWidth-1:0] buffers_used_d;

  assign buffer_free_o = buffers_used_q[victim_domain_i] < BufferCountWidth'(AnswerBuffers);

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      buffers_used_d[d] = buffers_used_q[d];
      if (buffer_give_i && buffer_give_domain_i == domain_t'(d)) begin
        buffers_used_d[d] = buffers_used_d[d] - 1'b1;
      end
      for (int p = 0; p < EventPorts; p++) begin
        if (buffer_return[p] && event_i[p].domain == domain_t'(d)) begin
          buffers_used_d[d] = buffers_used_d[d] - 1'b1;
        end
      end
      // The take comes from the stage 1 decision, so it is added last
      if (buffer_take_i && victim_domain_i == domain_t'(d)) begin
        buffers_used_d[d] = buffers_used_d[d] + 1'b1;
      end
      if (buffer_reset_i[d]) buffers_used_d[d] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffers_used_q <= '0;
    end else begin
      buffers_used_q <= buffers_used_d;
    end
  end

  always_comb begin
    for (int d = 0; d < MaxDomains; d++) begin
      for (int e = 0; e < Entries; e++) begin
        entry_o[d][e] = (d < Domains) ? table_q[d%Domains][e] : '0;
      end
    end
  end

`ifndef SYNTHESIS
  // One entry per line in every table
  logic duplicate_line;

  always_comb begin
    duplicate_line = 1'b0;
    for (int d = 0; d < Domains; d++) begin
      for (int e = 0; e < Entries; e++) begin
        for (int f = e + 1; f < Entries; f++) begin
          if (table_q[d][e].valid && table_q[d][f].valid &&
              table_q[d][e].line == table_q[d][f].line) begin
            duplicate_line = 1'b1;
          end
        end
      end
    end
  end

  a_one_entry_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate_line)
  else $error("lc_sf_table: two entries for one line");

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i |-> !table_q[lookup_domain_i][alloc_htn_o].valid && !lookup_entry_hit_o)
  else $error("lc_sf_table: allocation of a busy entry or line");

  a_alloc_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> alloc_found)
  else $error("lc_sf_table: allocation with no free entry");

  a_victim_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_alloc_i |-> victim_found)
  else $error("lc_sf_table: victim allocation with no free entry");

  a_victim_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_behind_i |-> victim_behind_o && victim_entry_hit && !victim_alloc_i)
  else $error("lc_sf_table: back-invalidation behind an entry that cannot take it");

  // The entry masks name the entry of the encoded HTN
  logic [Domains-1:0][Entries-1:0] victim_htn_entries;

  always_comb begin
    victim_htn_entries = '0;
    victim_htn_entries[victim_domain_i][victim_htn_o] = 1'b1;
  end

  a_victim_alloc_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_alloc_i |-> !victim_entry_hit && victim_free_first == victim_htn_entries)
  else $error("lc_sf_table: victim entry mask differs from the victim HTN");

  a_victim_behind_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_behind_i |-> victim_line_entries == victim_htn_entries)
  else $error("lc_sf_table: back-invalidation mask differs from the victim HTN");

  for (genvar d = 0; d < Domains; d++) begin : g_back_inv_checks
    a_back_inv_take :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        back_inv_take_i[d] |-> back_inv_valid_o[d])
    else $error("lc_sf_table: back-invalidation taken with none ready");
  end

  a_victim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_alloc_i |-> !table_q[victim_domain_i][victim_htn_o].valid &&
      !(alloc_i && lookup_domain_i == victim_domain_i && alloc_htn_o == victim_htn_o))
  else $error("lc_sf_table: victim entry not free");

  for (genvar p = 0; p < EventPorts; p++) begin : g_event_checks
    // An entry that stage 1 cancels in this cycle counts as free already
    a_event_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        event_valid_i[p] |-> table_q[event_i[p].domain][event_i[p].htn].valid &&
        !(cancel_i && (cancel_domain_i == event_i[p].domain) &&
          (cancel_htn_i == event_i[p].htn)))
    else $error("lc_sf_table: event for a free entry");

    a_event_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        event_valid_i[p] |->
        (event_i[p].kind == LC_SF_EV_PEER_ANSWER &&
         table_q[event_i[p].domain][event_i[p].htn].peer_snoop) ||
        (event_i[p].kind == LC_SF_EV_LOCAL_ANSWER &&
         table_q[event_i[p].domain][event_i[p].htn].local_snoop) ||
        (event_i[p].kind == LC_SF_EV_DONE &&
         table_q[event_i[p].domain][event_i[p].htn].rsp_pending) ||
        (event_i[p].kind == LC_SF_EV_WRITE_DONE &&
         table_q[event_i[p].domain][event_i[p].htn].write_busy))
    else $error("lc_sf_table: event for nothing outstanding");
  end

  for (genvar d = 0; d < Domains; d++) begin : g_buffer_checks
    logic [Entries-1:0] holders;

    always_comb begin
      for (int e = 0; e < Entries; e++) holders[e] = table_q[d][e].answer_buffer;
    end

    a_buffers_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        buffers_used_q[d] <= BufferCountWidth'(AnswerBuffers))
    else $error("lc_sf_table: more answer buffers in use than the peer has");

    a_buffers_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        holders
    ) <= int'(buffers_used_q[d]))
    else $error("lc_sf_table: entry holds an answer buffer that is not counted");
  end

  logic [Domains-1:0][Entries-1:0] confirm_flags;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      for (int e = 0; e < Entries; e++) confirm_flags[d][e] = table_q[d][e].confirm;
    end
  end

  a_confirmed_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (confirmed_i[Domains-1:0] & ~confirm_flags) == '0)
  else $error("lc_sf_table: confirmation for an entry that waits for none");

  a_buffer_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffer_take_i |-> buffer_free_o)
  else $error("lc_sf_table: answer buffer taken with none free");

  a_dirty_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dirty_start_i |-> table_q[dirty_domain_i][dirty_htn_i].write_needed &&
      !table_q[dirty_domain_i][dirty_htn_i].write_busy)
  else $error("lc_sf_table: dirty write without dirty data");
`endif

endmodule
