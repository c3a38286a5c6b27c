// ogv_lsu_idx_chk: bound checker of the index readers' error flags.
// Function : concurrent assertions on the per-entry uncorrectable-index flag
//            of an index reader (ogv_lsu_idx) as its user applies it: a flag
//            is set only for an entry whose descriptor is indexed (an access
//            of another kind never sees one), and no flag survives a flush.
// Latency  : none (checker).
// Handshake: none.
module ogv_lsu_idx_chk #(
    parameter int unsigned NENT = 8
) (
    input logic                                    clk,
    input logic                                    rst_ni,
    input logic                                    flush_i,
    // per-entry flag and the descriptor of the access holding the entry
    input logic                   [NENT-1:0]       ue,
    input ogv_lsu_pkg::acc_desc_t [NENT-1:0]       desc
);

  for (genvar e = 0; e < NENT; e++) begin : g_ent
    a_ue_indexed :
    assert property (@(posedge clk) disable iff (!rst_ni) ue[e] |-> desc[e].indexed)
    else $error("index-error flag set for an entry that holds a non-indexed access");
  end

  a_ue_flush :
  assert property (@(posedge clk) disable iff (!rst_ni) flush_i |=> ue == '0)
  else $error("index-error flag survived a flush");

endmodule
