// ogv_regs_syn: synthesis wrapper of the register block alone.
// Function : flat ports for every signal of ogv_regs's interfaces (the flow
//            cannot take interface ports at the top), so that the AXI4-Lite
//            subordinate on pclk, the two handshake crossings and the
//            core-domain register file can be synthesized and timed on their
//            own (syn/run_synth.sh edge ogv_regs_syn). The AXI4-Lite ports
//            keep the s_axil_ prefix, by which the SDC puts them on pclk.
//            Not part of the design file list.
// Latency  : none of its own (wires only).
// Handshake: those of ogv_regs.
module ogv_regs_syn #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NS  = ogv_pkg::NFSRC,
    localparam int unsigned   CW  = ogv_safety_pkg::CNT_W,
    localparam int unsigned   AW  = ogv_pkg::AXIL_ADDR_W,
    localparam int unsigned   DW  = ogv_pkg::AXIL_DATA_W
) (
    // register clock domain: AXI4-Lite subordinate
    input  logic                                                                 pclk,
    input  logic                                                                 prst_ni,
    input  logic                       [                         AW-1:0]         s_axil_awaddr,
    input  logic                       [                            2:0]         s_axil_awprot,
    input  logic                                                                 s_axil_awvalid,
    output logic                                                                 s_axil_awready,
    input  logic                       [                         DW-1:0]         s_axil_wdata,
    input  logic                       [                       DW/8-1:0]         s_axil_wstrb,
    input  logic                                                                 s_axil_wvalid,
    output logic                                                                 s_axil_wready,
    output logic                       [                            1:0]         s_axil_bresp,
    output logic                                                                 s_axil_bvalid,
    input  logic                                                                 s_axil_bready,
    input  logic                       [                         AW-1:0]         s_axil_araddr,
    input  logic                       [                            2:0]         s_axil_arprot,
    input  logic                                                                 s_axil_arvalid,
    output logic                                                                 s_axil_arready,
    output logic                       [                         DW-1:0]         s_axil_rdata,
    output logic                       [                            1:0]         s_axil_rresp,
    output logic                                                                 s_axil_rvalid,
    input  logic                                                                 s_axil_rready,
    // core clock domain: configuration and status
    input  logic                                                                 clk,
    input  logic                                                                 rst_ni,
    output ogv_pkg::core_cfg_t                                                   cfg_o,
    output ogv_pkg::mpu_region_t       [                   CFG.nmpu-1:0]         mpu_o,
    input  ogv_pkg::core_status_t                                                status_i,
    input  logic                                                                 done_evt_i,
    output logic                                                                 cg_dis_o,
    // core clock domain: VRF scrubber
    output ogv_pkg::scrub_cfg_t                                                  scrub_cfg_o,
    input  ogv_pkg::scrub_status_t                                               scrub_status_i,
    // core clock domain: safety manager
    output logic                                                                 synd_clr_o,
    output logic                       [                         NS-1:0]         synd_clr_mask_o,
    output logic                                                                 cnt_clr_o,
    output logic                       [                            2:0]         cnt_clr_idx_o,
    output logic                                                                 rcnt_clr_o,
    output logic                       [                            3:0]         rcnt_clr_idx_o,
    output logic                                                                 inj_wr_o,
    output ogv_safety_pkg::inject_t                                              inj_o,
    output logic                                                                 lc_arm_o,
    output logic                                                                 lc_cnt_clr_o,
    input  logic                       [                         NS-1:0]         synd_i,
    input  ogv_safety_pkg::first_err_t                                           first_i,
    input  ogv_pkg::fault_level_e                                                level_i,
    input  logic                       [                         NS-1:0][CW-1:0] cnt_i,
    input  logic                       [             ogv_pkg::NRBLK-1:0][CW-1:0] rcnt_i,
    input  logic                                                                 irq_req_i,
    input  logic                       [ogv_safety_pkg::LC_STATUS_W-1:0]         lc_status_i,
    input  logic                       [  ogv_safety_pkg::LC_PCNT_W-1:0]         lc_passcnt_i,
    input  ogv_safety_pkg::lc_last_t                                             lc_last_i,
    // interrupts (clk domain)
    output logic                                                                 irq_done_o,
    output logic                                                                 irq_fault_o
);

  ogv_axil_if s_axil ();
  ogv_regs_if #(.CFG(CFG)) core ();
  ogv_safety_regs_if saf ();

  assign s_axil.awaddr   = s_axil_awaddr;
  assign s_axil.awprot   = s_axil_awprot;
  assign s_axil.awvalid  = s_axil_awvalid;
  assign s_axil_awready  = s_axil.awready;
  assign s_axil.wdata    = s_axil_wdata;
  assign s_axil.wstrb    = s_axil_wstrb;
  assign s_axil.wvalid   = s_axil_wvalid;
  assign s_axil_wready   = s_axil.wready;
  assign s_axil_bresp    = s_axil.bresp;
  assign s_axil_bvalid   = s_axil.bvalid;
  assign s_axil.bready   = s_axil_bready;
  assign s_axil.araddr   = s_axil_araddr;
  assign s_axil.arprot   = s_axil_arprot;
  assign s_axil.arvalid  = s_axil_arvalid;
  assign s_axil_arready  = s_axil.arready;
  assign s_axil_rdata    = s_axil.rdata;
  assign s_axil_rresp    = s_axil.rresp;
  assign s_axil_rvalid   = s_axil.rvalid;
  assign s_axil.rready   = s_axil_rready;

  assign cfg_o           = core.cfg;
  assign mpu_o           = core.mpu;
  assign core.status     = status_i;
  assign core.done_evt   = done_evt_i;
  assign cg_dis_o        = core.cg_dis;

  assign synd_clr_o      = saf.synd_clr;
  assign synd_clr_mask_o = saf.synd_clr_mask;
  assign cnt_clr_o       = saf.cnt_clr;
  assign cnt_clr_idx_o   = saf.cnt_clr_idx;
  assign rcnt_clr_o      = saf.rcnt_clr;
  assign rcnt_clr_idx_o  = saf.rcnt_clr_idx;
  assign inj_wr_o        = saf.inj_wr;
  assign inj_o           = saf.inj;
  assign lc_arm_o        = saf.lc_arm;
  assign lc_cnt_clr_o    = saf.lc_cnt_clr;
  assign saf.synd        = synd_i;
  assign saf.first       = first_i;
  assign saf.level       = level_i;
  assign saf.cnt         = cnt_i;
  assign saf.rcnt        = rcnt_i;
  assign saf.irq_req     = irq_req_i;
  assign saf.lc_status   = lc_status_i;
  assign saf.lc_passcnt  = lc_passcnt_i;
  assign saf.lc_last     = lc_last_i;

  ogv_scrub_if scrub ();

  assign scrub_cfg_o  = scrub.cfg;
  assign scrub.status = scrub_status_i;

  ogv_regs #(
      .CFG(CFG)
  ) u_regs (
      .pclk       (pclk),
      .prst_ni    (prst_ni),
      .s_axil     (s_axil),
      .clk        (clk),
      .rst_ni     (rst_ni),
      .core       (core),
      .saf        (saf),
      .scrub      (scrub),
      .irq_done_o (irq_done_o),
      .irq_fault_o(irq_fault_o)
  );

endmodule
