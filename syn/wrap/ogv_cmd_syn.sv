// ogv_cmd_syn: synthesis wrapper of the command front end alone.
// Function : flat ports for every signal of ogv_cmd's interfaces (the flow
//            cannot take interface ports at the top), so that the frame
//            assembly, command queue, decode, configuration state and
//            watchdog can be synthesized and timed on their own
//            (syn/run_synth.sh edge ogv_cmd_syn). Members of the register
//            interface that the front end does not read are tied to zero.
//            Not part of the design file list.
// Latency  : none of its own (wires only).
// Handshake: those of ogv_cmd.
module ogv_cmd_syn #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
) (
    input  logic                                      clk,
    input  logic                                      rst_ni,
    // command stream (AXI4-Stream subordinate)
    input  logic                                      s_cmd_tvalid_i,
    output logic                                      s_cmd_tready_o,
    input  logic                 [ogv_pkg::CMD_W-1:0] s_cmd_tdata_i,
    input  logic                                      s_cmd_tlast_i,
    // decoded uops to issue
    output logic                                      uop_valid_o,
    output ogv_pkg::uop_t                             uop_o,
    input  logic                                      uop_ready_i,
    // commit broadcast
    input  logic                                      commit_valid_i,
    input  ogv_pkg::tag_t                             commit_tag_i,
    input  logic                                      flush_i,
    input  logic                                      trapped_i,
    input  logic                                      vcfg_valid_i,
    input  ogv_pkg::vcfg_t                            vcfg_i,
    input  logic                                      cq_busy_i,
    // VL of a fault-only-first load (commit)
    input  logic                                      fof_valid_i,
    input  logic                 [ ogv_pkg::VL_W-1:0] fof_vl_i,
    // register block configuration
    input  ogv_pkg::core_cfg_t                        cfg_i,
    // watchdog
    output logic                                      wdog_valid_o,
    output ogv_pkg::fault_info_t                      wdog_info_o,
    output logic                                      wdog_expired_o,
    // quiesce
    input  logic                                      stop_i,
    output logic                                      idle_o
);

  ogv_axis_if #(.DATA_W(ogv_pkg::CMD_W)) s_cmd ();
  ogv_uop_if uop ();
  ogv_ctl_if ctl ();
  ogv_fof_if fof ();
  ogv_regs_if #(.CFG(CFG)) regs ();
  ogv_fault_if wdog_fault ();

  assign s_cmd.tvalid     = s_cmd_tvalid_i;
  assign s_cmd.tdata      = s_cmd_tdata_i;
  assign s_cmd.tlast      = s_cmd_tlast_i;
  assign s_cmd_tready_o   = s_cmd.tready;
  assign uop_valid_o      = uop.valid;
  assign uop_o            = uop.uop;
  assign uop.ready        = uop_ready_i;
  assign ctl.commit_valid = commit_valid_i;
  assign ctl.commit_tag   = commit_tag_i;
  assign ctl.flush        = flush_i;
  assign ctl.trapped      = trapped_i;
  assign ctl.vcfg_valid   = vcfg_valid_i;
  assign ctl.vcfg         = vcfg_i;
  assign ctl.cq_busy      = cq_busy_i;
  assign fof.valid        = fof_valid_i;
  assign fof.vl           = fof_vl_i;
  assign ctl.lsu_wr_idle  = 1'b0;
  assign regs.cfg         = cfg_i;
  assign regs.mpu         = '0;
  assign regs.status      = '0;
  assign regs.done_evt    = 1'b0;
  assign wdog_valid_o     = wdog_fault.valid;
  assign wdog_info_o      = wdog_fault.info;

  ogv_cmd #(
      .CFG(CFG)
  ) u_cmd (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .s_cmd         (s_cmd),
      .uop_o         (uop),
      .ctl           (ctl),
      .fof           (fof),
      .regs          (regs),
      .wdog_fault    (wdog_fault),
      .wdog_expired_o(wdog_expired_o),
      .stop_i        (stop_i),
      .idle_o        (idle_o)
  );

endmodule
