// Home actions of one operation from its kind, source and the filter state
//
// This is the home actions table of the coherence rules with one case per
// operation and one branch per row. The result assumes the label check
// allows the operation, and stage 3 turns snoops into probes and drops the
// filter write when it does not.

module lc_sf_decide
  import lc_pkg::*;
  import lc_sf_pkg::*;
#(
    parameter type decision_t = lc_sf_decision_t
) (
    input  lc_sf_op_e    op_i,
    input  lc_sf_src_e   source_i,
    input  lc_sf_state_e state_i,
    input  logic         recovery_i,
    input  logic         answer_buffer_free_i,
    output decision_t    decision_o
);

  logic peer_holds;
  logic peer;

  assign peer_holds = state_i != LC_SF_I;
  assign peer = source_i == LC_SF_SRC_PEER;

  always_comb begin
    decision_o = '0;
    decision_o.snoop_local = LC_SF_SNP_NONE;
    decision_o.snoop_peer = LC_SF_SNP_NONE;
    decision_o.filter_new = LC_SF_I;
    decision_o.grant_writable = LC_SF_GRANT_NONE;
    decision_o.grant_read_only = LC_SF_GRANT_NONE;

    unique case (op_i)
      // Reads
      LC_SF_OP_READ_SHARED: begin
        decision_o.filter_read = 1'b1;
        decision_o.checked = 1'b1;
        decision_o.mem_data = 1'b1;
        if (peer) begin
          // S may be left over from a snoop-shared that met the peer's release
          decision_o.snoop_local = LC_SF_SNP_SHARED;
          decision_o.filter_write = 1'b1;
          decision_o.filter_new = LC_SF_S;
          decision_o.new_way = !peer_holds;
          decision_o.untracked = state_i == LC_SF_U;
          decision_o.grant_writable = LC_SF_GRANT_S;
          decision_o.grant_read_only = LC_SF_GRANT_S;
        end else if (state_i == LC_SF_U && !recovery_i && answer_buffer_free_i) begin
          // Both dies keep S
          decision_o.snoop_peer = LC_SF_SNP_SHARED;
          decision_o.filter_write = 1'b1;
          decision_o.filter_new = LC_SF_S;
          decision_o.grant_writable = LC_SF_GRANT_S;
          decision_o.grant_read_only = LC_SF_GRANT_S;
        end else if (state_i == LC_SF_U || recovery_i) begin
          decision_o.snoop_peer = LC_SF_SNP_INV;
          decision_o.filter_write = peer_holds;
          decision_o.grant_writable = LC_SF_GRANT_E;
          decision_o.grant_read_only = LC_SF_GRANT_S;
        end else if (state_i == LC_SF_S) begin
          decision_o.grant_writable  = LC_SF_GRANT_S;
          decision_o.grant_read_only = LC_SF_GRANT_S;
        end else begin
          decision_o.grant_writable  = LC_SF_GRANT_E;
          decision_o.grant_read_only = LC_SF_GRANT_S;
        end
      end

      LC_SF_OP_READ_UNIQUE, LC_SF_OP_CLEAN_UNIQUE: begin
        decision_o.filter_read = 1'b1;
        decision_o.checked = 1'b1;
        decision_o.mem_data = 1'b1;
        decision_o.grant_writable = LC_SF_GRANT_E;
        decision_o.grant_read_only = LC_SF_GRANT_E;
        if (peer) begin
          decision_o.snoop_local = LC_SF_SNP_INV;
          decision_o.filter_write = 1'b1;
          decision_o.filter_new = LC_SF_U;
          decision_o.new_way = !peer_holds;
          if (op_i == LC_SF_OP_CLEAN_UNIQUE && peer_holds) begin
            // The peer kept its copy, so it needs no data
            decision_o.mem_data = 1'b0;
            decision_o.grant_writable = LC_SF_GRANT_UNIQUE_ONLY;
            decision_o.grant_read_only = LC_SF_GRANT_UNIQUE_ONLY;
          end
          decision_o.untracked = op_i == LC_SF_OP_READ_UNIQUE && state_i == LC_SF_U;
        end else if (peer_holds || recovery_i) begin
          decision_o.snoop_peer   = LC_SF_SNP_INV;
          decision_o.filter_write = peer_holds;
        end
      end

      // Releases
      LC_SF_OP_WRITE_BACK: begin
        decision_o.checked   = 1'b1;
        decision_o.mem_write = 1'b1;
        if (peer) begin
          decision_o.filter_read = 1'b1;
          decision_o.filter_write = peer_holds;
          decision_o.untracked = state_i != LC_SF_U;
        end
      end

      LC_SF_OP_EVICT: begin
        decision_o.filter_read = 1'b1;
        decision_o.filter_write = peer_holds;
        decision_o.untracked = !peer_holds;
      end

      // Page recall, one line
      LC_SF_OP_RECALL: begin
        decision_o.filter_read = 1'b1;
        decision_o.snoop_local = LC_SF_SNP_INV;
        if (peer_holds || recovery_i) begin
          decision_o.snoop_peer   = LC_SF_SNP_INV;
          decision_o.filter_write = peer_holds;
        end
      end

      LC_SF_OP_DIRTY_WRITE: begin
        decision_o.mem_write = 1'b1;
      end

      default: begin
      end
    endcase
  end

`ifndef SYNTHESIS
  // Probes are made in stage 3, and only a local read-shared downgrades the peer
  always_comb begin
    a_no_probe_decided :
    assert final (decision_o.snoop_local != LC_SF_SNP_PROBE &&
                  decision_o.snoop_peer != LC_SF_SNP_PROBE)
    else $error("lc_sf_decide: probe decided before the label result");

    a_peer_snoop_shared :
    assert final (decision_o.snoop_peer != LC_SF_SNP_SHARED ||
                  (op_i == LC_SF_OP_READ_SHARED && !peer && answer_buffer_free_i))
    else $error("lc_sf_decide: snoop-shared to the peer outside a local read-shared");

    a_new_way_peer_only :
    assert final (!decision_o.new_way || (peer && decision_o.filter_write))
    else $error("lc_sf_decide: new way for an operation that does not take one");

    a_write_reads :
    assert final (!decision_o.filter_write || decision_o.filter_read)
    else $error("lc_sf_decide: filter write without a filter read");
  end
`endif

endmodule
