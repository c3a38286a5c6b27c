// ogv_arb_chk: checker of the arbiters (ogv_arb_rr and ogv_arb_fixed).
// Function : grant one-hot (or none), only to a requester, valid exactly when
//            a request is present, index matching the grant. With ROUND_ROBIN
//            (clocked) also fairness: a requester that stays asserted sees at
//            most N-1 advanced grants to others before its own; without it
//            (ogv_arb_fixed) also grant to the lowest requester. The fixed
//            cell has no clock: bound into it, the checks are deferred
//            immediate assertions; with CLOCKED (instanced next to it with a
//            clock) they are also concurrent, sampled at every clk edge.
// Latency  : checks every clk edge outside reset (and combinationally).
// Handshake: none (observer only).
module ogv_arb_chk #(
    parameter  int unsigned N           = 4,
    parameter  bit          ROUND_ROBIN = 1'b1,
    parameter  bit          CLOCKED     = 1'b1,
    localparam int unsigned IDX_W       = (N > 1) ? $clog2(N) : 1
) (
    input logic             clk,
    input logic             rst_ni,
    input logic [    N-1:0] req_i,
    input logic             adv_i,
    input logic [    N-1:0] gnt_o,
    input logic [IDX_W-1:0] gnt_idx_o,
    input logic             gnt_valid_o
);

  localparam int unsigned WAIT_W = $clog2(N + 1);

  if (ROUND_ROBIN) begin : g_rr
    a_onehot :
    assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(gnt_o))
    else $error("ogv_arb: grant not one-hot");

    a_to_requester :
    assert property (@(posedge clk) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
    else $error("ogv_arb: grant to a non-requester");

    a_valid :
    assert property (@(posedge clk) disable iff (!rst_ni) gnt_valid_o == (|req_i))
    else $error("ogv_arb: gnt_valid_o disagrees with the requests");

    a_grant_when_valid :
    assert property (@(posedge clk) disable iff (!rst_ni) gnt_valid_o |-> gnt_o != '0)
    else $error("ogv_arb: valid without a grant");

    a_index :
    assert property (@(posedge clk) disable iff (!rst_ni) gnt_valid_o |-> gnt_o[gnt_idx_o])
    else $error("ogv_arb: index does not match the grant");

    // Advanced grants to others while requester i waits.
    for (genvar i = 0; i < N; i++) begin : g_fair
      logic [WAIT_W-1:0] wait_q;
      always_ff @(posedge clk) begin
        if (!rst_ni || !req_i[i] || (adv_i && gnt_o[i])) begin
          wait_q <= '0;
        end else if (adv_i && gnt_valid_o && (wait_q != WAIT_W'(N))) begin
          wait_q <= wait_q + 1'b1;
        end
      end
      a_fair :
      assert property (@(posedge clk) disable iff (!rst_ni) wait_q < WAIT_W'(N))
      else $error("ogv_arb: requester %0d starved", i);
    end
  end else begin : g_fixed
    // The fixed-priority arbiter has no clock, reset or advance.
    logic unused_fixed;
    assign unused_fixed = adv_i;
    if (CLOCKED) begin : g_conc
      // Concurrent twins of the proof's properties, same names.
      a_onehot :
      assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(gnt_o))
      else $error("ogv_arb_fixed: grant not one-hot");

      a_to_requester :
      assert property (@(posedge clk) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
      else $error("ogv_arb_fixed: grant to a non-requester");

      a_valid :
      assert property (@(posedge clk) disable iff (!rst_ni) gnt_valid_o == (|req_i))
      else $error("ogv_arb_fixed: gnt_valid_o disagrees with the requests");

      a_lowest :
      assert property (@(posedge clk) disable iff (!rst_ni)
          gnt_o == '0 || ((gnt_o - 1'b1) & req_i) == '0)
      else $error("ogv_arb_fixed: grant not to the lowest requester");

      a_index :
      assert property (@(posedge clk) disable iff (!rst_ni) gnt_valid_o |-> gnt_o[gnt_idx_o])
      else $error("ogv_arb_fixed: index does not match the grant");
    end else begin : g_no_clk
      logic unused_clk;
      assign unused_clk = clk ^ rst_ni;
    end
    always_comb begin
      a_onehot : assert #0 ($onehot0(gnt_o));
      a_to_requester : assert #0 ((gnt_o & ~req_i) == '0);
      a_valid : assert #0 (gnt_valid_o == (|req_i));
      a_lowest : assert #0 (((gnt_o - 1'b1) & req_i) == '0 || gnt_o == '0);
      a_index : assert #0 (!gnt_valid_o || gnt_o[gnt_idx_o]);
    end
  end

endmodule
