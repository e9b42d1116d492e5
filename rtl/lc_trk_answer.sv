// Snoop answer pools
//
// Answers to the peer's snoops wait here per domain without a tracker. The
// home keeps at most PeerSnoopLimit snoops of a domain outstanding, so a pool
// never fills. An answer waits only for releases, and one that waits for a
// release still without a tracker must not hold back the others, so any
// ready answer may go, the lowest entry first.

module lc_trk_answer
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type answer_t = logic,
    localparam int unsigned NumDomains = Cfg.num_domains,
    localparam int unsigned AnswerDepth = PeerSnoopLimit,
    localparam int unsigned AnswerPtrWidth = $clog2(AnswerDepth)
) (
    input logic clk_i,
    input logic rst_ni,
    // A new session after a reset of the peer die empties every pool
    input logic peer_reset_i,

    // New answer from lc_port
    input logic    push_valid_i,
    input domain_t push_domain_i,
    input answer_t push_answer_i,

    // Answer sent, and a write-back or evict sent for the first time, in the
    // domain of the packet transfer
    input logic                         pop_valid_i,
    input domain_t                      pop_domain_i,
    input logic    [AnswerPtrWidth-1:0] pop_index_i,
    input logic                         release_sent_i,

    // Lowest ready entry of each domain
    output logic    [NumDomains-1:0]                     ready_o,
    output answer_t [NumDomains-1:0]                     head_o,
    output logic    [NumDomains-1:0][AnswerPtrWidth-1:0] index_o,

    // Pools with an answer still waiting for a release
    output logic [NumDomains-1:0] blocked_o
);

  typedef logic [AnswerPtrWidth-1:0] answer_ptr_t;

  for (genvar d = 0; d < NumDomains; d++) begin : g_answer
    answer_t pool_q[AnswerDepth];
    logic [AnswerDepth-1:0] valid_q;
    logic [7:0] sent_q;
    logic [AnswerDepth-1:0] ready;
    logic free_found;
    answer_ptr_t free_index;
    logic push;
    logic pop;

    assign push = push_valid_i && push_domain_i == domain_t'(d);
    assign pop  = pop_valid_i && pop_domain_i == domain_t'(d);

    // An entry may go once the releases counted before it have all been sent.
    // The flag is registered from the next pool and count, so the pick starts
    // at a flop. A release sent this cycle moves every entry one step closer,
    // and ready(behind - 1) is ready(behind) except at 128, or behind == 1.
    // The flag of a new answer is worked out once, beside those of the
    // entries, so that the push only selects it.
    logic [AnswerDepth-1:0] ready_q;
    logic [AnswerDepth-1:0] ready_d;
    logic step;
    logic new_ready;

    assign step = release_sent_i && pop_domain_i == domain_t'(d);

    function automatic logic entry_ready(logic [7:0] releases, logic [7:0] sent, logic stepped);
      logic [7:0] behind;
      logic stay_ready;
      logic step_ready;
      behind = releases - sent;
      stay_ready = behind == '0 || behind[7];
      step_ready = behind == 8'd1 || (stay_ready && behind != 8'h80);
      return stepped ? step_ready : stay_ready;
    endfunction

    assign new_ready = entry_ready(push_answer_i.releases, sent_q, step);

    always_comb begin
      for (int i = 0; i < AnswerDepth; i++) begin
        logic taken;
        logic kept;
        taken = push && free_index == answer_ptr_t'(i);
        kept = valid_q[i] && !(pop && pop_index_i == answer_ptr_t'(i)) &&
            entry_ready(pool_q[i].releases, sent_q, step);
        ready_d[i] = !peer_reset_i && (taken ? new_ready : kept);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) ready_q <= '0;
      else ready_q <= ready_d;
    end

    assign ready = ready_q;

    lc_trk_pick #(
        .Width(AnswerDepth)
    ) u_ready (
        .request_i(ready),
        .valid_o  (ready_o[d]),
        .index_o  (index_o[d])
    );

    lc_trk_pick #(
        .Width(AnswerDepth)
    ) u_free (
        .request_i(~valid_q),
        .valid_o  (free_found),
        .index_o  (free_index)
    );

    assign head_o[d] = pool_q[index_o[d]];
    assign blocked_o[d] = |(valid_q & ~ready_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int i = 0; i < AnswerDepth; i++) pool_q[i] <= '0;
        valid_q <= '0;
        sent_q  <= '0;
      end else begin
        if (peer_reset_i) begin
          valid_q <= '0;
        end else begin
          if (pop) valid_q[pop_index_i] <= 1'b0;
          if (push) begin
            pool_q[free_index]  <= push_answer_i;
            valid_q[free_index] <= 1'b1;
          end
        end
        if (release_sent_i && pop_domain_i == domain_t'(d)) sent_q <= sent_q + 1'b1;
      end
    end

`ifndef SYNTHESIS
    a_answer_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> free_found)
    else $error("lc_trk_answer: more than PeerSnoopLimit snoop answers queued in a domain");

    logic [AnswerDepth-1:0] ready_now;

    always_comb begin
      for (int i = 0; i < AnswerDepth; i++) begin
        logic [7:0] behind;
        behind = pool_q[i].releases - sent_q;
        ready_now[i] = valid_q[i] && (behind == '0 || behind[7]);
      end
    end

    a_ready_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q == ready_now)
    else $error("lc_trk_answer: registered ready flags of domain %0d differ from the pool", d);

    a_answer_pop_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> valid_q[pop_index_i])
    else $error("lc_trk_answer: answer sent from an empty pool entry");
`endif
  end

endmodule
