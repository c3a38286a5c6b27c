// ogv_axi_if: AXI4 manager bundle of the load-store unit.
// Function : the five AXI4 channels, data width 64 x nlanes, IDs of
//            ogv_pkg::AXI_ID_W bits, INCR bursts of up to 8 beats.
// Latency  : none (wires).
// Handshake: AXI4 valid/ready per channel; the manager holds valid and the
//            payload until ready. The LSU always accepts R and B (rready and
//            bready high) into space reserved when the request was issued.
interface ogv_axi_if #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
);
  localparam int unsigned DW = ogv_pkg::axi_data_w(CFG);
  localparam int unsigned SW = ogv_pkg::axi_strb_w(CFG);
  localparam int unsigned AW = ogv_pkg::AXI_ADDR_W;
  localparam int unsigned IW = ogv_pkg::AXI_ID_W;

  // write address
  logic [IW-1:0] awid;
  logic [AW-1:0] awaddr;
  logic [   7:0] awlen;
  logic [   2:0] awsize;
  logic [   1:0] awburst;
  logic          awlock;
  logic [   3:0] awcache;
  logic [   2:0] awprot;
  logic          awvalid;
  logic          awready;
  // write data
  logic [DW-1:0] wdata;
  logic [SW-1:0] wstrb;
  logic          wlast;
  logic          wvalid;
  logic          wready;
  // write response
  logic [IW-1:0] bid;
  logic [   1:0] bresp;
  logic          bvalid;
  logic          bready;
  // read address
  logic [IW-1:0] arid;
  logic [AW-1:0] araddr;
  logic [   7:0] arlen;
  logic [   2:0] arsize;
  logic [   1:0] arburst;
  logic          arlock;
  logic [   3:0] arcache;
  logic [   2:0] arprot;
  logic          arvalid;
  logic          arready;
  // read data
  logic [IW-1:0] rid;
  logic [DW-1:0] rdata;
  logic [   1:0] rresp;
  logic          rlast;
  logic          rvalid;
  logic          rready;

  modport mgr(
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awlock,
      output awcache,
      output awprot,
      output awvalid,
      input awready,
      output wdata,
      output wstrb,
      output wlast,
      output wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      output bready,
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      output arlock,
      output arcache,
      output arprot,
      output arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input rvalid,
      output rready
  );
  modport sub(
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awlock,
      input awcache,
      input awprot,
      input awvalid,
      output awready,
      input wdata,
      input wstrb,
      input wlast,
      input wvalid,
      output wready,
      output bid,
      output bresp,
      output bvalid,
      input bready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arlock,
      input arcache,
      input arprot,
      input arvalid,
      output arready,
      output rid,
      output rdata,
      output rresp,
      output rlast,
      output rvalid,
      input rready
  );
endinterface
