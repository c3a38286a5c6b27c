// ogv_fma_lane_chk: checker of an FMA lane's residue injection.
// Function : the armed flip is offered to at most one checker (one-hot
//            select), taken only where offered, by at most one checker per
//            cycle, withdrawn once taken (unless a new request came), and a
//            taken flip gives that checker's error one cycle later.
// Latency  : checks every clk edge outside reset.
// Handshake: none (observer only).
module ogv_fma_lane_chk #(
    localparam int unsigned NL = ogv_pkg::FMA_NCHK_LANE
) (
    input logic          clk,
    input logic          rst_ni,
    input logic          req_i,    // injection request (inj_i.valid)
    input logic [NL-1:0] offer_i,  // flip offered per checker
    input logic [NL-1:0] taken_i,  // flip applied this cycle
    input logic [NL-1:0] err_i     // registered checker errors
);

  a_offer_onehot :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(offer_i))
  else $error("ogv_fma_lane: residue flip offered to more than one checker");

  a_taken_offered :
  assert property (@(posedge clk) disable iff (!rst_ni) (taken_i & ~offer_i) == '0)
  else $error("ogv_fma_lane: residue flip taken where it was not offered");

  a_taken_onehot :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(taken_i))
  else $error("ogv_fma_lane: residue flip taken by more than one checker");

  a_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_ni) ((|taken_i) && !req_i) |=> offer_i == '0)
  else $error("ogv_fma_lane: residue flip still offered after it was taken");

  for (genvar k = 0; k < NL; k++) begin : g_err
    a_taken_err :
    assert property (@(posedge clk) disable iff (!rst_ni) taken_i[k] |=> err_i[k])
    else $error("ogv_fma_lane: taken residue flip %0d gave no error", k);
  end

endmodule
