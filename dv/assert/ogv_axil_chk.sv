// ogv_axil_chk: AXI4-Lite subordinate protocol checker (bound on s_axil).
// Function : on each of the five channels VALID, once high, stays high until
//            READY and the payload is stable while stalled; the subordinate's
//            VALID outputs are never unknown out of reset.
// Latency  : none (concurrent assertions sampled on pclk).
// Handshake: AXI4-Lite VALID/READY per channel.
module ogv_axil_chk (
    // clock and reset (register clock domain)
    input logic        pclk,
    input logic        prst_ni,
    // write address
    input logic [11:0] awaddr,
    input logic [ 2:0] awprot,
    input logic        awvalid,
    input logic        awready,
    // write data
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        wvalid,
    input logic        wready,
    // write response
    input logic [ 1:0] bresp,
    input logic        bvalid,
    input logic        bready,
    // read address
    input logic [11:0] araddr,
    input logic [ 2:0] arprot,
    input logic        arvalid,
    input logic        arready,
    // read data
    input logic [31:0] rdata,
    input logic [ 1:0] rresp,
    input logic        rvalid,
    input logic        rready
);

  a_out_known :
  assert property (@(posedge pclk) disable iff (!prst_ni) !$isunknown(
      {awready, wready, bvalid, arready, rvalid}
  ))
  else $error("AXI4-Lite: subordinate handshake output unknown");

  a_aw_held :
  assert property (@(posedge pclk) disable iff (!prst_ni)
      awvalid && !awready |=> awvalid && $stable(
      {awaddr, awprot}
  ))
  else $error("AXI4-Lite: AW dropped or changed while stalled");

  a_w_held :
  assert property (@(posedge pclk) disable iff (!prst_ni) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb}
  ))
  else $error("AXI4-Lite: W dropped or changed while stalled");

  a_b_held :
  assert property (@(posedge pclk) disable iff (!prst_ni) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("AXI4-Lite: B dropped or changed while stalled");

  a_ar_held :
  assert property (@(posedge pclk) disable iff (!prst_ni)
      arvalid && !arready |=> arvalid && $stable(
      {araddr, arprot}
  ))
  else $error("AXI4-Lite: AR dropped or changed while stalled");

  a_r_held :
  assert property (@(posedge pclk) disable iff (!prst_ni) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp}
  ))
  else $error("AXI4-Lite: R dropped or changed while stalled");

  a_r_known :
  assert property (@(posedge pclk) disable iff (!prst_ni) rvalid |-> !$isunknown({rdata, rresp}))
  else $error("AXI4-Lite: read data unknown while RVALID");

endmodule
