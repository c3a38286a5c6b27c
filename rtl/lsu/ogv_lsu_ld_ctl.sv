// ogv_lsu_ld_ctl: load control of the load-store unit.
// Function : load instruction queue (uq_depth), load-slot allocation (one AXI
//            read ID each, in program order through three order queues: scan,
//            AR generation, read stage), memory-order check against older
//            stores and the index-reader feed; around them the access-fault
//            scan and element-address queue (ogv_lsu_ld_eaq), the burst
//            generator with read credits and landing-buffer space
//            (ogv_lsu_ld_ar), the carried boundary beats of consecutive
//            unit-stride loads (ogv_lsu_ld_carry) and the slot table with R
//            acceptance and the read timeout (ogv_lsu_ld_slots); auxiliary
//            completions (zero length, unsupported, timeout).
// Latency  : a load at the queue head takes a slot in one cycle; its first AR
//            is valid the cycle after, one burst per cycle while allowed.
// Handshake: uop valid/ready; AR valid held with a stable payload until ready;
//            read-stage pop and slot-done pulses from ogv_lsu_ld_data; aux
//            completion and timeout reports held until acknowledged.
module ogv_lsu_ld_ctl #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NLS = ogv_lsu_pkg::nld_slots(CFG),
    localparam int unsigned   SIW = (NLS > 1) ? $clog2(NLS) : 1,
    localparam int unsigned   NST = ogv_lsu_pkg::nst_entries(CFG),
    localparam int unsigned   BW  = ogv_pkg::axi_data_w(CFG),
    localparam int unsigned   LBW = BW + 2,
    localparam int unsigned   LAW = $clog2(CFG.ldb_depth)
) (
    // clock and reset
    input logic clk,
    input logic rst_ni,
    // load instruction queue input (issue)
    input logic uop_valid_i,
    output logic uop_ready_o,
    input ogv_pkg::uop_t uop_i,
    // commit broadcast and configuration
    input logic flush_i,
    input logic [31:0] axi_timeout_i,
    input ogv_pkg::mpu_region_t [CFG.nmpu-1:0] mpu_i,
    // store table view (memory ordering)
    input logic [NST-1:0] st_live_i,
    input logic [NST-1:0] st_cmt_i,
    input ogv_pkg::tag_t [NST-1:0] st_tag_i,
    input logic [NST-1:0][ogv_lsu_pkg::XADDR_W-1:0] st_lo_i,
    input logic [NST-1:0][ogv_lsu_pkg::XADDR_W-1:0] st_hi_i,
    // AXI read address channel
    output logic arvalid_o,
    input logic arready_i,
    output logic [ogv_pkg::AXI_ID_W-1:0] arid_o,
    output logic [ogv_pkg::AXI_ADDR_W-1:0] araddr_o,
    output logic [7:0] arlen_o,
    output logic [2:0] arsize_o,
    // AXI read data channel (always accepted)
    input logic rvalid_i,
    input logic [ogv_pkg::AXI_ID_W-1:0] rid_i,
    input logic [BW-1:0] rdata_i,
    input logic [1:0] rresp_i,
    input logic rlast_i,
    // index reader (indexed loads): accesses in order, element addresses;
    // ix_clr_o: a slot (ix_idx_o) is allocated to a load of any kind
    output logic ix_push_o,
    output logic ix_clr_o,
    output logic [SIW-1:0] ix_idx_o,
    input logic [SIW-1:0] ix_cur_i,
    output ogv_lsu_pkg::acc_desc_t ix_desc_o,
    input logic ix_valid_i,
    input logic [ogv_pkg::AXI_ADDR_W-1:0] ix_ea_i,
    output logic ix_pop_o,
    // landing-buffer write port
    output logic lb_we_o,
    output logic [LAW-1:0] lb_waddr_o,
    output logic [LBW-1:0] lb_wdata_o,
    // slot table view (ogv_lsu_ld_data)
    output ogv_lsu_pkg::acc_desc_t [NLS-1:0] slot_desc_o,
    output logic [NLS-1:0][ogv_lsu_pkg::BCNT_W-1:0] slot_recv_o,
    output logic [NLS-1:0] slot_cpl_done_o,
    output logic [NLS-1:0] slot_flt_o,
    output logic [NLS-1:0][ogv_lsu_pkg::BCNT_W-1:0] slot_fpos_o,
    output ogv_pkg::cause_e [NLS-1:0] slot_fcause_o,
    output logic [NLS-1:0][ogv_pkg::ELEM_IDX_W-1:0] slot_felem_o,
    output logic wrq_valid_o,
    output logic [SIW-1:0] wrq_slot_o,
    input logic wrq_pop_i,
    input logic lb_rd_i,
    output logic [LAW-1:0] lb_raddr_o,
    output logic [$clog2(ogv_pkg::axi_strb_w(CFG))-1:0] lb_eoff_o,  // element offset, indexed
    output logic lb_ovr_o,  // carried beat in place of the landing word read last cycle
    output logic [LBW-1:0] lb_ovr_data_o,
    input logic slot_done_i,
    input logic [SIW-1:0] slot_done_slot_i,
    // auxiliary completions (zero-length, unsupported, timeout)
    output logic aux_valid_o,
    output ogv_pkg::cpl_t aux_cpl_o,
    input logic aux_ack_i,
    // read timeout report
    output logic tmo_req_o,
    input logic tmo_ack_i,
    // clock gating: a load is queued or in flight (registered)
    output logic busy_o
);

  import ogv_lsu_pkg::*;

  localparam int unsigned OFF_W = $clog2(ogv_pkg::axi_strb_w(CFG));
  localparam int unsigned BA_W = ogv_pkg::AXI_ADDR_W - OFF_W;

  if ((NLS & (NLS - 1)) != 0 || (CFG.ldb_depth & (CFG.ldb_depth - 1)) != 0 ||
      CFG.ldb_depth < ogv_pkg::AXI_MAX_BURST || SIW > ogv_pkg::AXI_ID_W ||
      (CFG.uq_depth & (CFG.uq_depth - 1)) != 0) begin : g_chk
    $fatal(1, "ogv_lsu_ld_ctl: load slots and landing buffer must be powers of two");
  end

  // ---------------------------------------------------------------------------
  // Load instruction queue
  // ---------------------------------------------------------------------------
  logic                                       lq_full;
  logic                                       lq_empty;
  logic                                       lq_pop;
  ogv_pkg::uop_t                              lq_head;
  logic          [$clog2(CFG.uq_depth+1)-1:0] unused_lq_cnt;

  ogv_fifo #(
      .WIDTH($bits(ogv_pkg::uop_t)),
      .DEPTH(CFG.uq_depth)
  ) u_lq (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (uop_valid_i && !lq_full),
      .wdata_i(uop_i),
      .full_o (lq_full),
      .pop_i  (lq_pop),
      .rdata_o(lq_head),
      .empty_o(lq_empty),
      .count_o(unused_lq_cnt)
  );

  assign uop_ready_o = !lq_full;

  // ---------------------------------------------------------------------------
  // Descriptor of the queue head and the slot allocation
  // ---------------------------------------------------------------------------
  acc_desc_t           head_desc;
  logic                head_imm;  // completes without memory access
  logic                head_unsup;
  logic      [NST-1:0] head_dep;
  logic      [NLS-1:0] slot_busy;
  logic      [NLS-1:0] sc_hold;
  logic      [NLS-1:0] slot_free;
  logic      [SIW-1:0] free_idx;
  logic                any_free;
  logic                alloc;

  assign head_desc  = acc_desc(lq_head, BCNT_W'(lq_head.dst_beats), OFF_W);

  // Functions above indexed complete as illegal (the decoder refuses them).
  // Misaligned elements and permission faults are found by the scan, element
  // by element.
  assign head_unsup = (lq_head.funct > ogv_pkg::CMD_FUNCT_W'(ogv_pkg::LS_INDEXED));
  assign head_imm   = head_unsup || (head_desc.len == '0);

  // Older stores the load waits for: a unit-stride load waits for those whose
  // byte range overlaps [base, base + len); a strided load, whose elements
  // are not in that range, and a load that wraps at the top of the address
  // space wait for every older store (an indexed load is strided here; a
  // strided or wrapping store reports
  // the whole address space as its range). Committed stores are always
  // older; uncommitted ones are compared by tag. Stores entering the table
  // later are younger (issue is in order), so the mask is final here.
  always_comb begin
    for (int e = 0; e < NST; e++) begin
      logic [XADDR_W-1:0] lo;
      logic [XADDR_W-1:0] hi;
      logic               older;
      logic               overlap;
      logic               all_st;
      lo          = XADDR_W'(head_desc.addr);
      hi          = XADDR_W'(head_desc.addr) + XADDR_W'(head_desc.len);
      older       = st_cmt_i[e] || ogv_pkg::tag_older(st_tag_i[e], head_desc.tag);
      overlap     = (lo < st_hi_i[e]) && (st_lo_i[e] < hi);
      all_st      = head_desc.strided || (hi[XADDR_W-1] && (hi[XADDR_W-2:0] != '0));
      head_dep[e] = st_live_i[e] && older && (all_st || overlap);
    end
  end

  // A slot is free when its load has completed and the scan no longer holds
  // it (a faulted indexed load may complete while the scan still consumes
  // its remaining element addresses).
  always_comb begin
    free_idx = '0;
    any_free = 1'b0;
    for (int s = NLS - 1; s >= 0; s--) begin
      slot_free[s] = !slot_busy[s] && !sc_hold[s];
      if (slot_free[s]) begin
        free_idx = SIW'(s);
        any_free = 1'b1;
      end
    end
  end

  assign alloc = !lq_empty && !head_imm && any_free && !flush_i;

  // ---------------------------------------------------------------------------
  // Order queues: AR generation order and read-stage (write) order
  // ---------------------------------------------------------------------------
  logic                     arq_empty;
  logic                     arq_pop;
  logic [          SIW-1:0] arq_slot;
  logic                     unused_arq_full;
  logic                     unused_wrq_full;
  logic                     wrq_empty;
  logic [$clog2(NLS+1)-1:0] unused_arq_cnt;
  logic [$clog2(NLS+1)-1:0] unused_wrq_cnt;

  ogv_fifo #(
      .WIDTH(SIW),
      .DEPTH(NLS)
  ) u_arq (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (alloc),
      .wdata_i(free_idx),
      .full_o (unused_arq_full),
      .pop_i  (arq_pop),
      .rdata_o(arq_slot),
      .empty_o(arq_empty),
      .count_o(unused_arq_cnt)
  );

  ogv_fifo #(
      .WIDTH(SIW),
      .DEPTH(NLS)
  ) u_wrq (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (alloc),
      .wdata_i(free_idx),
      .full_o (unused_wrq_full),
      .pop_i  (wrq_pop_i),
      .rdata_o(wrq_slot_o),
      .empty_o(wrq_empty),
      .count_o(unused_wrq_cnt)
  );

  assign wrq_valid_o = !wrq_empty && !flush_i;

  // ---------------------------------------------------------------------------
  // Access-fault scan (scan order queue) and element-address queue
  // ---------------------------------------------------------------------------
  acc_desc_t       [                NLS-1:0]                          desc;
  logic            [                NLS-1:0][             BCNT_W-1:0] sc_ok;
  logic            [                NLS-1:0]                          sc_flt;
  ogv_pkg::cause_e [                NLS-1:0]                          sc_cause;
  logic            [                NLS-1:0][ogv_pkg::ELEM_IDX_W-1:0] sc_elem;
  logic                                                               eaq_pop;
  logic            [ogv_pkg::AXI_ADDR_W-1:0]                          eaq_head;

  ogv_lsu_ld_eaq #(
      .CFG(CFG)
  ) u_eaq (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .mpu_i      (mpu_i),
      .alloc_i    (alloc),
      .alloc_idx_i(free_idx),
      .slot_desc_i(desc),
      .ix_valid_i (ix_valid_i),
      .ix_ea_i    (ix_ea_i),
      .ix_pop_o   (ix_pop_o),
      .sc_ok_o    (sc_ok),
      .sc_flt_o   (sc_flt),
      .sc_cause_o (sc_cause),
      .sc_elem_o  (sc_elem),
      .sc_hold_o  (sc_hold),
      .eaq_pop_i  (eaq_pop),
      .eaq_head_o (eaq_head)
  );

  // Index reader feed: indexed loads in allocation order; every allocation
  // clears the slot's index-error flag.
  assign ix_push_o = alloc && head_desc.indexed;
  assign ix_clr_o  = alloc;
  assign ix_idx_o  = free_idx;
  assign ix_desc_o = desc[ix_cur_i];

  // ---------------------------------------------------------------------------
  // Burst generator: AR, read credits, landing-buffer space
  // ---------------------------------------------------------------------------
  logic [ NLS-1:0][NST-1:0] dep;
  logic                     ar_load;
  logic                     ar_first;
  logic                     ar_carry;
  logic                     ar_src;
  logic                     carry_hit;
  logic [BA_W-1:0]          carry_ba;
  logic                     r_last_beat;
  logic [   LAW:0]          lres_q;  // registered in u_ar (the checker reads it here)
  logic [   LAW:0]          lrd_q;  // registered in u_ar (the checker reads it here)

  ogv_lsu_ld_ar #(
      .CFG(CFG)
  ) u_ar (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .arq_empty_i  (arq_empty),
      .arq_slot_i   (arq_slot),
      .desc_i       (desc[arq_slot]),
      .dep_clear_i  ((dep[arq_slot] & st_live_i) == '0),
      .eaq_head_i   (eaq_head),
      .eaq_pop_o    (eaq_pop),
      .sc_ok_i      (sc_ok[arq_slot]),
      .sc_flt_i     (sc_flt[arq_slot]),
      .arq_pop_o    (arq_pop),
      .carry_hit_i  (carry_hit),
      .carry_ba_o   (carry_ba),
      .ar_carry_o   (ar_carry),
      .ar_load_o    (ar_load),
      .ar_first_o   (ar_first),
      .ar_src_o     (ar_src),
      .arvalid_o    (arvalid_o),
      .arready_i    (arready_i),
      .arid_o       (arid_o),
      .araddr_o     (araddr_o),
      .arlen_o      (arlen_o),
      .arsize_o     (arsize_o),
      .r_last_beat_i(r_last_beat),
      .lres_o       (lres_q),
      .lrd_o        (lrd_q),
      .lb_rd_i      (lb_rd_i),
      .lb_raddr_o   (lb_raddr_o),
      .lb_eoff_o    (lb_eoff_o)
  );

  // ---------------------------------------------------------------------------
  // Slot table: state, R acceptance, read timeout
  // ---------------------------------------------------------------------------
  logic                    tmo_cpl;
  ogv_pkg::tag_t           tmo_tag;
  logic                    r_final;
  logic                    carry_land;
  logic          [SIW-1:0] carry_land_slot;

  ogv_lsu_ld_slots #(
      .CFG(CFG)
  ) u_slots (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .axi_timeout_i   (axi_timeout_i),
      .alloc_i         (alloc),
      .alloc_idx_i     (free_idx),
      .alloc_desc_i    (head_desc),
      .alloc_dep_i     (head_dep),
      .st_live_i       (st_live_i),
      .slot_busy_o     (slot_busy),
      .ar_load_i       (ar_load),
      .ar_slot_i       (arq_slot),
      .ar_first_i      (ar_first),
      .ar_carry_i      (ar_carry),
      .lres_i          (lres_q[LAW-1:0]),
      .land_i          (carry_land),
      .land_slot_i     (carry_land_slot),
      .rvalid_i        (rvalid_i),
      .rid_i           (rid_i),
      .rdata_i         (rdata_i),
      .rresp_i         (rresp_i),
      .rlast_i         (rlast_i),
      .r_last_beat_o   (r_last_beat),
      .r_final_o       (r_final),
      .lb_we_o         (lb_we_o),
      .lb_waddr_o      (lb_waddr_o),
      .lb_wdata_o      (lb_wdata_o),
      .slot_desc_o     (desc),
      .slot_recv_o     (slot_recv_o),
      .slot_cpl_done_o (slot_cpl_done_o),
      .slot_dep_o      (dep),
      .slot_done_i     (slot_done_i),
      .slot_done_slot_i(slot_done_slot_i),
      .tmo_req_o       (tmo_req_o),
      .tmo_ack_i       (tmo_ack_i),
      .tmo_cpl_o       (tmo_cpl),
      .tmo_tag_o       (tmo_tag),
      .aux_ack_i       (aux_ack_i)
  );

  // ---------------------------------------------------------------------------
  // Carried boundary beats: the last bus beat of a unit-stride load that ends
  // inside it, kept for a later load that starts in it at or after that end
  // ---------------------------------------------------------------------------
  logic [ogv_pkg::AXI_ADDR_W-1:0] src_end;
  logic                           src_part;  // the load ends inside its last beat

  assign src_end  = desc[arq_slot].addr + ogv_pkg::AXI_ADDR_W'(desc[arq_slot].len);
  assign src_part = (src_end[OFF_W-1:0] != '0);

  ogv_lsu_ld_carry #(
      .CFG(CFG)
  ) u_carry (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .create_i     (ar_src && src_part),
      .create_ba_i  (src_end[ogv_pkg::AXI_ADDR_W-1:OFF_W]),
      .create_end_i (src_end),
      .create_slot_i(arq_slot),
      .r_final_i    (r_final),
      .r_slot_i     (rid_i[SIW-1:0]),
      .r_wdata_i    (lb_wdata_o),
      .st_live_i    (st_live_i),
      .st_lo_i      (st_lo_i),
      .st_hi_i      (st_hi_i),
      .look_ba_i    (carry_ba),
      .look_addr_i  (desc[arq_slot].addr),
      .hit_o        (carry_hit),
      .claim_i      (ar_carry),
      .claim_entry_i(lres_q[LAW-1:0]),
      .claim_slot_i (arq_slot),
      .land_o       (carry_land),
      .land_slot_o  (carry_land_slot),
      .lb_rd_i      (lb_rd_i),
      .lb_raddr_i   (lrd_q[LAW-1:0]),
      .ovr_o        (lb_ovr_o),
      .ovr_data_o   (lb_ovr_data_o)
  );

  // ---------------------------------------------------------------------------
  // Auxiliary completion: a timeout completion first, else the queue head's
  // immediate completion (zero length, unsupported)
  // ---------------------------------------------------------------------------
  always_comb begin
    aux_cpl_o = '0;
    if (tmo_cpl) begin
      aux_cpl_o.tag    = tmo_tag;
      aux_cpl_o.mcheck = 1'b1;
      aux_cpl_o.cause  = ogv_pkg::CAUSE_AXI_TIMEOUT;
    end else begin
      aux_cpl_o.tag = lq_head.tag;
      if (head_unsup) begin
        aux_cpl_o.trap  = 1'b1;
        aux_cpl_o.cause = ogv_pkg::CAUSE_ILLEGAL;
      end
    end
  end

  assign aux_valid_o   = !flush_i && (tmo_cpl || (!lq_empty && head_imm));
  assign lq_pop        = alloc || (aux_ack_i && !tmo_cpl);

  assign slot_desc_o   = desc;
  assign slot_flt_o    = sc_flt;
  assign slot_fpos_o   = sc_ok;
  assign slot_fcause_o = sc_cause;
  assign slot_felem_o  = sc_elem;


  // Busy term of the load data path's clock gate (registered): a load in the
  // queue, a slot busy or held by the scan, a write-queue entry or an
  // auxiliary completion pending.
  logic busy_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) busy_q <= 1'b1;
    else busy_q <= !lq_empty || (|slot_busy) || (|sc_hold) || !wrq_empty || aux_valid_o;
  end

  assign busy_o = busy_q;

endmodule
