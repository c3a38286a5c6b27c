// ogv_axil_if: AXI4-Lite subordinate bundle of the register block (pclk).
// Function : 32-bit AXI4-Lite channels with ogv_pkg::AXIL_ADDR_W address bits.
// Latency  : none (wires).
// Handshake: AXI4-Lite valid/ready per channel.
interface ogv_axil_if;
  localparam int unsigned AW = ogv_pkg::AXIL_ADDR_W;
  localparam int unsigned DW = ogv_pkg::AXIL_DATA_W;

  logic [  AW-1:0] awaddr;
  logic [     2:0] awprot;
  logic            awvalid;
  logic            awready;
  logic [  DW-1:0] wdata;
  logic [DW/8-1:0] wstrb;
  logic            wvalid;
  logic            wready;
  logic [     1:0] bresp;
  logic            bvalid;
  logic            bready;
  logic [  AW-1:0] araddr;
  logic [     2:0] arprot;
  logic            arvalid;
  logic            arready;
  logic [  DW-1:0] rdata;
  logic [     1:0] rresp;
  logic            rvalid;
  logic            rready;

  modport mgr(
      output awaddr,
      output awprot,
      output awvalid,
      input awready,
      output wdata,
      output wstrb,
      output wvalid,
      input wready,
      input bresp,
      input bvalid,
      output bready,
      output araddr,
      output arprot,
      output arvalid,
      input arready,
      input rdata,
      input rresp,
      input rvalid,
      output rready
  );
  modport sub(
      input awaddr,
      input awprot,
      input awvalid,
      output awready,
      input wdata,
      input wstrb,
      input wvalid,
      output wready,
      output bresp,
      output bvalid,
      input bready,
      input araddr,
      input arprot,
      input arvalid,
      output arready,
      output rdata,
      output rresp,
      output rvalid,
      input rready
  );
endinterface
