// ogv_lsu_harness: unit-test top of the load-store unit.
// Function : ogv_lsu of configuration CONFIG with flat ports for the
//            testbench: load and store uop fields, commit controls,
//            completion reports, bus-error and timeout reports, the AXI4
//            manager as m_axi_*, MPU regions written through a small port, a
//            behavioural VRF (debug write and read port) whose shared read and
//            write ports grant when the testbench enables them and that marks
//            chosen words uncorrectable, and the project's AXI4 protocol
//            checker on m_axi (assertions on from the first reset). The
//            scoreboard view reports every slot written and free of readers,
//            except one generation the testbench holds, and no writer as
//            checked, except optionally the next generation of the held one.
//            One result bus (FMA early or final of a pipe, or misc) carries a
//            beat the testbench drives; the others are idle. With
//            aw_wait_w the subordinate waits for W before it takes an AW:
//            its AWREADY reaches the manager only while WVALID is high or
//            once the W beats of the presented AW's burst were all taken
//            (awready_to_lsu is the AWREADY the manager sees).
// Latency  : VRF reads return data the cycle after the grant.
// Handshake: as ogv_lsu.
module ogv_lsu_harness #(
    parameter  int unsigned   CONFIG = 0,
    localparam ogv_pkg::cfg_t CFG    = ogv_pkg::cfg_select(CONFIG),
    localparam int unsigned   BW     = ogv_pkg::axi_data_w(CFG),
    localparam int unsigned   SW     = ogv_pkg::axi_strb_w(CFG),
    localparam int unsigned   NL     = CFG.nlanes,
    localparam int unsigned   NSL    = ogv_pkg::nslot(CFG)
) (
    // clock and reset
    input  logic                                    clk,
    input  logic                                    rst_ni,
    // load uop
    input  logic                                    ld_valid,
    output logic                                    ld_ready,
    input  logic          [                    4:0] ld_tag,
    input  logic          [                    4:0] ld_vd,
    input  logic          [                    1:0] ld_sew,
    input  logic          [                   11:0] ld_vl,
    input  logic          [                   31:0] ld_addr,
    input  logic          [                    5:0] ld_beats,
    input  logic          [                   63:0] ld_par,          // generation per beat
    input  logic          [                    5:0] ld_funct,
    input  logic          [                   31:0] ld_stride,
    input  logic          [                    4:0] ld_vs2,
    input  logic          [                   63:0] ld_par_vs2,
    input  logic          [                    2:0] ld_nf,           // NF - 1
    input  logic                                    ld_fof,
    input  logic          [                    1:0] ld_lmul,
    // store uop
    input  logic                                    st_valid,
    output logic                                    st_ready,
    input  logic          [                    4:0] st_tag,
    input  logic          [                    4:0] st_vd,
    input  logic          [                    1:0] st_sew,
    input  logic          [                   11:0] st_vl,
    input  logic          [                   31:0] st_addr,
    input  logic          [                    5:0] st_beats,
    input  logic          [                   63:0] st_par,          // generation per beat
    input  logic          [                    5:0] st_funct,
    input  logic          [                   31:0] st_stride,
    input  logic          [                   15:0] st_htag,
    input  logic          [                    4:0] st_vs2,
    input  logic          [                   63:0] st_par_vs2,
    input  logic          [                   15:0] st_seq,
    input  logic          [                    2:0] st_nf,
    input  logic          [                    1:0] st_lmul,
    // commit
    input  logic                                    commit_valid,
    input  logic          [                    4:0] commit_tag,
    input  logic                                    flush,
    output logic                                    lsu_wr_idle,
    // completions
    output logic                                    ld_cpl_valid,
    output logic          [                    4:0] ld_cpl_tag,
    output logic                                    ld_cpl_trap,
    output logic                                    ld_cpl_mcheck,
    output logic          [                    3:0] ld_cpl_cause,
    output logic          [                   15:0] ld_cpl_elem,
    output logic          [                   11:0] ld_cpl_result,   // VL after a FOF load
    output logic                                    st_cpl_valid,
    output logic          [                    4:0] st_cpl_tag,
    output logic                                    st_cpl_trap,
    output logic                                    st_cpl_mcheck,
    output logic          [                    3:0] st_cpl_cause,
    output logic          [                   15:0] st_cpl_elem,
    // bus errors and timeouts
    output logic                                    berr_valid,
    input  logic                                    berr_ready,
    output logic          [                   15:0] berr_htag,
    output logic          [                   15:0] berr_seq,
    output logic          [                    3:0] berr_cause,
    output logic                                    tmo_valid,
    input  logic          [                   31:0] axi_timeout,
    // behavioural VRF
    input  logic                                    rd_gnt_en,
    input  logic                                    wr_gnt_en,
    input  logic                                    dbg_we,
    input  logic          [    ogv_pkg::SLOT_W-1:0] dbg_slot,
    input  logic          [                 BW-1:0] dbg_wdata,
    output logic          [                 BW-1:0] dbg_rdata,
    output logic                                    st_evt_valid,
    // scoreboard hold: generation sb_hold_gen of slot sb_hold_slot reads as
    // not written and with a pending reader while sb_hold
    input  logic                                    sb_hold,
    input  logic          [    ogv_pkg::SLOT_W-1:0] sb_hold_slot,
    input  ogv_pkg::gen_t                           sb_hold_gen,
    // ... and the writer of the next generation has passed its checks
    input  logic                                    sb_hold_passed,
    // uncorrectable read data: lanes ue_lanes of slot ue_slot while ue_en
    input  logic                                    ue_en,
    input  logic          [    ogv_pkg::SLOT_W-1:0] ue_slot,
    input  logic          [                 NL-1:0] ue_lanes,
    // MPU region write (applied at once)
    input  logic                                    mpu_we,
    input  logic          [                    3:0] mpu_idx,
    input  logic          [                   31:0] mpu_base,
    input  logic          [                   31:0] mpu_limit,
    input  logic          [                    2:0] mpu_attr,        // {wr, rd, en}
    // result bus driven by the testbench: bus fwd_bus (ogv_lsu_pkg::nfwd_bus
    // order: FMA early, FMA final, misc) carries the beat while fwd_valid;
    // an FMA bus carries the parity of fwd_gen, the misc bus all of it
    input  logic                                    fwd_valid,
    input  logic          [                    2:0] fwd_bus,
    input  logic          [    ogv_pkg::SLOT_W-1:0] fwd_slot,
    input  ogv_pkg::gen_t                           fwd_gen,
    input  logic          [                 BW-1:0] fwd_data,
    output logic                                    ld_wr_fire,
    output logic          [    ogv_pkg::SLOT_W-1:0] ld_wr_slot,
    output logic                                    ld_wr_par,
    // subordinate mode: AWREADY only while WVALID is high or after the
    // burst's WLAST; the AWREADY the manager sees (the AW handshake is
    // m_axi_awvalid && awready_to_lsu)
    input  logic                                    aw_wait_w,
    output logic                                    awready_to_lsu,
    // AXI4 manager
    output logic          [  ogv_pkg::AXI_ID_W-1:0] m_axi_awid,
    output logic          [ogv_pkg::AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic          [                    7:0] m_axi_awlen,
    output logic          [                    2:0] m_axi_awsize,
    output logic          [                    1:0] m_axi_awburst,
    output logic                                    m_axi_awlock,
    output logic          [                    3:0] m_axi_awcache,
    output logic          [                    2:0] m_axi_awprot,
    output logic                                    m_axi_awvalid,
    input  logic                                    m_axi_awready,
    output logic          [                 BW-1:0] m_axi_wdata,
    output logic          [                 SW-1:0] m_axi_wstrb,
    output logic                                    m_axi_wlast,
    output logic                                    m_axi_wvalid,
    input  logic                                    m_axi_wready,
    input  logic          [  ogv_pkg::AXI_ID_W-1:0] m_axi_bid,
    input  logic          [                    1:0] m_axi_bresp,
    input  logic                                    m_axi_bvalid,
    output logic                                    m_axi_bready,
    output logic          [  ogv_pkg::AXI_ID_W-1:0] m_axi_arid,
    output logic          [ogv_pkg::AXI_ADDR_W-1:0] m_axi_araddr,
    output logic          [                    7:0] m_axi_arlen,
    output logic          [                    2:0] m_axi_arsize,
    output logic          [                    1:0] m_axi_arburst,
    output logic                                    m_axi_arlock,
    output logic          [                    3:0] m_axi_arcache,
    output logic          [                    2:0] m_axi_arprot,
    output logic                                    m_axi_arvalid,
    input  logic                                    m_axi_arready,
    input  logic          [  ogv_pkg::AXI_ID_W-1:0] m_axi_rid,
    input  logic          [                 BW-1:0] m_axi_rdata,
    input  logic          [                    1:0] m_axi_rresp,
    input  logic                                    m_axi_rlast,
    input  logic                                    m_axi_rvalid,
    output logic                                    m_axi_rready,
    // performance
    output logic                                    perf_rbeat
);

  ogv_uop_if ld_uop ();
  ogv_uop_if st_uop ();
  ogv_sb_if #(.CFG(CFG)) sb_ld ();
  ogv_sb_if #(.CFG(CFG)) sb_st ();
  ogv_vrf_rd_if #(.CFG(CFG)) st_rd ();
  ogv_vrf_rd_if #(.CFG(CFG)) ld_rd ();
  ogv_vrf_wr_if #(.CFG(CFG)) ld_wr ();
  ogv_cpl_if ld_cpl ();
  ogv_cpl_if st_cpl ();
  ogv_buserr_if buserr ();
  ogv_ctl_if ctl ();
  ogv_regs_if #(.CFG(CFG)) regs ();
  ogv_fault_if tmo_fault ();
  ogv_fwd_if #(.CFG(CFG)) fwd_early[CFG.nfma] ();
  ogv_fwd_if #(.CFG(CFG)) fwd_final[CFG.nfma] ();
  ogv_fwd_if #(
      .CFG  (CFG),
      .PAR_W(ogv_pkg::GEN_W)
  ) fwd_misc ();

  for (genvar q = 0; q < CFG.nfma; q++) begin : g_fwd
    assign fwd_early[q].valid   = fwd_valid && 32'(fwd_bus) == q;
    assign fwd_early[q].slot    = fwd_slot;
    assign fwd_early[q].par     = fwd_gen[0];
    assign fwd_early[q].data    = fwd_data;
    assign fwd_early[q].lane_we = '1;
    assign fwd_final[q].valid   = fwd_valid && 32'(fwd_bus) == CFG.nfma + q;
    assign fwd_final[q].slot    = fwd_slot;
    assign fwd_final[q].par     = fwd_gen[0];
    assign fwd_final[q].data    = fwd_data;
    assign fwd_final[q].lane_we = '1;
  end
  assign fwd_misc.valid   = fwd_valid && 32'(fwd_bus) == 2 * CFG.nfma;
  assign fwd_misc.slot    = fwd_slot;
  assign fwd_misc.par     = fwd_gen;
  assign fwd_misc.data    = fwd_data;
  assign fwd_misc.lane_we = '1;
  ogv_axi_if #(.CFG(CFG)) axi ();

  ogv_lsu #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .clk_ld_i    (clk),
      .clk_st_i    (clk),
      .ld_uop      (ld_uop),
      .st_uop      (st_uop),
      .sb_ld       (sb_ld),
      .sb_st       (sb_st),
      .st_rd       (st_rd),
      .ld_rd       (ld_rd),
      .ld_wr       (ld_wr),
      .fwd_in_early(fwd_early),
      .fwd_in_final(fwd_final),
      .fwd_in_misc (fwd_misc),
      .ld_cpl      (ld_cpl),
      .st_cpl      (st_cpl),
      .buserr      (buserr),
      .ctl         (ctl),
      .regs        (regs),
      .tmo_fault   (tmo_fault),
      .axi         (axi),
      .perf_rbeat_o(perf_rbeat),
      .ld_busy_o   (),
      .st_busy_o   ()
  );

  // uops
  always_comb begin
    ld_uop.uop           = '0;
    ld_uop.valid         = ld_valid;
    ld_uop.uop.tag       = ld_tag;
    ld_uop.uop.unit      = ogv_pkg::UNIT_LOAD;
    ld_uop.uop.cls       = ogv_pkg::CLS_LOAD;
    ld_uop.uop.funct     = ld_funct;
    ld_uop.uop.vd        = ld_vd;
    ld_uop.uop.wr_vd     = 1'b1;
    ld_uop.uop.sew       = ogv_pkg::sew_e'(ld_sew);
    ld_uop.uop.vl        = ld_vl;
    ld_uop.uop.addr      = 64'(ld_addr);
    ld_uop.uop.dst_beats = ld_beats;
    ld_uop.uop.par_vd    = ogv_pkg::grp_par_t'(ld_par);
    ld_uop.uop.stride    = 64'(signed'(ld_stride));
    ld_uop.uop.vs2       = ld_vs2;
    ld_uop.uop.rd_vs2    = (ld_funct == 6'(ogv_pkg::LS_INDEXED));
    ld_uop.uop.par_vs2   = ogv_pkg::grp_par_t'(ld_par_vs2);
    ld_uop.uop.nf        = ld_nf;
    ld_uop.uop.fof       = ld_fof;
    ld_uop.uop.lmul      = ogv_pkg::lmul_e'(ld_lmul);
    st_uop.uop           = '0;
    st_uop.valid         = st_valid;
    st_uop.uop.tag       = st_tag;
    st_uop.uop.unit      = ogv_pkg::UNIT_STORE;
    st_uop.uop.cls       = ogv_pkg::CLS_STORE;
    st_uop.uop.funct     = st_funct;
    st_uop.uop.vd        = st_vd;
    st_uop.uop.rd_vd     = 1'b1;
    st_uop.uop.sew       = ogv_pkg::sew_e'(st_sew);
    st_uop.uop.vl        = st_vl;
    st_uop.uop.addr      = 64'(st_addr);
    st_uop.uop.src_beats = st_beats;
    st_uop.uop.par_vd    = ogv_pkg::grp_par_t'(st_par);
    st_uop.uop.stride    = 64'(signed'(st_stride));
    st_uop.uop.host_tag  = st_htag;
    st_uop.uop.vs2       = st_vs2;
    st_uop.uop.rd_vs2    = (st_funct == 6'(ogv_pkg::LS_INDEXED));
    st_uop.uop.par_vs2   = ogv_pkg::grp_par_t'(st_par_vs2);
    st_uop.uop.seq       = st_seq;
    st_uop.uop.nf        = st_nf;
    st_uop.uop.lmul      = ogv_pkg::lmul_e'(st_lmul);
  end
  assign ld_ready         = ld_uop.ready;
  assign st_ready         = st_uop.ready;

  // commit broadcast
  assign ctl.commit_valid = commit_valid;
  assign ctl.commit_tag   = commit_tag;
  assign ctl.flush        = flush;
  assign ctl.trapped      = 1'b0;
  assign ctl.vcfg_valid   = 1'b0;
  assign ctl.vcfg         = '0;
  assign ctl.cq_busy      = 1'b0;
  assign lsu_wr_idle      = ctl.lsu_wr_idle;

  ogv_pkg::mpu_region_t [CFG.nmpu-1:0] mpu_q;

  // core status towards the register block: not used by the LSU
  assign regs.status   = '0;
  assign regs.done_evt = 1'b0;

  // configuration
  always_comb begin
    regs.cfg             = '0;
    regs.cfg.axi_timeout = axi_timeout;
    regs.cfg.arcache     = 4'h3;
    regs.cfg.awcache     = 4'h3;
    regs.mpu             = mpu_q;
  end

  // MPU regions
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      mpu_q <= '0;
    end else if (mpu_we && 32'(mpu_idx) < CFG.nmpu) begin
      mpu_q[mpu_idx[$clog2(CFG.nmpu)-1:0]] <=
          '{base: mpu_base, limit: mpu_limit, en: mpu_attr[0], rd: mpu_attr[1], wr: mpu_attr[2]};
    end
  end

  // scoreboard: every slot written and without pending reader, except the
  // held generation
  always_comb begin
    sb_ld.written = '1;
    sb_ld.rd_idle = '1;
    sb_ld.wr_ok   = '0;
    if (sb_hold) begin
      sb_ld.written[sb_hold_slot[$clog2(NSL)-1:0]][sb_hold_gen]    = 1'b0;
      sb_ld.rd_idle[sb_hold_slot[$clog2(NSL)-1:0]][sb_hold_gen]    = 1'b0;
      sb_ld.wr_ok[sb_hold_slot[$clog2(NSL)-1:0]][sb_hold_gen+1'b1] = sb_hold_passed;
    end
  end
  assign sb_st.written = sb_ld.written;
  assign sb_st.rd_idle = sb_ld.rd_idle;
  assign sb_st.wr_ok   = sb_ld.wr_ok;
  assign st_evt_valid  = sb_st.evt_valid;
  assign ld_wr_fire    = ld_wr.req && ld_wr.gnt;
  assign ld_wr_slot    = ld_wr.slot;
  assign ld_wr_par     = ld_wr.par;

  // behavioural VRF
  logic [BW-1:0] vrf_q      [1<<ogv_pkg::SLOT_W];  // indexed by the full slot
  logic [BW-1:0] st_rdata_q;
  logic [BW-1:0] ld_rdata_q;
  logic          st_ue_q;
  logic          ld_ue_q;

  assign st_rd.gnt = st_rd.req && rd_gnt_en;
  assign ld_rd.gnt = ld_rd.req && rd_gnt_en;
  assign ld_wr.gnt = ld_wr.req && wr_gnt_en;

  always_ff @(posedge clk) begin
    if (st_rd.gnt) st_rdata_q <= vrf_q[st_rd.slot];
    if (st_rd.gnt) st_ue_q <= ue_en && (st_rd.slot == ue_slot);
    if (ld_rd.gnt) ld_rdata_q <= vrf_q[ld_rd.slot];
    if (ld_rd.gnt) ld_ue_q <= ue_en && (ld_rd.slot == ue_slot);
    if (dbg_we) vrf_q[dbg_slot] <= dbg_wdata;
    if (ld_wr.gnt) begin
      for (int l = 0; l < NL; l++) begin
        if (ld_wr.lane_we[l]) vrf_q[ld_wr.slot][64*l+:64] <= ld_wr.wdata[64*l+:64];
      end
    end
  end

  assign st_rd.rdata   = st_rdata_q;
  assign st_rd.ce      = '0;
  assign st_rd.ue      = st_ue_q ? ue_lanes : '0;
  assign ld_rd.rdata   = ld_rdata_q;
  assign ld_rd.ce      = '0;
  assign ld_rd.ue      = ld_ue_q ? ue_lanes : '0;
  assign dbg_rdata     = vrf_q[dbg_slot];

  // completions and reports
  assign ld_cpl_valid  = ld_cpl.valid;
  assign ld_cpl_tag    = ld_cpl.cpl.tag;
  assign ld_cpl_trap   = ld_cpl.cpl.trap;
  assign ld_cpl_mcheck = ld_cpl.cpl.mcheck;
  assign ld_cpl_cause  = ld_cpl.cpl.cause;
  assign ld_cpl_elem   = ld_cpl.cpl.elem;
  assign ld_cpl_result = ld_cpl.cpl.result[11:0];
  assign st_cpl_valid  = st_cpl.valid;
  assign st_cpl_tag    = st_cpl.cpl.tag;
  assign st_cpl_trap   = st_cpl.cpl.trap;
  assign st_cpl_mcheck = st_cpl.cpl.mcheck;
  assign st_cpl_cause  = st_cpl.cpl.cause;
  assign st_cpl_elem   = st_cpl.cpl.elem;
  assign berr_valid    = buserr.valid;
  assign buserr.ready  = berr_ready;
  assign berr_htag     = buserr.err.host_tag;
  assign berr_seq      = buserr.err.seq;
  assign berr_cause    = buserr.err.cause;
  assign tmo_valid     = tmo_fault.valid;

  // Subordinate that waits for W before AW: the W beats of the presented
  // AW's burst were all taken when the WLAST handshakes are ahead of the AW
  // handshakes (W beats follow AW order).
  logic signed [4:0] wl_ahead_q;  // WLAST handshakes less AW handshakes
  logic              aw_data_in;

  assign aw_data_in     = (wl_ahead_q > 0);
  assign awready_to_lsu = axi.awready;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      wl_ahead_q <= '0;
    end else begin
      wl_ahead_q <= wl_ahead_q + 5'(axi.wvalid && axi.wready && axi.wlast) -
                    5'(axi.awvalid && axi.awready);
    end
  end

  // AXI
  assign m_axi_awid    = axi.awid;
  assign m_axi_awaddr  = axi.awaddr;
  assign m_axi_awlen   = axi.awlen;
  assign m_axi_awsize  = axi.awsize;
  assign m_axi_awburst = axi.awburst;
  assign m_axi_awlock  = axi.awlock;
  assign m_axi_awcache = axi.awcache;
  assign m_axi_awprot  = axi.awprot;
  assign m_axi_awvalid = axi.awvalid;
  assign axi.awready   = m_axi_awready && (!aw_wait_w || axi.wvalid || aw_data_in);
  assign m_axi_wdata   = axi.wdata;
  assign m_axi_wstrb   = axi.wstrb;
  assign m_axi_wlast   = axi.wlast;
  assign m_axi_wvalid  = axi.wvalid;
  assign axi.wready    = m_axi_wready;
  assign axi.bid       = m_axi_bid;
  assign axi.bresp     = m_axi_bresp;
  assign axi.bvalid    = m_axi_bvalid;
  assign m_axi_bready  = axi.bready;
  assign m_axi_arid    = axi.arid;
  assign m_axi_araddr  = axi.araddr;
  assign m_axi_arlen   = axi.arlen;
  assign m_axi_arsize  = axi.arsize;
  assign m_axi_arburst = axi.arburst;
  assign m_axi_arlock  = axi.arlock;
  assign m_axi_arcache = axi.arcache;
  assign m_axi_arprot  = axi.arprot;
  assign m_axi_arvalid = axi.arvalid;
  assign axi.arready   = m_axi_arready;
  assign axi.rid       = m_axi_rid;
  assign axi.rdata     = m_axi_rdata;
  assign axi.rresp     = m_axi_rresp;
  assign axi.rlast     = m_axi_rlast;
  assign axi.rvalid    = m_axi_rvalid;
  assign m_axi_rready  = axi.rready;

  // AXI4 protocol checker of the project on the manager port
  ogv_axi4_chk #(
      .CONFIG(CONFIG)
  ) u_axi_chk (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .m_axi_awready(axi.awready),
      .*
  );

  logic unused_ok;
  assign unused_ok = ^{ld_wr.tag, sb_hold_slot, sb_ld.evt_valid, sb_ld.evt_slot,
                       sb_ld.evt_par, sb_st.evt_slot, sb_st.evt_par, tmo_fault.info};

  // Simulation control: assertions off until the first clock edge with reset
  // low (the bench starts from random state, and an edge at time zero can
  // sample it before the bench drives rst_ni); the checkers' own reset gating
  // applies from then on.
  ogv_assert_ctl u_assert_ctl (
      .clk   (clk),
      .rst_ni(rst_ni)
  );

endmodule
