// ogv_top: Ogive-VFU top level.
// Function : instantiates the units and connects them through interfaces:
//            command front end, issue and scoreboard, FMA pipes, divide and
//            square-root unit, misc and convert pipe, register file and
//            writeback network, load-store unit, commit, register block and
//            safety manager. Flat ports, grouped by interface.
// Latency  : see the unit chapters of the specification.
// Handshake: s_cmd AXI4-Stream subordinate (64-bit, TLAST ends a command),
//            m_rsp AXI4-Stream manager (128-bit, one beat per response),
//            m_axi AXI4 manager (64 x NLANES data bits, INCR bursts of up to
//            8 beats), s_axil AXI4-Lite subordinate on pclk. irq_*_o and
//            fault_level_o are registered in the clk domain; quiesce_req_i /
//            quiesce_ack_o four-phase (quiesce_ack_o registered).
module ogv_top #(
    parameter  int unsigned   CONFIG = ogv_pkg::CONFIG_EDGE,
    localparam ogv_pkg::cfg_t CFG    = ogv_pkg::cfg_select(CONFIG),
    localparam int unsigned   AXI_DW = ogv_pkg::axi_data_w(CFG),
    localparam int unsigned   AXI_SW = ogv_pkg::axi_strb_w(CFG),
    localparam int unsigned   AXI_AW = ogv_pkg::AXI_ADDR_W,
    localparam int unsigned   AXI_IW = ogv_pkg::AXI_ID_W,
    localparam int unsigned   AXL_AW = ogv_pkg::AXIL_ADDR_W,
    localparam int unsigned   AXL_DW = ogv_pkg::AXIL_DATA_W
) (
    // Clocks, resets, test
    input  logic                      clk,             // core clock
    input  logic                      rst_ni,          // core reset, active low
    input  logic                      pclk,            // register clock
    input  logic                      prst_ni,         // register reset, active low
    input  logic                      test_en_i,       // clock-gate test enable
    // Quiesce handshake (clk domain; clock gating chapter)
    input  logic                      quiesce_req_i,   // stop, drain, gate every region
    output logic                      quiesce_ack_o,   // quiesced (registered)
    // s_cmd: command stream (AXI4-Stream subordinate)
    input  logic                      s_cmd_tvalid,
    output logic                      s_cmd_tready,
    input  logic [ogv_pkg::CMD_W-1:0] s_cmd_tdata,
    input  logic                      s_cmd_tlast,
    // m_rsp: response stream (AXI4-Stream manager)
    output logic                      m_rsp_tvalid,
    input  logic                      m_rsp_tready,
    output logic [ogv_pkg::RSP_W-1:0] m_rsp_tdata,
    output logic                      m_rsp_tlast,
    // m_axi: memory (AXI4 manager), write address
    output logic [        AXI_IW-1:0] m_axi_awid,
    output logic [        AXI_AW-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic [               2:0] m_axi_awsize,
    output logic [               1:0] m_axi_awburst,
    output logic                      m_axi_awlock,
    output logic [               3:0] m_axi_awcache,
    output logic [               2:0] m_axi_awprot,
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    // m_axi: write data
    output logic [        AXI_DW-1:0] m_axi_wdata,
    output logic [        AXI_SW-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    // m_axi: write response
    input  logic [        AXI_IW-1:0] m_axi_bid,
    input  logic [               1:0] m_axi_bresp,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,
    // m_axi: read address
    output logic [        AXI_IW-1:0] m_axi_arid,
    output logic [        AXI_AW-1:0] m_axi_araddr,
    output logic [               7:0] m_axi_arlen,
    output logic [               2:0] m_axi_arsize,
    output logic [               1:0] m_axi_arburst,
    output logic                      m_axi_arlock,
    output logic [               3:0] m_axi_arcache,
    output logic [               2:0] m_axi_arprot,
    output logic                      m_axi_arvalid,
    input  logic                      m_axi_arready,
    // m_axi: read data
    input  logic [        AXI_IW-1:0] m_axi_rid,
    input  logic [        AXI_DW-1:0] m_axi_rdata,
    input  logic [               1:0] m_axi_rresp,
    input  logic                      m_axi_rlast,
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready,
    // s_axil: registers (AXI4-Lite subordinate, pclk domain)
    input  logic [        AXL_AW-1:0] s_axil_awaddr,
    input  logic [               2:0] s_axil_awprot,
    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    input  logic [        AXL_DW-1:0] s_axil_wdata,
    input  logic [      AXL_DW/8-1:0] s_axil_wstrb,
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    output logic [               1:0] s_axil_bresp,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    input  logic [        AXL_AW-1:0] s_axil_araddr,
    input  logic [               2:0] s_axil_arprot,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    output logic [        AXL_DW-1:0] s_axil_rdata,
    output logic [               1:0] s_axil_rresp,
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,
    // Interrupts and fault level (clk domain, registered)
    output logic                      irq_fault_o,     // fault interrupt
    output logic                      irq_done_o,      // completion interrupt
    output logic [               1:0] fault_level_o    // ogv_pkg::fault_level_e
);

  localparam int unsigned NFMA = CFG.nfma;
  localparam int unsigned NBANK = CFG.nbank;
  // Completion ports of commit: FMA pipes, load, store, divide, misc.
  localparam int unsigned CPL_LD = NFMA;  // load path
  localparam int unsigned CPL_ST = NFMA + 1;  // store path
  localparam int unsigned CPL_DIV = NFMA + 2;  // divide unit
  localparam int unsigned CPL_MISC = NFMA + 3;  // misc and convert pipe
  localparam int unsigned NCPL = NFMA + 4;

  if (!(CONFIG inside {ogv_pkg::CONFIG_EDGE, ogv_pkg::CONFIG_SAFETY})) begin : g_config_check
    $fatal(1, "ogv_top: CONFIG %0d names no shipped configuration", CONFIG);
  end

  if (!ogv_pkg::cfg_legal(CFG)) begin : g_cfg_check
    $fatal(1, "ogv_top: configuration %0d is not legal", CONFIG);
  end

  // ---------------------------------------------------------------------------
  // Reset synchronizers
  // ---------------------------------------------------------------------------
  logic rst_n;  // core reset, synchronized to clk
  logic prst_n;  // register reset, synchronized to pclk

  ogv_rst_sync u_rst_sync (
      .clk   (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  ogv_rst_sync u_prst_sync (
      .clk   (pclk),
      .rst_ni(prst_ni),
      .rst_no(prst_n)
  );

  // ---------------------------------------------------------------------------
  // Port bundles
  // ---------------------------------------------------------------------------
  ogv_axis_if #(.DATA_W(ogv_pkg::CMD_W)) s_cmd ();
  ogv_axis_if #(.DATA_W(ogv_pkg::RSP_W)) m_rsp ();
  ogv_axi_if #(.CFG(CFG)) m_axi ();
  ogv_axil_if s_axil ();

  assign s_cmd.tvalid   = s_cmd_tvalid;
  assign s_cmd.tdata    = s_cmd_tdata;
  assign s_cmd.tlast    = s_cmd_tlast;
  assign s_cmd_tready   = s_cmd.tready;

  assign m_rsp_tvalid   = m_rsp.tvalid;
  assign m_rsp_tdata    = m_rsp.tdata;
  assign m_rsp_tlast    = m_rsp.tlast;
  assign m_rsp.tready   = m_rsp_tready;

  assign m_axi_awid     = m_axi.awid;
  assign m_axi_awaddr   = m_axi.awaddr;
  assign m_axi_awlen    = m_axi.awlen;
  assign m_axi_awsize   = m_axi.awsize;
  assign m_axi_awburst  = m_axi.awburst;
  assign m_axi_awlock   = m_axi.awlock;
  assign m_axi_awcache  = m_axi.awcache;
  assign m_axi_awprot   = m_axi.awprot;
  assign m_axi_awvalid  = m_axi.awvalid;
  assign m_axi.awready  = m_axi_awready;
  assign m_axi_wdata    = m_axi.wdata;
  assign m_axi_wstrb    = m_axi.wstrb;
  assign m_axi_wlast    = m_axi.wlast;
  assign m_axi_wvalid   = m_axi.wvalid;
  assign m_axi.wready   = m_axi_wready;
  assign m_axi.bid      = m_axi_bid;
  assign m_axi.bresp    = m_axi_bresp;
  assign m_axi.bvalid   = m_axi_bvalid;
  assign m_axi_bready   = m_axi.bready;
  assign m_axi_arid     = m_axi.arid;
  assign m_axi_araddr   = m_axi.araddr;
  assign m_axi_arlen    = m_axi.arlen;
  assign m_axi_arsize   = m_axi.arsize;
  assign m_axi_arburst  = m_axi.arburst;
  assign m_axi_arlock   = m_axi.arlock;
  assign m_axi_arcache  = m_axi.arcache;
  assign m_axi_arprot   = m_axi.arprot;
  assign m_axi_arvalid  = m_axi.arvalid;
  assign m_axi.arready  = m_axi_arready;
  assign m_axi.rid      = m_axi_rid;
  assign m_axi.rdata    = m_axi_rdata;
  assign m_axi.rresp    = m_axi_rresp;
  assign m_axi.rlast    = m_axi_rlast;
  assign m_axi.rvalid   = m_axi_rvalid;
  assign m_axi_rready   = m_axi.rready;

  assign s_axil.awaddr  = s_axil_awaddr;
  assign s_axil.awprot  = s_axil_awprot;
  assign s_axil.awvalid = s_axil_awvalid;
  assign s_axil_awready = s_axil.awready;
  assign s_axil.wdata   = s_axil_wdata;
  assign s_axil.wstrb   = s_axil_wstrb;
  assign s_axil.wvalid  = s_axil_wvalid;
  assign s_axil_wready  = s_axil.wready;
  assign s_axil_bresp   = s_axil.bresp;
  assign s_axil_bvalid  = s_axil.bvalid;
  assign s_axil.bready  = s_axil_bready;
  assign s_axil.araddr  = s_axil_araddr;
  assign s_axil.arprot  = s_axil_arprot;
  assign s_axil.arvalid = s_axil_arvalid;
  assign s_axil_arready = s_axil.arready;
  assign s_axil_rdata   = s_axil.rdata;
  assign s_axil_rresp   = s_axil.rresp;
  assign s_axil_rvalid  = s_axil.rvalid;
  assign s_axil.rready  = s_axil_rready;

  // ---------------------------------------------------------------------------
  // Unit interconnect
  // ---------------------------------------------------------------------------
  ogv_uop_if uop_dec ();  // front end -> issue
  ogv_alloc_if alloc ();  // issue -> commit (the VRF observes allocated tags)
  ogv_ctl_if ctl ();  // commit -> all (flush: the commit unit's own copy)
  ogv_fof_if fof ();  // commit -> front end: VL of a fault-only-first load
  ogv_uop_if ld_uop ();  // issue -> LSU load queue
  ogv_uop_if st_uop ();  // issue -> LSU store queue
  ogv_uop_if div_uop ();  // issue -> divide unit queue
  ogv_uop_if misc_uop ();  // issue -> misc pipe queue
  ogv_fma_beat_if #(.CFG(CFG)) fma_beat[NFMA] ();  // sequencers -> FMA pipes
  ogv_sb_if #(.CFG(CFG)) sb_ld ();  // scoreboard <-> LSU load path
  ogv_sb_if #(.CFG(CFG)) sb_st ();  // scoreboard <-> LSU store path
  ogv_sb_if #(.CFG(CFG)) sb_div ();  // scoreboard <-> divide unit
  ogv_sb_if #(.CFG(CFG)) sb_misc ();  // scoreboard <-> misc pipe
  ogv_wr_evt_if wr_evt[NBANK] ();  // writeback -> scoreboard
  ogv_vrf_rd_if #(.CFG(CFG)) fma_rd[NFMA*3] ();  // FMA operand reads: issue -> VRF -> pipe
  ogv_vrf_rd_if #(.CFG(CFG)) sh_rd[ogv_vrf_pkg::NSH] ();  // shared reads (ogv_vrf_pkg::SH_*)
  ogv_vrf_bank_if #(.CFG(CFG)) bank_wr[NBANK] ();  // writeback -> VRF banks
  ogv_vrf_wr_if #(.CFG(CFG)) fma_wr[NFMA] ();  // FMA writeback
  ogv_vrf_wr_if #(.CFG(CFG)) ld_wr ();  // load writeback
  ogv_vrf_wr_if #(.CFG(CFG)) div_wr ();  // divide writeback
  ogv_vrf_wr_if #(.CFG(CFG)) misc_wr ();  // misc pipe writeback
  ogv_vrf_wr_if #(.CFG(CFG)) scrub_wr ();  // VRF scrubber write-back (lowest priority)
  ogv_scrub_if scrub_regs ();  // register block <-> VRF scrubber
  logic scrub_idle;  // VRF scrubber: no read or write-back under way
  ogv_fwd_if #(
      .CFG  (CFG),
      .PAR_W(ogv_pkg::GEN_W)
  ) misc_fwd ();  // misc result beats, a cycle after pending
  // (the FMA operand stages and the LSU's store-data reader take the buses)
  logic           misc_pend;  // misc result beat pending (slot, generation)
  ogv_pkg::slot_t misc_pend_slot;
  ogv_pkg::gen_t  misc_pend_par;

  ogv_fwd_if #(.CFG(CFG)) fwd_early[NFMA] ();  // 32/16-bit results, a cycle early
  ogv_fwd_if #(.CFG(CFG)) fwd_final[NFMA] ();  // writeback beats
  ogv_cpl_if cpl_rpt[NCPL] ();  // completion reports
  ogv_buserr_if buserr ();  // store write errors after commit
  ogv_regs_if #(.CFG(CFG)) regs ();  // register block <-> core
  ogv_fault_if wdog_fault ();  // watchdog
  ogv_fault_if ecc_ce ();  // VRF corrected error
  ogv_fault_if ecc_ue ();  // VRF uncorrectable error
  ogv_fault_if tmo_fault ();  // AXI timeout
  ogv_hb_if #(.CFG(CFG)) hb ();  // history buffer: commit <-> writeback
  ogv_fault_if hb_ue ();  // uncorrectable word found by a history restore

  logic                     vrf_init_busy;  // VRF clear after reset
  logic                     vrf_inj_applied;  // VRF injection acknowledgement (unused here)
  logic                     wdog_expired;
  logic                     commit_idle;
  logic                     commit_trapped;
  logic                     done_evt;
  logic                     perf_stall;
  logic                     perf_cmd;
  logic                     perf_rbeat;
  logic [         NFMA-1:0] perf_fma_beat;

  // Clock gating and quiesce (ogv_cg): gated clocks, busy and wake terms
  logic [         NFMA-1:0] clk_fma;  // gated clock per FMA pipe
  logic                     clk_div;
  logic                     clk_misc;
  logic                     clk_ld;  // LSU load data path
  logic                     clk_st;  // LSU store and element-address buffers
  logic                     clk_hb;  // history-buffer storage
  logic [ogv_pkg::NCGR-1:0] cg_en;  // functional enables (checkers)
  logic [ogv_pkg::NCGR-1:0] cg_gated;  // gated flags (counters)
  logic [ogv_pkg::NCGR-1:0] cg_wake;  // issue wake terms
  logic [         NFMA-1:0] cg_fma_busy;  // issue: FMA queue holds a uop
  logic [         NFMA-1:0] cg_fma_flt;  // pipe: a stage holds a step
  logic [         NFMA-1:0] cg_fma_step;  // step launch per pipe (checkers)
  logic [       3*NFMA-1:0] fma_rd_req;  // FMA read requests, port 3p+k (checkers)
  logic [       3*NFMA-1:0] fma_rd_orphan;  // ... their orphan bits (checkers)
  logic                     div_idle;
  logic                     misc_idle;
  logic                     ld_busy;
  logic                     st_busy;
  logic                     hb_busy;
  logic                     fe_idle;
  logic                     iss_idle;
  logic                     q_stop;  // quiesce: command port stops at a boundary
  logic                     scrub_pause;  // quiesce: scrubber pause

  // ---------------------------------------------------------------------------
  // Commit broadcast per unit: the commit events and state of ctl, with the
  // flush from the unit's own copy of the commit unit's flush register
  // (ogv_commit_pkg::FL_*), so that no unit sees the flush through another
  // unit's fan-out. The load-store unit's idle status goes back on ctl.
  // ---------------------------------------------------------------------------
  localparam int unsigned NFL = ogv_commit_pkg::nflush(NFMA);

  logic [NFL-1:0] flush_rep;  // registered flush copies of the commit unit
  ogv_ctl_if ctl_u[NFL] ();  // per destination unit

  for (genvar d = 0; d < NFL; d++) begin : g_ctl
    assign ctl_u[d].commit_valid = ctl.commit_valid;
    assign ctl_u[d].commit_tag   = ctl.commit_tag;
    assign ctl_u[d].flush        = flush_rep[d];
    assign ctl_u[d].trapped      = ctl.trapped;
    assign ctl_u[d].vcfg_valid   = ctl.vcfg_valid;
    assign ctl_u[d].vcfg         = ctl.vcfg;
    assign ctl_u[d].cq_busy      = ctl.cq_busy;
    if (d != ogv_commit_pkg::FL_LSU) begin : g_idle
      assign ctl_u[d].lsu_wr_idle = 1'b1;
    end
  end

  assign ctl.lsu_wr_idle = ctl_u[ogv_commit_pkg::FL_LSU].lsu_wr_idle;

  // ---------------------------------------------------------------------------
  // Command front end, issue, commit
  // ---------------------------------------------------------------------------
  ogv_cmd #(
      .CFG(CFG)
  ) u_cmd (
      .clk           (clk),
      .rst_ni        (rst_n),
      .s_cmd         (s_cmd),
      .uop_o         (uop_dec),
      .ctl           (ctl_u[ogv_commit_pkg::FL_CMD]),
      .fof           (fof),
      .regs          (regs),
      .wdog_fault    (wdog_fault),
      .wdog_expired_o(wdog_expired),
      .stop_i        (q_stop),
      .idle_o        (fe_idle)
  );

  logic lc_armed;  // lane-compare diagnostic armed (safety manager)
  logic lc_take;  // issue: an FMA instruction took it
  logic lc_diag;  // ... and is diagnosed
  logic lc_end;  // a pipe completed the diagnosed instruction

  ogv_issue #(
      .CFG(CFG)
  ) u_issue (
      .clk             (clk),
      .rst_ni          (rst_n),
      .uop_i           (uop_dec),
      .alloc           (alloc),
      .ctl             (ctl_u[ogv_commit_pkg::FL_ISSUE]),
      .flush_gate_i    (flush_rep[ogv_commit_pkg::FL_ISSUE_OUT]),
      .ld_uop          (ld_uop),
      .st_uop          (st_uop),
      .div_uop         (div_uop),
      .misc_uop        (misc_uop),
      .fma_beat        (fma_beat),
      .fma_rd          (fma_rd),
      .sb_ld           (sb_ld),
      .sb_st           (sb_st),
      .sb_div          (sb_div),
      .sb_misc         (sb_misc),
      .wr_evt          (wr_evt),
      .vrf_init_busy_i (vrf_init_busy),
      .misc_pend_i     (misc_pend),
      .misc_pend_slot_i(misc_pend_slot),
      .misc_pend_par_i (misc_pend_par),
      .perf_stall_o    (perf_stall),
      .lc_armed_i      (lc_armed),
      .lc_take_o       (lc_take),
      .lc_diag_o       (lc_diag),
      .cg_wake_o       (cg_wake),
      .cg_fma_busy_o   (cg_fma_busy),
      .idle_o          (iss_idle)
  );

  ogv_commit #(
      .CFG(CFG)
  ) u_commit (
      .clk        (clk),
      .rst_ni     (rst_n),
      .clk_hb_i   (clk_hb),
      .alloc      (alloc),
      .cpl        (cpl_rpt),
      .buserr     (buserr),
      .ctl        (ctl),
      .flush_rep_o(flush_rep),
      .fof        (fof),
      .m_rsp      (m_rsp),
      .hb         (hb),
      .hb_ue      (hb_ue),
      .wdog_i     (wdog_fault.valid),
      .done_evt_o (done_evt),
      .idle_o     (commit_idle),
      .trapped_o  (commit_trapped),
      .perf_cmd_o (perf_cmd),
      .hb_busy_o  (hb_busy)
  );

  // Residue checker ports of the safety manager: every checker of every FMA
  // lane, then the divide unit's, then every converter checker of the misc
  // and convert pipe.
  localparam int unsigned NCHK_PIPE = CFG.nlanes * ogv_pkg::FMA_NCHK_LANE;
  localparam int unsigned RES_DIV = NFMA * NCHK_PIPE;  // divide and square root
  localparam int unsigned RES_MISC = RES_DIV + 1;  // converters
  localparam int unsigned NCHK_MISC = CFG.nlanes * ogv_misc_pkg::CVT_NCHK;
  localparam int unsigned NRES = RES_MISC + NCHK_MISC;

  ogv_fault_if residue_fault[NRES] ();  // residue checkers
  ogv_fault_if pipe_lc_fault[NFMA] ();  // lane-compare mismatch per pipe
  logic                    [NFMA-1:0] pipe_lc_end;
  ogv_safety_pkg::lc_res_t [NFMA-1:0] pipe_lc_res;  // result summary, with pipe_lc_end
  ogv_safety_pkg::inject_t            inject;  // one-shot error injection
  ogv_pkg::fault_level_e              fault_level;

  // ---------------------------------------------------------------------------
  // FMA pipes
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NFMA; p++) begin : g_fma
    ogv_fma_pipe #(
        .CFG (CFG),
        .PIPE(p)
    ) u_fma_pipe (
        .clk         (clk_fma[p]),
        .rst_ni      (rst_n),
        .beat        (fma_beat[p]),
        .rd          (fma_rd[3*p+:3]),
        .wr          (fma_wr[p]),
        .fwd_early   (fwd_early[p]),
        .fwd_final   (fwd_final[p]),
        .fwd_in_early(fwd_early),
        .fwd_in_final(fwd_final),
        .fwd_in_misc (misc_fwd),
        .cpl         (cpl_rpt[p]),
        .ctl         (ctl_u[ogv_commit_pkg::FL_FMA+p]),
        .res_fault   (residue_fault[p*NCHK_PIPE+:NCHK_PIPE]),
        .inject_i    (inject),
        .lc_fault    (pipe_lc_fault[p]),
        .lc_end_o    (pipe_lc_end[p]),
        .lc_res_o    (pipe_lc_res[p]),
        .perf_beat_o (perf_fma_beat[p])
    );

    assign cg_fma_flt[p]  = |fma_beat[p].flt_valid;
    assign cg_fma_step[p] = fma_beat[p].valid;
    for (genvar k = 0; k < 3; k++) begin : g_rd
      assign fma_rd_req[3*p+k]    = fma_rd[3*p+k].req;
      assign fma_rd_orphan[3*p+k] = fma_rd[3*p+k].orphan;
    end
  end

  // ---------------------------------------------------------------------------
  // Misc and convert pipe
  // ---------------------------------------------------------------------------
  ogv_misc #(
      .CFG(CFG)
  ) u_misc (
      .clk            (clk_misc),
      .rst_ni         (rst_n),
      .uop_i          (misc_uop),
      .sb             (sb_misc),
      .rd             (sh_rd[ogv_vrf_pkg::SH_MISC]),
      .wr             (misc_wr),
      .fwd_pend_o     (misc_pend),
      .fwd_pend_slot_o(misc_pend_slot),
      .fwd_pend_par_o (misc_pend_par),
      .fwd            (misc_fwd),
      .cpl            (cpl_rpt[CPL_MISC]),
      .ctl            (ctl_u[ogv_commit_pkg::FL_MISC]),
      .res_fault      (residue_fault[RES_MISC+:NCHK_MISC]),
      .inject_i       (inject),
      .idle_o         (misc_idle)
  );

  // ---------------------------------------------------------------------------
  // Register file and writeback network
  // ---------------------------------------------------------------------------
  ogv_vrf_pkg::vrf_inj_t vrf_inj;

  ogv_vrf #(
      .CFG(CFG)
  ) u_vrf (
      .clk          (clk),
      .rst_ni       (rst_n),
      .alloc        (alloc),
      .fma_rd       (fma_rd),
      .sh_rd        (sh_rd),
      .bank_wr      (bank_wr),
      .ecc_ce       (ecc_ce),
      .ecc_ue       (ecc_ue),
      .hb_ue        (hb_ue),
      .inj_i        (vrf_inj),
      .inj_applied_o(vrf_inj_applied),
      .scrub        (scrub_regs),
      .scrub_wr     (scrub_wr),
      .scrub_pause_i(vrf_init_busy || scrub_pause),
      .scrub_idle_o (scrub_idle)
  );

  ogv_wb #(
      .CFG(CFG)
  ) u_wb (
      .clk        (clk),
      .rst_ni     (rst_n),
      .fma_wr     (fma_wr),
      .ld_wr      (ld_wr),
      .div_wr     (div_wr),
      .misc_wr    (misc_wr),
      .scrub_wr   (scrub_wr),
      .bank_wr    (bank_wr),
      .wr_evt     (wr_evt),
      .hb         (hb),
      .flush_i    (flush_rep[ogv_commit_pkg::FL_WB]),
      .init_busy_o(vrf_init_busy)
  );

  // ---------------------------------------------------------------------------
  // Load-store unit
  // ---------------------------------------------------------------------------
  ogv_lsu #(
      .CFG(CFG)
  ) u_lsu (
      .clk         (clk),
      .rst_ni      (rst_n),
      .clk_ld_i    (clk_ld),
      .clk_st_i    (clk_st),
      .ld_uop      (ld_uop),
      .st_uop      (st_uop),
      .sb_ld       (sb_ld),
      .sb_st       (sb_st),
      .st_rd       (sh_rd[ogv_vrf_pkg::SH_STORE]),
      .ld_rd       (sh_rd[ogv_vrf_pkg::SH_LOAD]),
      .ld_wr       (ld_wr),
      .fwd_in_early(fwd_early),
      .fwd_in_final(fwd_final),
      .fwd_in_misc (misc_fwd),
      .ld_cpl      (cpl_rpt[CPL_LD]),
      .st_cpl      (cpl_rpt[CPL_ST]),
      .buserr      (buserr),
      .ctl         (ctl_u[ogv_commit_pkg::FL_LSU]),
      .regs        (regs),
      .tmo_fault   (tmo_fault),
      .axi         (m_axi),
      .perf_rbeat_o(perf_rbeat),
      .ld_busy_o   (ld_busy),
      .st_busy_o   (st_busy)
  );

  // ---------------------------------------------------------------------------
  // Divide and square-root unit
  // ---------------------------------------------------------------------------
  ogv_divsqrt #(
      .CFG(CFG)
  ) u_divsqrt (
      .clk      (clk_div),
      .rst_ni   (rst_n),
      .uop_i    (div_uop),
      .sb       (sb_div),
      .rd       (sh_rd[ogv_vrf_pkg::SH_DIV]),
      .wr       (div_wr),
      .cpl      (cpl_rpt[CPL_DIV]),
      .ctl      (ctl_u[ogv_commit_pkg::FL_DIV]),
      .res_fault(residue_fault[RES_DIV]),
      .inj_i    (inject),
      .idle_o   (div_idle)
  );

  // ---------------------------------------------------------------------------
  // Register block and safety manager
  // ---------------------------------------------------------------------------
  ogv_safety_regs_if saf_regs ();  // register block <-> safety manager
  ogv_fault_if lc_fault ();  // lane-compare diagnostic
  ogv_safety_pkg::lc_res_t            lc_res;  // result summary of the diagnosed instruction

  // Lane-compare reports of the pipes: one diagnosed instruction runs at a
  // time, so at most one pipe reports (the lowest wins otherwise).
  logic                    [NFMA-1:0] lc_rep_valid;
  ogv_pkg::fault_info_t    [NFMA-1:0] lc_rep_info;

  for (genvar p = 0; p < NFMA; p++) begin : g_lc_rep
    assign lc_rep_valid[p] = pipe_lc_fault[p].valid;
    assign lc_rep_info[p]  = pipe_lc_fault[p].info;
  end

  always_comb begin
    lc_fault.valid = |lc_rep_valid;
    lc_fault.info  = lc_rep_info[0];
    for (int p = NFMA - 1; p >= 0; p--) begin
      if (lc_rep_valid[p]) lc_fault.info = lc_rep_info[p];
    end
  end

  assign lc_end = |pipe_lc_end;

  // The summary of the pipe that completed the diagnosed instruction.
  always_comb begin
    lc_res = '0;
    for (int p = 0; p < NFMA; p++) begin
      if (pipe_lc_end[p]) lc_res = pipe_lc_res[p];
    end
  end

  // ECC error injection: the safety manager's one-shot request flips one or
  // two bits of the next word written in the chosen lane.
  assign vrf_inj = ogv_vrf_pkg::ecc_inj(
      inject.valid && (inject.target inside {ogv_safety_pkg::INJ_ECC_SINGLE,
                                             ogv_safety_pkg::INJ_ECC_DOUBLE}),
      inject.target == ogv_safety_pkg::INJ_ECC_DOUBLE,
      inject.lane
  );

  ogv_safety #(
      .CFG (CFG),
      .NRES(NRES)
  ) u_safety (
      .clk          (clk),
      .rst_ni       (rst_n),
      .residue      (residue_fault),
      .ecc_ce       (ecc_ce),
      .ecc_ue       (ecc_ue),
      .wdog         (wdog_fault),
      .axi_tmo      (tmo_fault),
      .lane_cmp     (lc_fault),
      .regs         (saf_regs),
      .lc_armed_o   (lc_armed),
      .lc_take_i    (lc_take),
      .lc_diag_i    (lc_diag),
      .lc_end_i     (lc_end),
      .lc_res_i     (lc_res),
      .lc_flush_i   (flush_rep[ogv_commit_pkg::FL_SAFETY]),
      .inject_o     (inject),
      .fault_level_o(fault_level)
  );

  assign fault_level_o = fault_level;

  ogv_perf #(
      .NFMA(NFMA)
  ) u_perf (
      .clk           (clk),
      .rst_ni        (rst_n),
      .cmd_evt_i     (perf_cmd),
      .fma_beat_evt_i(perf_fma_beat),
      .rbeat_evt_i   (perf_rbeat),
      .stall_evt_i   (perf_stall),
      .idle_i        (commit_idle && !vrf_init_busy),
      .trapped_i     (commit_trapped),
      .wdog_expired_i(wdog_expired),
      .axi_tmo_i     (saf_regs.synd[ogv_pkg::FSRC_AXI_TMO]),
      .ecc_ce_i      (saf_regs.synd[ogv_pkg::FSRC_ECC_CE]),
      .ecc_ue_i      (saf_regs.synd[ogv_pkg::FSRC_ECC_UE]),
      .gated_i       (cg_gated),
      .quiesced_i    (quiesce_ack_o),
      .status_o      (regs.status)
  );

  assign regs.done_evt = done_evt;

  ogv_regs #(
      .CFG(CFG)
  ) u_regs (
      .pclk       (pclk),
      .prst_ni    (prst_n),
      .s_axil     (s_axil),
      .clk        (clk),
      .rst_ni     (rst_n),
      .core       (regs),
      .saf        (saf_regs),
      .scrub      (scrub_regs),
      .irq_done_o (irq_done_o),
      .irq_fault_o(irq_fault_o)
  );

  // ---------------------------------------------------------------------------
  // Clock gating of the datapath regions and the quiesce handshake
  // ---------------------------------------------------------------------------
  // The register-file scrubber pauses on scrub_pause and reports scrub_idle
  // (clock gating chapter, Scrubber pause contract).
  ogv_cg #(
      .CFG(CFG)
  ) u_cg (
      .clk          (clk),
      .rst_ni       (rst_n),
      .test_en_i    (test_en_i),
      .cg_dis_i     (regs.cg_dis),
      .fma_qbusy_i  (cg_fma_busy),
      .fma_flt_i    (cg_fma_flt),
      .div_idle_i   (div_idle),
      .misc_idle_i  (misc_idle),
      .ld_busy_i    (ld_busy),
      .st_busy_i    (st_busy),
      .hb_busy_i    (hb_busy),
      .iss_wake_i   (cg_wake),
      .inj_i        (inject.valid),
      .clk_fma_o    (clk_fma),
      .clk_div_o    (clk_div),
      .clk_misc_o   (clk_misc),
      .clk_ld_o     (clk_ld),
      .clk_st_o     (clk_st),
      .clk_hb_o     (clk_hb),
      .en_o         (cg_en),
      .gated_o      (cg_gated),
      .quiesce_req_i(quiesce_req_i),
      .quiesce_ack_o(quiesce_ack_o),
      .fe_idle_i    (fe_idle),
      .iss_idle_i   (iss_idle),
      .commit_idle_i(commit_idle),
      .rsp_empty_i  (!m_rsp.tvalid),
      .buserr_idle_i(!buserr.valid),
      .init_done_i  (!vrf_init_busy),
      .scrub_idle_i (scrub_idle),
      .tmo_seen_i   (saf_regs.synd[ogv_pkg::FSRC_AXI_TMO]),
      .stop_o       (q_stop),
      .scrub_pause_o(scrub_pause)
  );

endmodule
