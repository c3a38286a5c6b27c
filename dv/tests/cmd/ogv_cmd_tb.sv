// ogv_cmd_tb: test harness of the command front end with flat ports.
// Function : instantiates ogv_cmd on the configuration CONFIG and exposes its
//            interfaces as plain ports for the cocotb test; uop and vcfg are
//            the packed ogv_pkg records.
// Latency  : none (wires).
// Handshake: those of ogv_cmd.
module ogv_cmd_tb #(
    parameter int unsigned CONFIG = ogv_pkg::CONFIG_EDGE
) (
    // clock and reset
    input  logic                                    clk,
    input  logic                                    rst_ni,
    // command stream
    input  logic                                    s_cmd_tvalid,
    output logic                                    s_cmd_tready,
    input  logic [                            63:0] s_cmd_tdata,
    input  logic                                    s_cmd_tlast,
    // decoded uops
    output logic                                    uop_valid,
    input  logic                                    uop_ready,
    output logic [       $bits(ogv_pkg::uop_t)-1:0] uop_data,
    // commit broadcast
    input  logic                                    ctl_flush,
    input  logic                                    ctl_trapped,
    input  logic                                    ctl_vcfg_valid,
    input  logic [      $bits(ogv_pkg::vcfg_t)-1:0] ctl_vcfg,
    input  logic                                    ctl_cq_busy,
    input  logic                                    ctl_commit_valid,
    // VL broadcast after a fault-only-first load
    input  logic                                    fof_valid,
    input  logic [               ogv_pkg::VL_W-1:0] fof_vl,
    // watchdog
    input  logic [                            31:0] wdog_limit,
    output logic                                    wdog_fault_valid,
    output logic [$bits(ogv_pkg::fault_info_t)-1:0] wdog_fault_info,
    output logic                                    wdog_expired
);

  localparam ogv_pkg::cfg_t CFG = ogv_pkg::cfg_select(CONFIG);

  ogv_axis_if #(.DATA_W(64)) s_cmd ();
  ogv_uop_if uop_ch ();
  ogv_ctl_if ctl ();
  ogv_fof_if fof ();
  ogv_regs_if #(.CFG(CFG)) regs ();
  ogv_fault_if wdog ();

  assign s_cmd.tvalid     = s_cmd_tvalid;
  assign s_cmd.tdata      = s_cmd_tdata;
  assign s_cmd.tlast      = s_cmd_tlast;
  assign s_cmd_tready     = s_cmd.tready;
  assign uop_valid        = uop_ch.valid;
  assign uop_ch.ready     = uop_ready;
  assign uop_data         = uop_ch.uop;
  assign ctl.flush        = ctl_flush;
  assign ctl.trapped      = ctl_trapped;
  assign ctl.vcfg_valid   = ctl_vcfg_valid;
  assign ctl.vcfg         = ctl_vcfg;
  assign ctl.cq_busy      = ctl_cq_busy;
  assign ctl.commit_valid = ctl_commit_valid;
  assign ctl.commit_tag   = '0;
  assign ctl.lsu_wr_idle  = 1'b1;
  assign fof.valid        = fof_valid;
  assign fof.vl           = fof_vl;
  assign regs.cfg         = '{wdog_limit: wdog_limit, default: '0};
  assign regs.mpu         = '0;
  assign regs.status      = '0;
  assign regs.done_evt    = 1'b0;
  assign wdog_fault_valid = wdog.valid;
  assign wdog_fault_info  = wdog.info;

  ogv_cmd #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .s_cmd         (s_cmd),
      .uop_o         (uop_ch),
      .ctl           (ctl),
      .fof           (fof),
      .regs          (regs),
      .wdog_fault    (wdog),
      .wdog_expired_o(wdog_expired),
      .stop_i        (1'b0),
      .idle_o        ()
  );

endmodule
