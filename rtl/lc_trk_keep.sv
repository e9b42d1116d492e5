// Dirty snoop answers to the peer, orphaned write-backs and recovery done
//
// Every dirty answer to a snoop from the link takes a line slot of its domain
// when lc_trk takes it from the port, and holds it until the link has
// acknowledged the slot that carried it. An answer to a snoop-shared also
// waits for ANSWER_WRITTEN, in one of the first AnswerBuffers slots. A reset
// of the peer die turns every held slot, and a later dirty answer to a snoop
// of the old session, into an orphaned write-back. A write of
// COH_RECOVERY after a peer reset arms RECOVERED, which leaves once the domain
// has nothing of the reset left to send.

module lc_trk_keep
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    localparam int unsigned KeepSlots = AnswerBuffers + PeerSnoopLimit + Cfg.replay_depth,
    localparam int unsigned KeepSlotWidth = $clog2(KeepSlots)
) (
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic session_reset_i,
    input logic peer_fresh_i,

    // Snoops from the link handed to lc_port, and the answers lc_trk takes
    input  logic                             link_snp_valid_i,
    input  domain_t                          link_snp_domain_i,
    input  logic                             answer_valid_i,
    input  domain_t                          answer_domain_i,
    input  htn_field_t                       answer_htn_i,
    input  lc_answer_e                       answer_kind_i,
    input  logic                             answer_probe_i,
    input  logic                             answer_shared_i,
    input  line_offset_t                     answer_line_i,
    input  line_data_t                       answer_data_i,
    output logic                             answer_stale_o,
    output logic         [KeepSlotWidth-1:0] answer_slot_o,
    output logic         [   MaxDomains-1:0] owed_o,

    // ANSWER_WRITTEN from the peer home
    input logic       written_valid_i,
    input domain_t    written_domain_i,
    input htn_field_t written_htn_i,

    // Recovery done written by software, and the domains that still have
    // coherent requests to the peer
    input logic [MaxDomains-1:0] recovery_i,
    input logic [MaxDomains-1:0] peer_busy_i,

    // Packets offered per domain
    output logic         [MaxDomains-1:0]                    orphan_valid_o,
    output logic         [MaxDomains-1:0][KeepSlotWidth-1:0] orphan_slot_o,
    output line_offset_t [MaxDomains-1:0]                    orphan_line_o,
    output logic         [MaxDomains-1:0]                    recovered_valid_o,

    // Line read for a dirty answer or an orphaned write-back
    input  logic                           read_i,
    input  domain_t                        read_domain_i,
    input  logic       [KeepSlotWidth-1:0] read_slot_i,
    output line_data_t                     read_data_o,

    // Packets that entered the transmit queue
    input logic                        answer_sent_i,
    input logic                        orphan_sent_i,
    input logic                        recovered_sent_i,
    input domain_t                     sent_domain_i,
    input logic    [KeepSlotWidth-1:0] sent_slot_i,

    // Fresh slots as lc_sched stores them, and the replay windows
    input logic                         store_valid_i,
    input domain_t                      store_domain_i,
    input seq_t                         store_seq_i,
    input logic    [BeatIndexWidth-1:0] store_beat_i,
    input logic    [     DataWidth-1:0] store_data_i,
    input seq_t    [    MaxDomains-1:0] oldest_seq_i,
    input seq_t    [    MaxDomains-1:0] next_seq_i
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned DomainBits = (NumDomains > 1) ? $clog2(NumDomains) : 1;
  localparam int unsigned RamDepth = KeepSlots << DomainBits;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned CountWidth = $clog2(PeerSnoopLimit + 1) + 1;
  localparam int unsigned QueueDepth = Cfg.tx_queue_depth;
  localparam int unsigned QueueIndexWidth = $clog2(QueueDepth);

  typedef logic [KeepSlotWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [RamAddrWidth-1:0] ram_addr_t;
  typedef logic [QueueIndexWidth:0] queue_ptr_t;

  // The domain takes the low address bits, so the read address needs no adder
  function automatic ram_addr_t ram_addr(domain_t domain, slot_t slot);
    return ram_addr_t'({slot, domain[DomainBits-1:0]});
  endfunction

  logic peer_reset;
  logic answer_dirty;
  logic session_seen_q;

  // The first session after our own reset finds the peer fresh too, and
  // there is nothing to recover from then
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) session_seen_q <= 1'b0;
    else if (session_reset_i) session_seen_q <= 1'b1;
  end

  assign peer_reset   = session_reset_i && peer_fresh_i;
  assign answer_dirty = answer_valid_i && answer_kind_i == LC_ANSWER_DIRTY && !answer_probe_i;

  // Dirty answers as their slots are built. Only lc_trk sends SNP_RSP_DAT,
  // and each takes a data slot of its own, so the kind and opcode suffice.
  /* verilator lint_off UNUSEDSIGNAL */
  lc_slot_ctrl_t store_ctrl;
  lc_pkt_t store_pkt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic answer_built;

  assign store_ctrl = lc_slot_ctrl_t'(store_data_i[DataWidth-1-:SlotCtrlWidth]);
  assign store_pkt = lc_pkt_t'(store_data_i[PktWidth-1:0]);
  assign answer_built = store_valid_i && store_beat_i == '0 && store_ctrl.kind == LC_SLOT_DATA &&
      store_pkt.opcode == LC_OP_SNP_RSP_DAT && !session_reset_i;

  logic  [MaxDomains-1:0] stale;
  slot_t [MaxDomains-1:0] free_slot;
  logic  [MaxDomains-1:0] free_found;

  assign answer_stale_o = answer_valid_i && (stale[answer_domain_i] || peer_reset);
  assign answer_slot_o  = free_slot[answer_domain_i];

  for (genvar d = 0; d < MaxDomains; d++) begin : g_domain
    if (d < NumDomains) begin : g_used
      logic [KeepSlots-1:0] valid_q;
      logic [KeepSlots-1:0] kept_q;
      logic [KeepSlots-1:0] orphan_q;
      logic [KeepSlots-1:0] queued_q;
      logic [KeepSlots-1:0] built_q;
      htn_field_t htn_q[KeepSlots];
      line_offset_t line_q[KeepSlots];
      seq_t seq_q[KeepSlots];
      slot_t queue_q[QueueDepth];
      queue_ptr_t queue_head_q;
      queue_ptr_t queue_tail_q;
      count_t outstanding_q;
      count_t stale_q;
      logic recovering_q;
      logic recover_q;
      logic offer_q;
      slot_t offer_slot_q;
      line_offset_t offer_line_q;
      logic recovered_q;

      logic snoop_in;
      logic answer_in;
      logic dirty_in;
      logic written_in;
      logic answer_out;
      logic orphan_out;
      logic [KeepSlots-1:0] free_request;
      logic [KeepSlots-1:0] written_match;
      logic orphan_found;
      slot_t orphan_first;

      assign snoop_in   = link_snp_valid_i && link_snp_domain_i == domain_t'(d);
      assign answer_in  = answer_valid_i && answer_domain_i == domain_t'(d);
      assign dirty_in   = answer_dirty && answer_domain_i == domain_t'(d);
      assign written_in = written_valid_i && written_domain_i == domain_t'(d);
      assign answer_out = answer_sent_i && sent_domain_i == domain_t'(d);
      assign orphan_out = orphan_sent_i && sent_domain_i == domain_t'(d);
      assign stale[d]   = stale_q != '0;

      logic queue_push;
      logic queue_pop;
      logic queue_empty;
      logic queue_full;
      slot_t built_slot;
      logic [KeepSlots-1:0] acked;
      logic [KeepSlots-1:0] released;

      assign queue_push = answer_out;
      assign queue_pop = answer_built && store_domain_i == domain_t'(d);
      assign queue_empty = queue_head_q == queue_tail_q;
      assign queue_full = queue_tail_q == {~queue_head_q[QueueIndexWidth],
                                           queue_head_q[QueueIndexWidth-1:0]};
      assign built_slot = queue_q[queue_head_q[QueueIndexWidth-1:0]];

      // Kept answers take the answer buffers, every other dirty line a slot above them
      always_comb begin
        for (int s = 0; s < KeepSlots; s++) begin
          if (answer_shared_i && !answer_stale_o)
            free_request[s] = !valid_q[s] && s < AnswerBuffers;
          else free_request[s] = !valid_q[s] && s >= AnswerBuffers;
          written_match[s] = valid_q[s] && kept_q[s] && !orphan_q[s] && htn_q[s] == written_htn_i;
        end
      end

      // A built slot is acknowledged once it has left the replay window
      always_comb begin
        for (int s = 0; s < KeepSlots; s++) begin
          acked[s] = built_q[s] &&
              seq_t'(seq_q[s] - oldest_seq_i[d]) >= seq_t'(next_seq_i[d] - oldest_seq_i[d]);
          released[s] = (acked[s] && !kept_q[s]) ||
              (written_in && written_match[s] && !(queued_q[s] || built_q[s])) ||
              (orphan_out && sent_slot_i == slot_t'(s) && orphan_q[s]);
        end
      end

      lc_trk_pick #(
          .Width(KeepSlots)
      ) u_free (
          .request_i(free_request),
          .valid_o  (free_found[d]),
          .index_o  (free_slot[d])
      );

      lc_trk_pick #(
          .Width(KeepSlots)
      ) u_orphan (
          .request_i(orphan_q),
          .valid_o  (orphan_found),
          .index_o  (orphan_first)
      );

      // Slot state
      //
      // ANSWER_WRITTEN for an answer still on its way only clears kept, and
      // the ack then frees the slot, so the slot number is never in the
      // transmit order twice.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q  <= '0;
          kept_q   <= '0;
          orphan_q <= '0;
          queued_q <= '0;
          built_q  <= '0;
        end else begin
          for (int s = 0; s < KeepSlots; s++) begin
            if (released[s]) begin
              valid_q[s]  <= 1'b0;
              orphan_q[s] <= 1'b0;
            end
            if (acked[s]) built_q[s] <= 1'b0;
            if (written_in && written_match[s]) kept_q[s] <= 1'b0;

            if (queue_push && sent_slot_i == slot_t'(s)) queued_q[s] <= 1'b1;
            if (queue_pop && built_slot == slot_t'(s)) begin
              queued_q[s] <= 1'b0;
              built_q[s]  <= 1'b1;
            end

            if (session_reset_i) begin
              queued_q[s] <= 1'b0;
              built_q[s]  <= 1'b0;
              if (peer_reset && valid_q[s] && !released[s]) orphan_q[s] <= 1'b1;
            end

            if (dirty_in && free_slot[d] == slot_t'(s)) begin
              valid_q[s]  <= 1'b1;
              kept_q[s]   <= answer_shared_i && !answer_stale_o;
              orphan_q[s] <= answer_stale_o;
              queued_q[s] <= 1'b0;
              built_q[s]  <= 1'b0;
            end
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (dirty_in) begin
          htn_q[free_slot[d]]  <= answer_htn_i;
          line_q[free_slot[d]] <= answer_line_i;
        end
        if (queue_pop) seq_q[built_slot] <= store_seq_i;
        if (queue_push) queue_q[queue_tail_q[QueueIndexWidth-1:0]] <= sent_slot_i;
      end

      // Transmit order of the answers queued and not yet built
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          queue_head_q <= '0;
          queue_tail_q <= '0;
        end else if (session_reset_i) begin
          queue_head_q <= '0;
          queue_tail_q <= '0;
        end else begin
          if (queue_pop) queue_head_q <= queue_head_q + 1'b1;
          if (queue_push) queue_tail_q <= queue_tail_q + 1'b1;
        end
      end

      // Answers the port still owes for snoops of a session the peer did not survive
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          outstanding_q <= '0;
          stale_q       <= '0;
        end else begin
          outstanding_q <= outstanding_q + count_t'(snoop_in) - count_t'(answer_in);
          if (peer_reset) stale_q <= outstanding_q - count_t'(answer_in);
          else if (answer_in && stale_q != '0) stale_q <= stale_q - 1'b1;
        end
      end

      // Offers, registered, so a packet sent is out of the offer before the
      // domain's next decision. Nothing is offered in the cycle of a new
      // session, because the slot states change under it.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          recovering_q <= 1'b0;
          recover_q    <= 1'b0;
          offer_q      <= 1'b0;
          offer_slot_q <= '0;
          offer_line_q <= '0;
          recovered_q  <= 1'b0;
        end else begin
          if (peer_reset && session_seen_q) recovering_q <= 1'b1;
          else if (recovered_sent_i && sent_domain_i == domain_t'(d)) recovering_q <= 1'b0;
          if (recovery_i[d] && recovering_q) recover_q <= 1'b1;
          else if (recovered_sent_i && sent_domain_i == domain_t'(d)) recover_q <= 1'b0;
          offer_q <= orphan_found && !orphan_out && !session_reset_i;
          offer_slot_q <= orphan_first;
          offer_line_q <= line_q[orphan_first];
          recovered_q  <= recover_q && !recovered_sent_i && !orphan_found && stale_q == '0 &&
              !peer_busy_i[d];
        end
      end

      assign orphan_valid_o[d] = offer_q;
      assign orphan_slot_o[d] = offer_slot_q;
      assign orphan_line_o[d] = offer_line_q;
      assign recovered_valid_o[d] = recovered_q;
      assign owed_o[d] = outstanding_q != '0;

`ifndef SYNTHESIS
      logic  popped_q;
      slot_t popped_slot_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          popped_q      <= 1'b0;
          popped_slot_q <= '0;
        end else begin
          popped_q      <= queue_pop && !session_reset_i;
          popped_slot_q <= built_slot;
        end
      end

      a_slot_free :
      assert property (@(posedge clk_i) disable iff (!rst_ni) dirty_in |-> free_found[d])
      else $error("lc_trk_keep: no line slot for a dirty answer of domain %0d", d);

      a_written_known :
      assert property (@(posedge clk_i) disable iff (!rst_ni) written_in |-> $onehot(written_match))
      else $error("lc_trk_keep: ANSWER_WRITTEN for no kept answer of domain %0d", d);

      a_sent_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (answer_out || orphan_out) |-> valid_q[sent_slot_i])
      else $error("lc_trk_keep: line sent from a free slot of domain %0d", d);

      a_sent_offered :
      assert property (@(posedge clk_i) disable iff (!rst_ni) orphan_out |-> orphan_q[sent_slot_i])
      else $error("lc_trk_keep: orphan of domain %0d sent from a slot without one", d);

      a_answers_owed :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          answer_in |-> outstanding_q != '0 || snoop_in)
      else $error("lc_trk_keep: answer of domain %0d for no snoop handed to the port", d);

      a_queue_room :
      assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> !queue_full)
      else $error("lc_trk_keep: more dirty answers of domain %0d queued than the queue holds", d);

      a_built_queued :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          queue_pop |-> !queue_empty && valid_q[built_slot] && queued_q[built_slot])
      else $error("lc_trk_keep: dirty answer of domain %0d built that was not queued", d);

      a_built_in_window :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          popped_q |-> built_q[popped_slot_q] && !acked[popped_slot_q])
      else $error("lc_trk_keep: dirty answer of domain %0d built outside the replay window", d);
`endif
    end else begin : g_unused
      assign stale[d] = 1'b0;
      assign free_slot[d] = '0;
      assign free_found[d] = 1'b0;
      assign orphan_valid_o[d] = 1'b0;
      assign orphan_slot_o[d] = '0;
      assign orphan_line_o[d] = '0;
      assign recovered_valid_o[d] = 1'b0;
      assign owed_o[d] = 1'b0;
    end
  end

  lc_ram_1r1w #(
      .Depth(RamDepth),
      .Width(LineWidth)
  ) u_lines (
      .clk_i  (clk_i),
      .we_i   (answer_dirty),
      .waddr_i(ram_addr(answer_domain_i, free_slot[answer_domain_i])),
      .wdata_i(answer_data_i),
      .re_i   (read_i),
      .raddr_i(ram_addr(read_domain_i, read_slot_i)),
      .rdata_o(read_data_o)
  );

endmodule
