// ogv_regs: register block.
// Function : AXI4-Lite subordinate on pclk (ogv_regs_axil) bridged to the
//            core-domain register file (ogv_regs_file) by two
//            ogv_sync_handshake crossings: one access request pclk -> clk, one
//            reply clk -> pclk. Every register lives in the clk domain, so the
//            shadow apply, interrupt status and safety state need no further
//            crossing. prst_ni and rst_ni come from ogv_rst_sync in their
//            own domains.
// Latency  : a register access takes about 4 clk plus 4 pclk cycles from the
//            complete AXI request to the response (two crossings).
// Handshake: AXI4-Lite on s_axil; one access in flight; the core side as
//            ogv_regs_if (configuration applied at a safe point).
module ogv_regs #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
) (
    // register clock domain
    input  logic                   pclk,
    input  logic                   prst_ni,
           ogv_axil_if.sub         s_axil,
    // core clock domain
    input  logic                   clk,
    input  logic                   rst_ni,
           ogv_regs_if.regs        core,
           ogv_safety_regs_if.regs saf,
           ogv_scrub_if.regs       scrub,
    // interrupts (registered, clk domain)
    output logic                   irq_done_o,
    output logic                   irq_fault_o
);

  localparam int unsigned DW = ogv_pkg::AXIL_DATA_W;
  localparam int unsigned REQ_W = ogv_regs_pkg::REQ_W;

  // pclk side
  logic                           req_valid_p;
  logic                           req_ready_p;
  ogv_regs_pkg::req_t             req_p;
  logic                           rsp_valid_p;
  logic               [   DW-1:0] rsp_rdata_p;
  // clk side
  logic                           req_valid_c;
  logic               [REQ_W-1:0] req_bits_c;
  ogv_regs_pkg::req_t             req_c;
  logic                           rsp_valid_c;
  logic                           rsp_ready_c;
  logic               [   DW-1:0] rsp_rdata_c;

  ogv_regs_axil u_axil (
      .pclk       (pclk),
      .prst_ni    (prst_ni),
      .s_axil     (s_axil),
      .req_valid_o(req_valid_p),
      .req_ready_i(req_ready_p),
      .req_o      (req_p),
      .rsp_valid_i(rsp_valid_p),
      .rsp_rdata_i(rsp_rdata_p)
  );

  ogv_sync_handshake #(
      .WIDTH(REQ_W)
  ) u_req_cdc (
      .src_clk    (pclk),
      .src_rst_ni (prst_ni),
      .src_valid_i(req_valid_p),
      .src_ready_o(req_ready_p),
      .src_data_i (req_p),
      .dst_clk    (clk),
      .dst_rst_ni (rst_ni),
      .dst_valid_o(req_valid_c),
      .dst_data_o (req_bits_c)
  );

  assign req_c = ogv_regs_pkg::req_t'(req_bits_c);

  ogv_regs_file #(
      .CFG(CFG)
  ) u_file (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_c),
      .req_i      (req_c),
      .rsp_valid_o(rsp_valid_c),
      .rsp_ready_i(rsp_ready_c),
      .rsp_rdata_o(rsp_rdata_c),
      .core       (core),
      .saf        (saf),
      .scrub      (scrub),
      .irq_done_o (irq_done_o),
      .irq_fault_o(irq_fault_o)
  );

  ogv_sync_handshake #(
      .WIDTH(DW)
  ) u_rsp_cdc (
      .src_clk    (clk),
      .src_rst_ni (rst_ni),
      .src_valid_i(rsp_valid_c),
      .src_ready_o(rsp_ready_c),
      .src_data_i (rsp_rdata_c),
      .dst_clk    (pclk),
      .dst_rst_ni (prst_ni),
      .dst_valid_o(rsp_valid_p),
      .dst_data_o (rsp_rdata_p)
  );

endmodule
