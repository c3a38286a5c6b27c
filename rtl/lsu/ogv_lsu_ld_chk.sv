// ogv_lsu_ld_chk: bound checker of ogv_lsu_ld_ctl (AR/R side of the LSU).
// Function : concurrent assertions: AR valid held until ready with a stable
//            payload, bursts of at most 8 beats aligned to their size (a
//            narrow burst, of an indexed element, is one beat) and not
//            crossing 4 KB, at most nrd_out read bursts outstanding (AR
//            accepted, RLAST not seen), R only for an ID in use, landing-buffer
//            reservation within its size, allocation only of a free slot.
// Latency  : none (checker).
// Handshake: none.
module ogv_lsu_ld_chk #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NLS = ogv_lsu_pkg::nld_slots(CFG),
    localparam int unsigned   SIW = (NLS > 1) ? $clog2(NLS) : 1,
    localparam int unsigned   LAW = $clog2(CFG.ldb_depth)
) (
    input logic                           clk,
    input logic                           rst_ni,
    input logic                           arvalid_o,
    input logic                           arready_i,
    input logic [  ogv_pkg::AXI_ID_W-1:0] arid_o,
    input logic [ogv_pkg::AXI_ADDR_W-1:0] araddr_o,
    input logic [                    7:0] arlen_o,
    input logic [                    2:0] arsize_o,
    input logic                           rvalid_i,
    input logic                           rlast_i,
    input logic [  ogv_pkg::AXI_ID_W-1:0] rid_i,
    input logic [                NLS-1:0] slot_free,
    input logic                           alloc,
    input logic [                SIW-1:0] free_idx,
    input logic                           ar_load,
    input logic [                SIW-1:0] arq_slot,
    input logic [                  LAW:0] lres_q,
    input logic [                  LAW:0] lrd_q
);

  localparam int unsigned BB = ogv_pkg::axi_strb_w(CFG);
  localparam int unsigned OFF_W = $clog2(BB);
  localparam int unsigned CNT_W = $clog2(CFG.nrd_out + 2);

  logic [CNT_W-1:0] outst_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      outst_q <= '0;
    end else begin
      outst_q <= outst_q + CNT_W'(arvalid_o && arready_i) - CNT_W'(rvalid_i && rlast_i);
    end
  end

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_ni) arvalid_o && !arready_i |=> arvalid_o)
  else $error("AR valid dropped before ready");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_ni) arvalid_o && !arready_i |=> $stable(
      {arid_o, araddr_o, arlen_o, arsize_o}
  ))
  else $error("AR payload changed while stalled");

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_ni)
      arvalid_o |-> arlen_o < 8'(ogv_pkg::AXI_MAX_BURST))
  else $error("AR burst longer than 8 beats");

  a_ar_align :
  assert property (@(posedge clk) disable iff (!rst_ni)
      arvalid_o |-> (araddr_o[OFF_W-1:0] & OFF_W'((32'd1 << arsize_o) - 32'd1)) == '0)
  else $error("AR address not aligned to the burst size");

  a_ar_size :
  assert property (@(posedge clk) disable iff (!rst_ni)
      arvalid_o |-> arsize_o <= 3'(OFF_W) && (arsize_o == 3'(OFF_W) || arlen_o == '0))
  else $error("AR size above the bus width, or a narrow burst of several beats");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_ni)
      arvalid_o |-> (13'(araddr_o[11:0]) + ((13'(arlen_o) + 13'd1) << arsize_o)) <= 13'd4096)
  else $error("AR burst crosses 4 KB");

  a_rd_outstanding :
  assert property (@(posedge clk) disable iff (!rst_ni) outst_q <= CNT_W'(CFG.nrd_out))
  else $error("more than nrd_out read bursts outstanding");

  a_r_id_in_use :
  assert property (@(posedge clk) disable iff (!rst_ni)
      rvalid_i |-> !slot_free[rid_i[SIW-1:0]] && (32'(rid_i) < NLS))
  else $error("R beat for an ID not in use");

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_ni) rvalid_i |-> outst_q != '0)
  else $error("R beat with no read burst outstanding");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_ni) alloc |-> slot_free[free_idx])
  else $error("load slot allocated while in use");

  a_ar_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_ni) ar_load |-> !slot_free[arq_slot])
  else $error("burst requested for a free slot");

  a_lb_space :
  assert property (@(posedge clk) disable iff (!rst_ni)
      (lres_q - lrd_q) <= (LAW + 1)'(CFG.ldb_depth))
  else $error("landing buffer over-reserved or read before reservation");

endmodule
