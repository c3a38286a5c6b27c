// ogv_regs_tb: test harness of the register block and the safety manager.
// Function : flat AXI4-Lite ports on pclk, flat core status/configuration
//            and fault-report ports on clk; one ogv_regs and one ogv_safety
//            (NRES residue ports) connected as at the top level, with the
//            reset synchronizers of both domains.
// Latency  : as the units.
// Handshake: as the units.
module ogv_regs_tb #(
    parameter  int unsigned   CONFIG = 0,
    parameter  int unsigned   NRES   = 2,
    localparam ogv_pkg::cfg_t CFG    = ogv_pkg::cfg_select(CONFIG),
    localparam int unsigned   AW     = ogv_pkg::AXIL_ADDR_W,
    localparam int unsigned   DW     = ogv_pkg::AXIL_DATA_W
) (
    // register clock domain
    input  logic                   pclk,
    input  logic                   prst_ni,
    input  logic [         AW-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [         DW-1:0] s_axil_wdata,
    input  logic [       DW/8-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [         AW-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [         DW-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    // core clock domain
    input  logic                   clk,
    input  logic                   rst_ni,
    // core status in
    input  logic                   st_idle_i,
    input  logic                   st_trapped_i,
    input  logic                   st_wdog_i,
    input  logic                   st_axi_tmo_i,
    input  logic                   st_ecc_ce_i,
    input  logic                   st_ecc_ue_i,
    input  logic [           31:0] st_perf_cycles_i,
    input  logic [           31:0] st_perf_cmds_i,
    input  logic [           31:0] st_perf_fma_i,
    input  logic [           31:0] st_perf_rbeats_i,
    input  logic [           31:0] st_perf_stall_i,
    input  logic                   done_evt_i,
    // applied configuration out
    output logic [           31:0] cfg_wdog_limit_o,
    output logic [           31:0] cfg_axi_timeout_o,
    output logic [           13:0] cfg_attr_o,         // {arcache, awcache, arprot, awprot}
    output logic [CFG.nmpu*67-1:0] cfg_mpu_o,          // region i at [67i +: 67]
    // fault reports in: {valid, src[2:0], pipe[1:0], lane[2:0], block[3:0], sub}
    input  logic [       NRES-1:0] res_valid_i,
    input  logic [    NRES*13-1:0] res_info_i,
    input  logic                   ecc_ce_valid_i,
    input  logic                   ecc_ue_valid_i,
    input  logic                   wdog_valid_i,
    input  logic                   axi_tmo_valid_i,
    input  logic                   lane_cmp_valid_i,
    input  logic [           12:0] other_info_i,       // info of the non-residue ports
    // lane-compare diagnostic controls (issue and pipes at the top level)
    input  logic                   lc_take_i,
    input  logic                   lc_diag_i,
    input  logic                   lc_end_i,
    input  logic [           21:0] lc_res_i,           // ogv_safety_pkg::lc_res_t
    input  logic                   lc_flush_i,
    output logic                   lc_armed_o,
    // outputs
    output logic [           12:0] inject_o,           // ogv_safety_pkg::inject_t
    output logic [            1:0] fault_level_o,
    output logic                   irq_done_o,
    output logic                   irq_fault_o,
    output logic                   prst_no,
    output logic                   rst_no
);

  logic prst_sync;
  logic rst_sync;

  ogv_rst_sync u_prst (
      .clk   (pclk),
      .rst_ni(prst_ni),
      .rst_no(prst_sync)
  );

  ogv_rst_sync u_rst (
      .clk   (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_sync)
  );

  assign prst_no = prst_sync;
  assign rst_no  = rst_sync;

  ogv_axil_if axil ();
  ogv_regs_if #(.CFG(CFG)) core ();
  ogv_safety_regs_if saf ();
  // The VRF scrubber's registers are exercised at the top level (with the
  // scrubber); here its status reads zero and its configuration is unused.
  ogv_scrub_if scrub ();
  assign scrub.status = '0;
  ogv_fault_if residue[NRES] ();
  ogv_fault_if ecc_ce ();
  ogv_fault_if ecc_ue ();
  ogv_fault_if wdog ();
  ogv_fault_if axi_tmo ();
  ogv_fault_if lane_cmp ();

  assign axil.awaddr = s_axil_awaddr;
  assign axil.awprot = s_axil_awprot;
  assign axil.awvalid = s_axil_awvalid;
  assign s_axil_awready = axil.awready;
  assign axil.wdata = s_axil_wdata;
  assign axil.wstrb = s_axil_wstrb;
  assign axil.wvalid = s_axil_wvalid;
  assign s_axil_wready = axil.wready;
  assign s_axil_bresp = axil.bresp;
  assign s_axil_bvalid = axil.bvalid;
  assign axil.bready = s_axil_bready;
  assign axil.araddr = s_axil_araddr;
  assign axil.arprot = s_axil_arprot;
  assign axil.arvalid = s_axil_arvalid;
  assign s_axil_arready = axil.arready;
  assign s_axil_rdata = axil.rdata;
  assign s_axil_rresp = axil.rresp;
  assign s_axil_rvalid = axil.rvalid;
  assign axil.rready = s_axil_rready;

  assign core.status.idle = st_idle_i;
  assign core.status.trapped = st_trapped_i;
  assign core.status.wdog_expired = st_wdog_i;
  assign core.status.axi_timeout = st_axi_tmo_i;
  assign core.status.ecc_ce = st_ecc_ce_i;
  assign core.status.ecc_ue = st_ecc_ue_i;
  assign core.status.perf_cycles = st_perf_cycles_i;
  assign core.status.perf_cmds = st_perf_cmds_i;
  assign core.status.perf_fma_beats = st_perf_fma_i;
  assign core.status.perf_rbeats = st_perf_rbeats_i;
  assign core.status.perf_stall = st_perf_stall_i;
  assign core.status.quiesced = 1'b0;
  assign core.status.perf_gated = '0;
  assign core.done_evt = done_evt_i;

  assign cfg_wdog_limit_o = core.cfg.wdog_limit;
  assign cfg_axi_timeout_o = core.cfg.axi_timeout;
  assign cfg_attr_o = {core.cfg.arcache, core.cfg.awcache, core.cfg.arprot, core.cfg.awprot};
  for (genvar m = 0; m < CFG.nmpu; m++) begin : g_mpu
    assign cfg_mpu_o[67*m+:67] = core.mpu[m];
  end

  for (genvar r = 0; r < NRES; r++) begin : g_res
    assign residue[r].valid = res_valid_i[r];
    assign residue[r].info  = res_info_i[13*r+:13];
  end
  assign ecc_ce.valid   = ecc_ce_valid_i;
  assign ecc_ce.info    = other_info_i;
  assign ecc_ue.valid   = ecc_ue_valid_i;
  assign ecc_ue.info    = other_info_i;
  assign wdog.valid     = wdog_valid_i;
  assign wdog.info      = other_info_i;
  assign axi_tmo.valid  = axi_tmo_valid_i;
  assign axi_tmo.info   = other_info_i;
  assign lane_cmp.valid = lane_cmp_valid_i;
  assign lane_cmp.info  = other_info_i;

  ogv_regs #(
      .CFG(CFG)
  ) u_regs (
      .pclk       (pclk),
      .prst_ni    (prst_sync),
      .s_axil     (axil),
      .clk        (clk),
      .rst_ni     (rst_sync),
      .core       (core),
      .saf        (saf),
      .scrub      (scrub),
      .irq_done_o (irq_done_o),
      .irq_fault_o(irq_fault_o)
  );

  ogv_safety_pkg::inject_t inject;
  ogv_pkg::fault_level_e   level;

  ogv_safety #(
      .CFG (CFG),
      .NRES(NRES)
  ) u_safety (
      .clk          (clk),
      .rst_ni       (rst_sync),
      .residue      (residue),
      .ecc_ce       (ecc_ce),
      .ecc_ue       (ecc_ue),
      .wdog         (wdog),
      .axi_tmo      (axi_tmo),
      .lane_cmp     (lane_cmp),
      .regs         (saf),
      .lc_armed_o   (lc_armed_o),
      .lc_take_i    (lc_take_i),
      .lc_diag_i    (lc_diag_i),
      .lc_end_i     (lc_end_i),
      .lc_res_i     (ogv_safety_pkg::lc_res_t'(lc_res_i)),
      .lc_flush_i   (lc_flush_i),
      .inject_o     (inject),
      .fault_level_o(level)
  );

  assign inject_o      = inject;
  assign fault_level_o = level;

endmodule
