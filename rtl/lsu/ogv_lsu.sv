// ogv_lsu: load-store unit (unit-stride, strided and indexed accesses).
// Function : load path (ogv_lsu_ld_ctl: queue, slots with one ARID each,
//            memory ordering, access-fault scan with the MPU, burst split,
//            credits, landing-buffer reservation; ogv_lsu_idx: index reader
//            of indexed loads; ogv_lsu_ld_data: landing buffer, realigner,
//            VRF write with tail merge) and store path
//            (ogv_lsu_st_ctl: store table, access-fault scan, data and index
//            readers with chaining and forwarding from the result buses, store
//            and element-address buffers, commit release; ogv_lsu_st_axi: AW
//            with one AWID per store-table entry, W with exact WSTRB, B,
//            bus-error reports), AXI attributes from the register block, AXI
//            timeout reports.
// Latency  : see the sub-units; R and B are always accepted (rready and
//            bready high) into space reserved at request time.
// Handshake: uop channels valid/ready; VRF ports req/gnt; completions and
//            fault reports valid-only; buserr valid/ready; AXI4 per channel.
module ogv_lsu #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
) (
    // clock and reset
    input  logic                clk,
    input  logic                rst_ni,
    // gated clocks: load data path, store and element-address buffers
    input  logic                clk_ld_i,
    input  logic                clk_st_i,
    // instruction queues (issue)
           ogv_uop_if.dst       ld_uop,
           ogv_uop_if.dst       st_uop,
    // scoreboard
           ogv_sb_if.client     sb_ld,
           ogv_sb_if.client     sb_st,
    // VRF shared read ports: store data, load old value
           ogv_vrf_rd_if.client st_rd,
           ogv_vrf_rd_if.client ld_rd,
    // VRF write (load data)
           ogv_vrf_wr_if.client ld_wr,
    // result buses into the store-data reader: FMA early and final, misc
           ogv_fwd_if.dst       fwd_in_early[CFG.nfma],
           ogv_fwd_if.dst       fwd_in_final[CFG.nfma],
           ogv_fwd_if.dst       fwd_in_misc,
    // completion reports
           ogv_cpl_if.unit      ld_cpl,
           ogv_cpl_if.unit      st_cpl,
    // asynchronous store bus errors
           ogv_buserr_if.src    buserr,
    // commit broadcast
           ogv_ctl_if.lsu       ctl,
    // configuration
           ogv_regs_if.lsu      regs,
    // AXI timeout fault report
           ogv_fault_if.src     tmo_fault,
    // AXI4 manager
           ogv_axi_if.mgr       axi,
    // performance event
    output logic                perf_rbeat_o,
    // clock gating busy terms (registered): load path, store table
    output logic                ld_busy_o,
    output logic                st_busy_o
);

  localparam int unsigned NLS = ogv_lsu_pkg::nld_slots(CFG);
  localparam int unsigned SIW = (NLS > 1) ? $clog2(NLS) : 1;
  localparam int unsigned NST = ogv_lsu_pkg::nst_entries(CFG);
  localparam int unsigned NTW = $clog2(NST);
  localparam int unsigned BW = ogv_pkg::axi_data_w(CFG);
  localparam int unsigned LBW = BW + 2;
  localparam int unsigned LAW = $clog2(CFG.ldb_depth);
  localparam int unsigned SBW = $clog2(CFG.stb_depth);
  localparam int unsigned EAW = $clog2(ogv_lsu_pkg::ea_depth(CFG));
  localparam int unsigned NFB = ogv_lsu_pkg::nfwd_bus(CFG);

  if (!ogv_pkg::cfg_legal(CFG)) begin : g_chk
    $fatal(1, "ogv_lsu: illegal configuration");
  end

  // ---------------------------------------------------------------------------
  // Load path
  // ---------------------------------------------------------------------------
  logic [NST-1:0] st_live_v;
  logic [NST-1:0] st_cmt;
  ogv_pkg::tag_t [NST-1:0] st_tag;
  logic [NST-1:0][ogv_lsu_pkg::XADDR_W-1:0] st_lo;
  logic [NST-1:0][ogv_lsu_pkg::XADDR_W-1:0] st_hi;
  logic lb_we;
  logic [LAW-1:0] lb_waddr;
  logic [LBW-1:0] lb_wdata;
  ogv_lsu_pkg::acc_desc_t [NLS-1:0] slot_desc;
  logic [NLS-1:0][ogv_lsu_pkg::BCNT_W-1:0] slot_recv;
  logic [NLS-1:0] slot_cpl_done;
  logic [NLS-1:0] slot_flt;
  logic [NLS-1:0][ogv_lsu_pkg::BCNT_W-1:0] slot_fpos;
  ogv_pkg::cause_e [NLS-1:0] slot_fcause;
  logic [NLS-1:0][ogv_pkg::ELEM_IDX_W-1:0] slot_felem;
  logic wrq_valid;
  logic [SIW-1:0] wrq_slot;
  logic wrq_pop;
  logic lb_rd;
  logic [LAW-1:0] lb_raddr;
  logic slot_done;
  logic [SIW-1:0] slot_done_slot;
  logic aux_valid;
  ogv_pkg::cpl_t aux_cpl;
  logic aux_ack;
  logic rd_tmo_req;
  logic rd_tmo_ack;
  logic wr_tmo_req;
  logic wr_tmo_ack;
  logic ix_push;
  logic ix_clr;
  logic [SIW-1:0] ix_idx;
  logic [SIW-1:0] ix_cur;
  ogv_lsu_pkg::acc_desc_t ix_desc;
  logic ix_valid;
  logic [ogv_pkg::AXI_ADDR_W-1:0] ix_ea;
  logic ix_pop;
  logic [NLS-1:0] ix_ue;
  logic [$clog2(ogv_pkg::axi_strb_w(CFG))-1:0] lb_eoff;
  logic lb_ovr;
  logic [ogv_pkg::axi_data_w(CFG)+1:0] lb_ovr_data;
  logic ix_rd_nreq;
  ogv_pkg::slot_t ix_rd_nslot;
  ogv_pkg::tag_t ix_rd_ntag;
  logic ix_rd_gnt;
  logic ix_take;
  ogv_pkg::slot_t ix_take_slot;
  ogv_pkg::gen_t ix_take_par;
  logic mg_rd_nreq;
  ogv_pkg::slot_t mg_rd_nslot;
  ogv_pkg::tag_t mg_rd_ntag;
  logic mg_rd_gnt;
  logic ld_ctl_busy;

  ogv_lsu_ld_ctl #(
      .CFG(CFG)
  ) u_ld_ctl (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .uop_valid_i     (ld_uop.valid),
      .uop_ready_o     (ld_uop.ready),
      .uop_i           (ld_uop.uop),
      .flush_i         (ctl.flush),
      .axi_timeout_i   (regs.cfg.axi_timeout),
      .mpu_i           (regs.mpu),
      .st_live_i       (st_live_v),
      .st_cmt_i        (st_cmt),
      .st_tag_i        (st_tag),
      .st_lo_i         (st_lo),
      .st_hi_i         (st_hi),
      .arvalid_o       (axi.arvalid),
      .arready_i       (axi.arready),
      .arid_o          (axi.arid),
      .araddr_o        (axi.araddr),
      .arlen_o         (axi.arlen),
      .arsize_o        (axi.arsize),
      .rvalid_i        (axi.rvalid),
      .rid_i           (axi.rid),
      .rdata_i         (axi.rdata),
      .rresp_i         (axi.rresp),
      .rlast_i         (axi.rlast),
      .ix_push_o       (ix_push),
      .ix_clr_o        (ix_clr),
      .ix_idx_o        (ix_idx),
      .ix_cur_i        (ix_cur),
      .ix_desc_o       (ix_desc),
      .ix_valid_i      (ix_valid),
      .ix_ea_i         (ix_ea),
      .ix_pop_o        (ix_pop),
      .lb_we_o         (lb_we),
      .lb_waddr_o      (lb_waddr),
      .lb_wdata_o      (lb_wdata),
      .slot_desc_o     (slot_desc),
      .slot_recv_o     (slot_recv),
      .slot_cpl_done_o (slot_cpl_done),
      .slot_flt_o      (slot_flt),
      .slot_fpos_o     (slot_fpos),
      .slot_fcause_o   (slot_fcause),
      .slot_felem_o    (slot_felem),
      .wrq_valid_o     (wrq_valid),
      .wrq_slot_o      (wrq_slot),
      .wrq_pop_i       (wrq_pop),
      .lb_rd_i         (lb_rd),
      .lb_raddr_o      (lb_raddr),
      .lb_eoff_o       (lb_eoff),
      .lb_ovr_o        (lb_ovr),
      .lb_ovr_data_o   (lb_ovr_data),
      .slot_done_i     (slot_done),
      .slot_done_slot_i(slot_done_slot),
      .aux_valid_o     (aux_valid),
      .aux_cpl_o       (aux_cpl),
      .aux_ack_i       (aux_ack),
      .tmo_req_o       (rd_tmo_req),
      .tmo_ack_i       (rd_tmo_ack),
      .busy_o          (ld_ctl_busy)
  );

  ogv_lsu_ld_data #(
      .CFG(CFG)
  ) u_ld_data (
      .clk             (clk_ld_i),
      .rst_ni          (rst_ni),
      .flush_i         (ctl.flush),
      .lb_we_i         (lb_we),
      .lb_waddr_i      (lb_waddr),
      .lb_wdata_i      (lb_wdata),
      .slot_desc_i     (slot_desc),
      .slot_recv_i     (slot_recv),
      .slot_cpl_done_i (slot_cpl_done),
      .slot_flt_i      (slot_flt),
      .slot_fpos_i     (slot_fpos),
      .slot_fcause_i   (slot_fcause),
      .slot_felem_i    (slot_felem),
      .wrq_valid_i     (wrq_valid),
      .wrq_slot_i      (wrq_slot),
      .wrq_pop_o       (wrq_pop),
      .lb_rd_o         (lb_rd),
      .lb_raddr_i      (lb_raddr),
      .lb_eoff_i       (lb_eoff),
      .lb_ovr_i        (lb_ovr),
      .lb_ovr_data_i   (lb_ovr_data),
      .slot_ixue_i     (ix_ue),
      .slot_done_o     (slot_done),
      .slot_done_slot_o(slot_done_slot),
      .sb_written_i    (sb_ld.written),
      .sb_rd_idle_i    (sb_ld.rd_idle),
      .sb_wr_ok_i      (sb_ld.wr_ok),
      .rd_nreq_o       (mg_rd_nreq),
      .rd_nslot_o      (mg_rd_nslot),
      .rd_ntag_o       (mg_rd_ntag),
      .rd_gnt_i        (mg_rd_gnt),
      .rd_rdata_i      (ld_rd.rdata),
      .rd_ue_i         (ld_rd.ue),
      .wr_req_o        (ld_wr.req),
      .wr_slot_o       (ld_wr.slot),
      .wr_par_o        (ld_wr.par),
      .wr_tag_o        (ld_wr.tag),
      .wr_wdata_o      (ld_wr.wdata),
      .wr_lane_we_o    (ld_wr.lane_we),
      .wr_gnt_i        (ld_wr.gnt),
      .aux_valid_i     (aux_valid),
      .aux_cpl_i       (aux_cpl),
      .aux_ack_o       (aux_ack),
      .cpl_valid_o     (ld_cpl.valid),
      .cpl_o           (ld_cpl.cpl)
  );

  // Index reader of indexed loads. Its reads are counted by the scoreboard
  // (sb_ld events, registered below); the old-value read of the write stage
  // is part of the write and is not reported.
  ogv_lsu_idx #(
      .CFG (CFG),
      .NENT(NLS)
  ) u_idx (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .flush_i     (ctl.flush),
      .in_push_i   (ix_push),
      .in_idx_i    (ix_idx),
      .clr_i       (ix_clr),
      .clr_idx_i   (ix_idx),
      .cur_idx_o   (ix_cur),
      .cur_desc_i  (ix_desc),
      .sb_written_i(sb_ld.written),
      .take_o      (ix_take),
      .take_slot_o (ix_take_slot),
      .take_par_o  (ix_take_par),
      .rd_nreq_o   (ix_rd_nreq),
      .rd_nslot_o  (ix_rd_nslot),
      .rd_ntag_o   (ix_rd_ntag),
      .rd_gnt_i    (ix_rd_gnt),
      .rd_rdata_i  (ld_rd.rdata),
      .rd_ue_i     (ld_rd.ue),
      .ea_valid_o  (ix_valid),
      .ea_o        (ix_ea),
      .ea_pop_i    (ix_pop),
      .ue_o        (ix_ue)
  );

  // Read event of the index reader, registered: the cycle after the grant.
  // A grant never comes in a flush cycle (ogv_lsu_rd_share).
  logic           ld_evt_q;
  ogv_pkg::slot_t ld_evt_slot_q;
  ogv_pkg::gen_t  ld_evt_par_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) ld_evt_q <= 1'b0;
    else ld_evt_q <= ix_take && !ctl.flush;
  end

  always_ff @(posedge clk) begin
    if (ix_take) begin
      ld_evt_slot_q <= ix_take_slot;
      ld_evt_par_q  <= ix_take_par;
    end
  end

  assign sb_ld.evt_valid = ld_evt_q;
  assign sb_ld.evt_slot  = ld_evt_slot_q;
  assign sb_ld.evt_par   = ld_evt_par_q;

  // The load's shared VRF read port serves the write stage's old-value read
  // and the index reader; the port request is a register of
  // ogv_lsu_rd_share, loaded from their offers (alternating when both offer).
  ogv_lsu_rd_share u_ld_rd_share (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .flush_i    (ctl.flush),
      .c0_nreq_i  (mg_rd_nreq),
      .c0_nslot_i (mg_rd_nslot),
      .c0_ntag_i  (mg_rd_ntag),
      .c0_gnt_o   (mg_rd_gnt),
      .c1_nreq_i  (ix_rd_nreq),
      .c1_nslot_i (ix_rd_nslot),
      .c1_ntag_i  (ix_rd_ntag),
      .c1_gnt_o   (ix_rd_gnt),
      .rd_req_o   (ld_rd.req),
      .rd_slot_o  (ld_rd.slot),
      .rd_tag_o   (ld_rd.tag),
      .rd_orphan_o(ld_rd.orphan),
      .rd_gnt_i   (ld_rd.gnt)
  );

  // ---------------------------------------------------------------------------
  // Store path
  // ---------------------------------------------------------------------------
  ogv_lsu_pkg::acc_desc_t [NST-1:0]                          st_desc;
  logic                   [  NTW:0]                          cm_ptr;
  logic                   [  NTW:0]                          aw_ptr;
  logic                   [  NTW:0]                          w_ptr;
  logic                                                      bdone;
  logic                   [NTW-1:0]                          bdone_idx;
  logic                                                      sb_re;
  logic                   [SBW-1:0]                          sb_raddr;
  logic                   [ BW-1:0]                          sb_rdata;
  logic                   [  SBW:0]                          sb_rptr;
  logic                   [    1:0]                          ea_re;
  logic                   [    1:0][                EAW-1:0] ea_raddr;
  logic                   [    1:0][ogv_pkg::AXI_ADDR_W-1:0] ea_rdata;
  logic                   [    1:0][                  EAW:0] ea_rptr;
  logic                   [NFB-1:0]                          fwd_valid;
  ogv_pkg::slot_t         [NFB-1:0]                          fwd_slot;
  ogv_pkg::gen_t          [NFB-1:0]                          fwd_gen;
  logic                   [NFB-1:0][                 BW-1:0] fwd_data;

  // Flat bus vector in ogv_lsu_pkg::nfwd_bus order: early, final, misc. The
  // FMA buses carry a generation's parity (zero-extended here), the misc bus
  // the whole generation (its width must be GEN_W: no cast).
  for (genvar q = 0; q < CFG.nfma; q++) begin : g_fwd
    assign fwd_valid[q]          = fwd_in_early[q].valid;
    assign fwd_slot[q]           = fwd_in_early[q].slot;
    assign fwd_gen[q]            = ogv_pkg::gen_t'(fwd_in_early[q].par);
    assign fwd_data[q]           = fwd_in_early[q].data;
    assign fwd_valid[CFG.nfma+q] = fwd_in_final[q].valid;
    assign fwd_slot[CFG.nfma+q]  = fwd_in_final[q].slot;
    assign fwd_gen[CFG.nfma+q]   = ogv_pkg::gen_t'(fwd_in_final[q].par);
    assign fwd_data[CFG.nfma+q]  = fwd_in_final[q].data;
  end
  assign fwd_valid[NFB-1] = fwd_in_misc.valid;
  assign fwd_slot[NFB-1]  = fwd_in_misc.slot;
  assign fwd_gen[NFB-1]   = fwd_in_misc.par;
  assign fwd_data[NFB-1]  = fwd_in_misc.data;

  ogv_lsu_st_ctl #(
      .CFG(CFG)
  ) u_st_ctl (
      .clk           (clk),
      .clk_buf_i     (clk_st_i),
      .rst_ni        (rst_ni),
      .flush_i       (ctl.flush),
      .commit_valid_i(ctl.commit_valid),
      .commit_tag_i  (ctl.commit_tag),
      .wr_idle_o     (ctl.lsu_wr_idle),
      .mpu_i         (regs.mpu),
      .uop_valid_i   (st_uop.valid),
      .uop_ready_o   (st_uop.ready),
      .uop_i         (st_uop.uop),
      .sb_written_i  (sb_st.written),
      .evt_valid_o   (sb_st.evt_valid),
      .evt_slot_o    (sb_st.evt_slot),
      .evt_par_o     (sb_st.evt_par),
      .rd_req_o      (st_rd.req),
      .rd_slot_o     (st_rd.slot),
      .rd_tag_o      (st_rd.tag),
      .rd_orphan_o   (st_rd.orphan),
      .rd_gnt_i      (st_rd.gnt),
      .rd_rdata_i    (st_rd.rdata),
      .rd_ue_i       (st_rd.ue),
      .fwd_valid_i   (fwd_valid),
      .fwd_slot_i    (fwd_slot),
      .fwd_gen_i     (fwd_gen),
      .fwd_data_i    (fwd_data),
      .cpl_valid_o   (st_cpl.valid),
      .cpl_o         (st_cpl.cpl),
      .st_live_o     (st_live_v),
      .st_cmt_o      (st_cmt),
      .st_tag_o      (st_tag),
      .st_lo_o       (st_lo),
      .st_hi_o       (st_hi),
      .desc_o        (st_desc),
      .cm_ptr_o      (cm_ptr),
      .aw_ptr_i      (aw_ptr),
      .w_ptr_i       (w_ptr),
      .bdone_i       (bdone),
      .bdone_idx_i   (bdone_idx),
      .sb_re_i       (sb_re),
      .sb_raddr_i    (sb_raddr),
      .sb_rdata_o    (sb_rdata),
      .sb_rptr_i     (sb_rptr),
      .ea_re_i       (ea_re),
      .ea_raddr_i    (ea_raddr),
      .ea_rdata_o    (ea_rdata),
      .ea_rptr_i     (ea_rptr),
      .busy_o        (st_busy_o)
  );

  ogv_lsu_st_axi #(
      .CFG(CFG)
  ) u_st_axi (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .desc_i       (st_desc),
      .st_lo_i      (st_lo),
      .st_hi_i      (st_hi),
      .cm_ptr_i     (cm_ptr),
      .aw_ptr_o     (aw_ptr),
      .w_ptr_o      (w_ptr),
      .bdone_o      (bdone),
      .bdone_idx_o  (bdone_idx),
      .sb_re_o      (sb_re),
      .sb_raddr_o   (sb_raddr),
      .sb_rdata_i   (sb_rdata),
      .sb_rptr_o    (sb_rptr),
      .ea_re_o      (ea_re),
      .ea_raddr_o   (ea_raddr),
      .ea_rdata_i   (ea_rdata),
      .ea_rptr_o    (ea_rptr),
      .awvalid_o    (axi.awvalid),
      .awready_i    (axi.awready),
      .awid_o       (axi.awid),
      .awaddr_o     (axi.awaddr),
      .awlen_o      (axi.awlen),
      .awsize_o     (axi.awsize),
      .wvalid_o     (axi.wvalid),
      .wready_i     (axi.wready),
      .wdata_o      (axi.wdata),
      .wstrb_o      (axi.wstrb),
      .wlast_o      (axi.wlast),
      .bvalid_i     (axi.bvalid),
      .bid_i        (axi.bid),
      .bresp_i      (axi.bresp),
      .berr_valid_o (buserr.valid),
      .berr_ready_i (buserr.ready),
      .berr_o       (buserr.err),
      .axi_timeout_i(regs.cfg.axi_timeout),
      .tmo_req_o    (wr_tmo_req),
      .tmo_ack_i    (wr_tmo_ack)
  );

  // ---------------------------------------------------------------------------
  // AXI attributes and fixed fields
  // ---------------------------------------------------------------------------
  assign axi.arburst = ogv_lsu_pkg::BURST_INCR;
  assign axi.arlock  = 1'b0;
  assign axi.arcache = regs.cfg.arcache;
  assign axi.arprot  = regs.cfg.arprot;
  assign axi.rready  = 1'b1;
  assign axi.awburst = ogv_lsu_pkg::BURST_INCR;
  assign axi.awlock  = 1'b0;
  assign axi.awcache = regs.cfg.awcache;
  assign axi.awprot  = regs.cfg.awprot;
  assign axi.bready  = 1'b1;

  // ---------------------------------------------------------------------------
  // AXI timeout report: one per timed-out transaction, registered; the read
  // side has priority, the other waits a cycle.
  // ---------------------------------------------------------------------------
  logic tmo_valid_q;

  assign rd_tmo_ack = rd_tmo_req;
  assign wr_tmo_ack = wr_tmo_req && !rd_tmo_req;

  always_ff @(posedge clk) begin
    if (!rst_ni) tmo_valid_q <= 1'b0;
    else tmo_valid_q <= rd_tmo_req || wr_tmo_req;
  end

  assign tmo_fault.valid = tmo_valid_q;
  always_comb begin
    tmo_fault.info     = '0;
    tmo_fault.info.src = ogv_pkg::FSRC_AXI_TMO;
  end

  // ---------------------------------------------------------------------------
  // Performance event
  // ---------------------------------------------------------------------------
  logic perf_rbeat_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) perf_rbeat_q <= 1'b0;
    else perf_rbeat_q <= axi.rvalid;
  end

  assign perf_rbeat_o = perf_rbeat_q;

  // ---------------------------------------------------------------------------
  // Clock-gating busy term of the load data path (registered here for the
  // data path's own requests): the load control's term, or a VRF write, merge
  // read or completion of the data path pending.
  // ---------------------------------------------------------------------------
  logic ld_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) ld_busy_q <= 1'b1;
    else ld_busy_q <= ld_wr.req || mg_rd_nreq || ld_cpl.valid;
  end

  assign ld_busy_o = ld_busy_q || ld_ctl_busy;

  // Unused inputs of the shared interfaces.
  logic unused_ok;
  assign unused_ok = ^{sb_st.rd_idle, sb_st.wr_ok, st_rd.ce, ld_rd.ce,
                       ctl.trapped, ctl.vcfg_valid, ctl.vcfg, ctl.cq_busy, regs.cfg.wdog_limit};

endmodule
