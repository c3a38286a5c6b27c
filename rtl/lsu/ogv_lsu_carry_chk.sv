// ogv_lsu_carry_chk: bound checker of ogv_lsu_ld_carry (carried boundary beats).
// Function : concurrent assertions: a claim only on a hit; at most one carry
//            slot takes a beat and at most one is read in a cycle; no two
//            claimed carry slots name the same landing entry or the same
//            destination slot; a carried beat is supplied only for a landing
//            read of the cycle before.
// Latency  : none (checker).
// Handshake: none.
module ogv_lsu_carry_chk #(
    parameter int unsigned NCP = 8,
    parameter int unsigned LAW = 7,
    parameter int unsigned SIW = 3
) (
    input logic                    clk,
    input logic                    rst_ni,
    input logic                    claim_i,
    input logic                    hit_o,
    input logic                    lb_rd_i,
    input logic                    ovr_o,
    input logic [NCP-1:0]          pv_q,
    input logic [NCP-1:0]          p_land,
    input logic [NCP-1:0]          p_read,
    input logic [NCP-1:0][LAW-1:0] pent_q,
    input logic [NCP-1:0][SIW-1:0] pdst_q
);

  logic dup;
  logic rd_q;  // lb_rd_i of the previous cycle

  always_ff @(posedge clk) begin
    if (!rst_ni) rd_q <= 1'b0;
    else rd_q <= lb_rd_i;
  end

  always_comb begin
    dup = 1'b0;
    for (int a = 0; a < NCP; a++) begin
      for (int b = a + 1; b < NCP; b++) begin
        if (pv_q[a] && pv_q[b] && (pent_q[a] == pent_q[b] || pdst_q[a] == pdst_q[b])) dup = 1'b1;
      end
    end
  end

  a_claim_hit :
  assert property (@(posedge clk) disable iff (!rst_ni) claim_i |-> hit_o)
  else $error("carried beat claimed without a hit");

  a_land_one :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(p_land))
  else $error("two carry slots took a beat in one cycle");

  a_read_one :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(p_read))
  else $error("two carry slots matched one landing read");

  a_no_dup :
  assert property (@(posedge clk) disable iff (!rst_ni) !dup)
  else $error("two carry slots for one landing entry or one load slot");

  a_ovr_after_read :
  assert property (@(posedge clk) disable iff (!rst_ni) ovr_o |-> rd_q)
  else $error("carried beat supplied without a landing read");

endmodule
