// ogv_lsu_st_chk: bound checker of ogv_lsu_st_axi (AW/W/B side of the LSU).
// Function : concurrent assertions: AW and W valid held until ready with a
//            stable payload, AW bursts of at most 8 beats aligned to their
//            size (a narrow burst, of an indexed element, is one beat) and
//            not crossing 4 KB, no W beat of a burst before that burst's
//            AW is presented (AWVALID; its handshake may come later), no
//            more WLAST handshakes than AWs presented, WLAST exactly on the
//            last beat of each burst (lengths kept in AW order, taken when
//            the AW is presented), at most nwr_out write bursts
//            outstanding, AWID a store-table entry, B only for an ID with a
//            burst outstanding, bus-error report held until ready with a
//            stable payload.
// Latency  : none (checker).
// Handshake: none.
module ogv_lsu_st_chk #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   SW  = ogv_pkg::axi_strb_w(CFG),
    localparam int unsigned   BW  = ogv_pkg::axi_data_w(CFG),
    localparam int unsigned   NST = ogv_lsu_pkg::nst_entries(CFG)
) (
    input logic                                       clk,
    input logic                                       rst_ni,
    input logic                                       awvalid_o,
    input logic                                       awready_i,
    input logic             [  ogv_pkg::AXI_ID_W-1:0] awid_o,
    input logic             [ogv_pkg::AXI_ADDR_W-1:0] awaddr_o,
    input logic             [                    7:0] awlen_o,
    input logic             [                    2:0] awsize_o,
    input logic                                       wvalid_o,
    input logic                                       wready_i,
    input logic             [                 BW-1:0] wdata_o,
    input logic             [                 SW-1:0] wstrb_o,
    input logic                                       wlast_o,
    input logic                                       bvalid_i,
    input logic             [  ogv_pkg::AXI_ID_W-1:0] bid_i,
    input logic                                       berr_valid_o,
    input logic                                       berr_ready_i,
    input ogv_pkg::buserr_t                           berr_o
);

  localparam int unsigned OFF_W = $clog2(SW);
  localparam int unsigned NQ = CFG.nwr_out + 2;  // AW lengths not yet matched by WLAST
  localparam int unsigned QW = $clog2(NQ);
  localparam int unsigned CNT_W = $clog2(CFG.nwr_out + 2);

  logic [CNT_W-1:0] outst_q;
  logic [      7:0] len_q   [ NQ];
  logic [   QW-1:0] wr_q;
  logic [   QW-1:0] rd_q;
  logic [     QW:0] cnt_q;
  logic [      7:0] wbeat_q;
  logic             aw_hs;
  logic             w_hs;
  logic             awv_q;  // AWVALID in the cycle before
  logic             aw_hs_q;  // AW handshake in the cycle before
  logic             aw_new;  // an AW is presented in this cycle (first cycle of AWVALID)
  logic [     QW:0] open_now;  // AWs presented up to this cycle less WLAST handshakes
  logic [      7:0] cur_len;  // AWLEN of the burst whose W beats are sent
  logic [CNT_W-1:0] id_out_q[NST];  // bursts outstanding per AWID (handshake to B)

  assign aw_hs    = awvalid_o && awready_i;
  assign w_hs     = wvalid_o && wready_i;
  assign aw_new   = awvalid_o && (!awv_q || aw_hs_q);
  assign open_now = cnt_q + (QW + 1)'(aw_new);
  assign cur_len  = (cnt_q == '0) ? awlen_o : len_q[rd_q];

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      outst_q <= '0;
      wr_q    <= '0;
      rd_q    <= '0;
      cnt_q   <= '0;
      wbeat_q <= '0;
      awv_q   <= 1'b0;
      aw_hs_q <= 1'b0;
      for (int i = 0; i < NST; i++) id_out_q[i] <= '0;
    end else begin
      awv_q   <= awvalid_o;
      aw_hs_q <= aw_hs;
      outst_q <= outst_q + CNT_W'(aw_hs) - CNT_W'(bvalid_i);
      for (int i = 0; i < NST; i++) begin
        id_out_q[i] <= id_out_q[i] + CNT_W'(aw_hs && 32'(awid_o) == i) -
                       CNT_W'(bvalid_i && 32'(bid_i) == i);
      end
      if (aw_new) begin
        len_q[wr_q] <= awlen_o;
        wr_q        <= (wr_q == QW'(NQ - 1)) ? '0 : wr_q + 1'b1;
      end
      if (w_hs && wlast_o) rd_q <= (rd_q == QW'(NQ - 1)) ? '0 : rd_q + 1'b1;
      cnt_q <= open_now - (QW + 1)'(w_hs && wlast_o);
      if (w_hs) wbeat_q <= wlast_o ? '0 : wbeat_q + 1'b1;
    end
  end

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_ni) awvalid_o && !awready_i |=> awvalid_o)
  else $error("AW valid dropped before ready");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_ni) awvalid_o && !awready_i |=> $stable(
      {awaddr_o, awlen_o, awsize_o}
  ))
  else $error("AW payload changed while stalled");

  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_ni)
      awvalid_o |-> awlen_o < 8'(ogv_pkg::AXI_MAX_BURST))
  else $error("AW burst longer than 8 beats");

  a_aw_align :
  assert property (@(posedge clk) disable iff (!rst_ni)
      awvalid_o |-> (awaddr_o[OFF_W-1:0] & OFF_W'((32'd1 << awsize_o) - 32'd1)) == '0)
  else $error("AW address not aligned to the burst size");

  a_aw_size :
  assert property (@(posedge clk) disable iff (!rst_ni)
      awvalid_o |-> awsize_o <= 3'(OFF_W) && (awsize_o == 3'(OFF_W) || awlen_o == '0))
  else $error("AW size above the bus width, or a narrow burst of several beats");

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_ni)
      awvalid_o |-> (13'(awaddr_o[11:0]) + ((13'(awlen_o) + 13'd1) << awsize_o)) <= 13'd4096)
  else $error("AW burst crosses 4 KB");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_ni) wvalid_o && !wready_i |=> wvalid_o)
  else $error("W valid dropped before ready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_ni) wvalid_o && !wready_i |=> $stable(
      {wdata_o, wstrb_o, wlast_o}
  ))
  else $error("W payload changed while stalled");

  a_w_after_aw_presented :
  assert property (@(posedge clk) disable iff (!rst_ni) wvalid_o |-> open_now != '0)
  else $error("W beat before its burst's AW was presented");

  a_wlast_count :
  assert property (@(posedge clk) disable iff (!rst_ni) w_hs && wlast_o |-> open_now != '0)
  else $error("more WLAST handshakes than AWs presented");

  a_w_open :
  assert property (@(posedge clk) disable iff (!rst_ni) open_now <= (QW + 1)'(CFG.nwr_out))
  else $error("more than nwr_out presented AWs without their WLAST");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_ni)
      wvalid_o && open_now != '0 |-> wlast_o == (wbeat_q == cur_len))
  else $error("WLAST not on the last beat of the burst");

  a_wr_outstanding :
  assert property (@(posedge clk) disable iff (!rst_ni) outst_q <= CNT_W'(CFG.nwr_out))
  else $error("more than nwr_out write bursts outstanding");

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_ni) bvalid_i |-> outst_q != '0)
  else $error("B response with no write burst outstanding");

  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_ni) awvalid_o |-> 32'(awid_o) < NST)
  else $error("AWID outside the store table");

  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_ni)
      bvalid_i |-> 32'(bid_i) < NST && id_out_q[bid_i[$clog2(
      NST
  )-1:0]] != '0)
  else $error("B response for an ID with no write burst outstanding");

  a_berr_hold :
  assert property (@(posedge clk) disable iff (!rst_ni)
      berr_valid_o && !berr_ready_i |=> berr_valid_o && $stable(
      berr_o
  ))
  else $error("bus-error report dropped or changed before ready");

endmodule
