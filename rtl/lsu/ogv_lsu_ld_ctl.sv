// ogv_lsu_ld_ctl: load control of the load-store unit.
// Function : load instruction queue (uq_depth), load slots (one AXI read ID
//            each, in program order through three order queues), memory-order
//            check against older stores, access-fault scan (ogv_lsu_scan:
//            misaligned element, MPU permission per element before its burst
//            is requested), address generation and burst split
//            (INCR, full bus width, at most 8 beats, never crossing an
//            8-beat-aligned block and so never 4 KB), read-burst credits,
//            landing-buffer space reserved per burst before AR (one circular
//            buffer shared by all slots, reserved and read in program order),
//            R acceptance (rready = 1) into the landing buffer, drain of
//            flushed loads and the per-slot read timeout.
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
    // index reader (indexed loads): accesses in order, element addresses
    output logic ix_push_o,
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
    input logic slot_done_i,
    input logic [SIW-1:0] slot_done_slot_i,
    // auxiliary completions (zero-length, unsupported, timeout)
    output logic aux_valid_o,
    output ogv_pkg::cpl_t aux_cpl_o,
    input logic aux_ack_i,
    // read timeout report
    output logic tmo_req_o,
    input logic tmo_ack_i
);

  import ogv_lsu_pkg::*;

  localparam int unsigned BB = ogv_pkg::axi_strb_w(CFG);
  localparam int unsigned OFF_W = $clog2(BB);
  localparam int unsigned BA_W = ogv_pkg::AXI_ADDR_W - OFF_W;
  localparam int unsigned OUT_W = $clog2(CFG.nrd_out + 1);  // bursts outstanding per slot
  localparam int unsigned BLK_W = $clog2(ogv_pkg::AXI_MAX_BURST);
  localparam logic [LAW:0] LB_CNT = (LAW + 1)'(CFG.ldb_depth);
  localparam logic [2:0] AXSIZE = 3'(OFF_W);
  // element-address queue between the scan and the AR generator
  localparam int unsigned EAQ_DEPTH = CFG.nrd_out;
  localparam int unsigned EAQ_CNT_W = $clog2(EAQ_DEPTH + 1);

  if ((NLS & (NLS - 1)) != 0 || (CFG.ldb_depth & (CFG.ldb_depth - 1)) != 0 ||
      CFG.ldb_depth < ogv_pkg::AXI_MAX_BURST || SIW > ogv_pkg::AXI_ID_W ||
      (CFG.uq_depth & (CFG.uq_depth - 1)) != 0) begin : g_chk
    $fatal(1, "ogv_lsu_ld_ctl: load slots and landing buffer must be powers of two");
  end

  typedef enum logic [1:0] {
    SL_FREE,    // unused
    SL_ACTIVE,  // holds a load in flight
    SL_DRAIN    // load flushed; waits for its outstanding bursts
  } slot_state_e;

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
  // Slot table state
  // ---------------------------------------------------------------------------
  slot_state_e state_q[NLS];
  acc_desc_t [NLS-1:0] desc_q;
  logic [NLS-1:0][BCNT_W-1:0] recv_q;  // beats landed
  logic [LAW-1:0] lwp_q[NLS];  // landing entry of the slot's next R beat
  logic [LAW:0] lres_q;  // landing entries reserved (circular, program order)
  logic [LAW:0] lrd_q;  // landing entries read by the read stage
  logic [OUT_W-1:0] outst_q[NLS];  // bursts with AR loaded and no RLAST yet
  logic [NST-1:0] dep_q[NLS];  // older overlapping stores
  logic [31:0] tmr_q[NLS];  // cycles without progress
  logic [NLS-1:0] tmo_fired_q;  // timeout seen for this slot's bursts
  logic [NLS-1:0] tmo_rep_q;  // timeout report pending
  logic [NLS-1:0] tmo_cpl_q;  // timeout completion pending
  logic [NLS-1:0] cpl_done_q;  // completion already sent (timeout)

  // ---------------------------------------------------------------------------
  // Descriptor of the queue head and the slot allocation
  // ---------------------------------------------------------------------------
  acc_desc_t head_desc;
  logic [OFF_W-1:0] head_off;
  logic head_imm;  // completes without memory access
  logic head_unsup;
  logic [NST-1:0] head_dep;
  logic [NLS-1:0] slot_free;
  logic [SIW-1:0] free_idx;
  logic any_free;
  logic alloc;

  always_comb begin
    head_desc = '0;
    head_desc.tag = lq_head.tag;
    head_desc.host_tag = lq_head.host_tag;
    head_desc.seq = lq_head.seq;
    head_desc.vd = lq_head.vd;
    head_desc.addr = lq_head.addr[ogv_pkg::AXI_ADDR_W-1:0];
    head_desc.len = acc_len(lq_head.vl, lq_head.sew);
    head_desc.sew = lq_head.sew;
    head_desc.beats = BCNT_W'(lq_head.dst_beats);
    head_desc.par = lq_head.par_vd;
    head_desc.indexed = (lq_head.funct == ogv_pkg::CMD_FUNCT_W'(ogv_pkg::LS_INDEXED));
    head_desc.strided  = (lq_head.funct == ogv_pkg::CMD_FUNCT_W'(ogv_pkg::LS_STRIDED)) ||
                         head_desc.indexed;
    head_desc.vs2 = lq_head.vs2;
    head_desc.par_vs2 = lq_head.par_vs2;
    head_desc.stride = lq_head.stride[ogv_pkg::AXI_ADDR_W-1:0];
    head_off = lq_head.addr[OFF_W-1:0];
    if (head_desc.strided) begin
      head_desc.nbus = BCNT_W'(lq_head.vl);
    end else if (head_desc.len == '0) begin
      head_desc.nbus = '0;
    end else begin
      head_desc.nbus = BCNT_W'(((LEN_W + 1)'(head_off) + (LEN_W + 1)'(head_desc.len) - 1'b1)
                               >> OFF_W) + 1'b1;
    end
  end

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
  logic [NLS-1:0] sc_hold_q;

  always_comb begin
    free_idx = '0;
    any_free = 1'b0;
    for (int s = NLS - 1; s >= 0; s--) begin
      slot_free[s] = (state_q[s] == SL_FREE) && !sc_hold_q[s];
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
  // Access-fault scan, in allocation (program) order, ahead of the bursts
  // ---------------------------------------------------------------------------
  logic                                                               scq_empty;
  logic                                                               scq_pop;
  logic            [                SIW-1:0]                          scq_slot;
  logic                                                               unused_scq_full;
  logic            [      $clog2(NLS+1)-1:0]                          unused_scq_cnt;
  logic            [                NLS-1:0]                          unused_sc_done;
  logic            [                NLS-1:0][             BCNT_W-1:0] sc_ok;
  logic            [                NLS-1:0]                          sc_flt;
  ogv_pkg::cause_e [                NLS-1:0]                          sc_cause;
  logic            [                NLS-1:0][ogv_pkg::ELEM_IDX_W-1:0] sc_elem;

  // scan results of indexed loads for the element-address queue
  logic                                                               eaq_push;
  logic            [ogv_pkg::AXI_ADDR_W-1:0]                          eaq_wdata;
  logic                                                               eaq_pend;
  logic                                                               eaq_room;

  ogv_fifo #(
      .WIDTH(SIW),
      .DEPTH(NLS)
  ) u_scq (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (alloc),
      .wdata_i(free_idx),
      .full_o (unused_scq_full),
      .pop_i  (scq_pop),
      .rdata_o(scq_slot),
      .empty_o(scq_empty),
      .count_o(unused_scq_cnt)
  );

  ogv_lsu_scan #(
      .CFG  (CFG),
      .NENT (NLS),
      .WRITE(1'b0)
  ) u_scan (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .mpu_i     (mpu_i),
      .in_valid_i(!scq_empty),
      .in_idx_i  (scq_slot),
      .in_desc_i (desc_q[scq_slot]),
      .in_skip_i (1'b0),
      .in_pop_o  (scq_pop),
      .ix_valid_i(ix_valid_i),
      .ix_ea_i   (ix_ea_i),
      .ix_room_i (eaq_room),
      .ix_pop_o  (ix_pop_o),
      .ea_push_o (eaq_push),
      .ea_o      (eaq_wdata),
      .ea_pend_o (eaq_pend),
      .clr_i     (alloc),
      .clr_idx_i (free_idx),
      .ok_o      (sc_ok),
      .flt_o     (sc_flt),
      .cause_o   (sc_cause),
      .elem_o    (sc_elem),
      .done_o    (unused_sc_done)
  );

  // scan hold of a slot: from allocation to the cycle after its scan pop (its
  // last step's result stage)
  logic           scq_pop_q;
  logic [SIW-1:0] scq_popped_q;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      scq_pop_q <= 1'b0;
      sc_hold_q <= '0;
    end else begin
      scq_pop_q <= scq_pop;
      for (int s = 0; s < NLS; s++) begin
        if (alloc && free_idx == SIW'(s)) sc_hold_q[s] <= 1'b1;
        else if (scq_pop_q && scq_popped_q == SIW'(s)) sc_hold_q[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scq_pop) scq_popped_q <= scq_slot;
  end

  // Index reader feed: indexed loads in allocation order.
  assign ix_push_o = alloc && head_desc.indexed;
  assign ix_idx_o  = free_idx;
  assign ix_desc_o = desc_q[ix_cur_i];

  // Element-address queue: addresses of the permitted elements of indexed
  // loads, from the scan's result stage to the AR generator (one per burst).
  logic                           eaq_pop;
  logic [ogv_pkg::AXI_ADDR_W-1:0] eaq_head;
  logic                           unused_eaq_empty;
  logic                           unused_eaq_full;
  logic [          EAQ_CNT_W-1:0] eaq_cnt;

  ogv_fifo #(
      .WIDTH(ogv_pkg::AXI_ADDR_W),
      .DEPTH(EAQ_DEPTH)
  ) u_eaq (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (eaq_push && !flush_i),
      .wdata_i(eaq_wdata),
      .full_o (unused_eaq_full),
      .pop_i  (eaq_pop),
      .rdata_o(eaq_head),
      .empty_o(unused_eaq_empty),
      .count_o(eaq_cnt)
  );

  assign eaq_room = ((EAQ_CNT_W + 1)'(eaq_cnt) + (EAQ_CNT_W + 1)'(eaq_pend)) <
                    (EAQ_CNT_W + 1)'(EAQ_DEPTH);

  // ---------------------------------------------------------------------------
  // Address generation and burst split
  // ---------------------------------------------------------------------------
  logic                             ar_first_q;  // next burst is the first of the arq head
  logic [  ogv_pkg::AXI_ADDR_W-1:0] ar_ea_q;  // next address of the arq head
  logic [               BCNT_W-1:0] ar_rem_q;  // bus beats still to request
  logic [                 BA_W-1:0] cur_nba;
  logic [  ogv_pkg::AXI_ADDR_W-1:0] cur_ea;
  logic                             ar_strided;
  logic                             ar_indexed;
  logic [                      2:0] arsize_q;
  logic [               BCNT_W-1:0] cur_rem;
  logic [                  BLK_W:0] blk_room;
  logic [               BCNT_W-1:0] blen_full;
  logic [               BCNT_W-1:0] blen;
  logic [               BCNT_W-1:0] ar_pos_q;  // steps requested of the arq head
  logic [               BCNT_W-1:0] cur_pos;
  logic [               BCNT_W-1:0] sc_room;
  logic                             perm_ok;
  logic                             ar_stop;
  logic                             cred_avail;
  logic                             ar_slot_ok;
  logic [                    LAW:0] lb_room;
  logic                             ar_load;
  logic                             arvalid_q;
  logic [    ogv_pkg::AXI_ID_W-1:0] arid_q;
  logic [  ogv_pkg::AXI_ADDR_W-1:0] araddr_q;
  logic [                      7:0] arlen_q;
  logic                             r_last_beat;
  logic [$clog2(CFG.nrd_out+1)-1:0] unused_rd_cred_cnt;
  logic [                  SIW-1:0] rslot;

  // Unit stride: the next burst starts at the next bus beat. Strided: one
  // single-beat burst per element, at the element's bus beat. Indexed: one
  // single-beat burst of the element's size at each checked element address
  // (the scan pushed one per permitted element, ahead of sc_ok).
  assign ar_indexed = desc_q[arq_slot].indexed;
  assign cur_ea = ar_indexed ? eaq_head : ar_first_q ? desc_q[arq_slot].addr : ar_ea_q;
  assign cur_nba = cur_ea[ogv_pkg::AXI_ADDR_W-1:OFF_W];
  assign ar_strided = desc_q[arq_slot].strided;
  assign cur_rem = ar_first_q ? desc_q[arq_slot].nbus : ar_rem_q;
  assign blk_room = (BLK_W + 1)'(ogv_pkg::AXI_MAX_BURST) - (BLK_W + 1)'(cur_nba[BLK_W-1:0]);
  assign blen_full = ar_strided ? BCNT_W'(1) :
                     (BCNT_W'(blk_room) < cur_rem) ? BCNT_W'(blk_room) : cur_rem;

  // Access-fault check point: a burst is requested only when the scan found
  // every step of it permitted. When the scan found a fault, the bursts stop
  // before the faulting step (the last one is shortened) and the load leaves
  // the AR stage; no byte of the faulting step is ever read.
  assign cur_pos = ar_first_q ? '0 : ar_pos_q;
  assign sc_room = sc_ok[arq_slot] - cur_pos;
  assign perm_ok = (sc_room >= blen_full) || (sc_flt[arq_slot] && sc_room != '0);
  assign blen = (sc_room < blen_full) ? sc_room : blen_full;
  assign ar_stop = !arq_empty && sc_flt[arq_slot] && (sc_room == '0) && !flush_i;

  // Landing space: bursts reserve consecutive entries of the shared buffer
  // in AR order, which is program order; the read stage frees them in the
  // same order, so one reservation and one read pointer describe it.
  assign lb_room = LB_CNT - (lres_q - lrd_q);
  assign ar_slot_ok = !arq_empty && ((dep_q[arq_slot] & st_live_i) == '0) &&
                      ((LAW + 1)'(blen) <= lb_room);
  assign ar_load = ar_slot_ok && perm_ok && cred_avail && (!arvalid_q || arready_i) && !flush_i;
  assign arq_pop = (ar_load && (cur_rem == blen)) || ar_stop;
  assign eaq_pop = ar_load && ar_indexed;

  ogv_credit #(
      .MAX (CFG.nrd_out),
      .INIT(CFG.nrd_out)
  ) u_rd_cred (
      .clk    (clk),
      .rst_ni (rst_ni),
      .take_i (ar_load),
      .give_i (r_last_beat),
      .avail_o(cred_avail),
      .count_o(unused_rd_cred_cnt)
  );

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      ar_first_q <= 1'b1;
      ar_rem_q   <= '0;
      ar_ea_q    <= '0;
    end else if (flush_i || ar_stop) begin
      ar_first_q <= 1'b1;
    end else if (ar_load) begin
      ar_first_q <= arq_pop;
      ar_ea_q <= ar_strided ? cur_ea + desc_q[arq_slot].stride : {cur_nba + BA_W'(blen), OFF_W'(0)};
      ar_rem_q <= cur_rem - blen;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) ar_pos_q <= cur_pos + blen;
  end

  // AR output register: loaded when empty or accepted; never dropped once
  // valid (a flush leaves it to complete and its data is drained).
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      arvalid_q <= 1'b0;
    end else if (ar_load) begin
      arvalid_q <= 1'b1;
    end else if (arready_i) begin
      arvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      arid_q   <= ogv_pkg::AXI_ID_W'(arq_slot);
      araddr_q <= ar_indexed ? cur_ea : {cur_nba, OFF_W'(0)};
      arlen_q  <= 8'(blen - 1'b1);
      arsize_q <= ar_indexed ? 3'(esz_log2(desc_q[arq_slot].sew)) : AXSIZE;
    end
  end

  assign arvalid_o = arvalid_q;
  assign arid_o    = arid_q;
  assign araddr_o  = araddr_q;
  assign arlen_o   = arlen_q;
  assign arsize_o  = arsize_q;

  // Element offset in its bus beat per landing entry (indexed loads: the
  // read stage places the element; the offset is not in the R beat).
  logic [OFF_W-1:0] lb_eoff_q[CFG.ldb_depth];

  always_ff @(posedge clk) begin
    if (ar_load) lb_eoff_q[lres_q[LAW-1:0]] <= cur_ea[OFF_W-1:0];
  end

  assign lb_eoff_o   = lb_eoff_q[lrd_q[LAW-1:0]];

  // ---------------------------------------------------------------------------
  // R acceptance into the landing buffer
  // ---------------------------------------------------------------------------
  // IDs above the slot count are never issued; their bits are not decoded.
  assign rslot       = rid_i[SIW-1:0];
  assign r_last_beat = rvalid_i && rlast_i;
  assign lb_we_o     = rvalid_i && (state_q[rslot] == SL_ACTIVE);
  assign lb_waddr_o  = lwp_q[rslot];
  assign lb_wdata_o  = {rresp_i, rdata_i};
  assign lb_raddr_o  = lrd_q[LAW-1:0];

  // Landing-buffer pointers. Every landing entry belongs to a load that has
  // not completed, so a flush frees them all; R beats of drained slots are
  // not written.
  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      lres_q <= '0;
      lrd_q  <= '0;
    end else begin
      if (ar_load) lres_q <= lres_q + (LAW + 1)'(blen);
      if (lb_rd_i) lrd_q <= lrd_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-slot state
  // ---------------------------------------------------------------------------
  logic [  NLS-1:0] ar_for;
  logic [  NLS-1:0] r_for;
  logic [  NLS-1:0] rlast_for;
  logic [  NLS-1:0] done_for;
  logic [  NLS-1:0] alloc_for;
  logic [OUT_W-1:0] outst_d    [NLS];
  logic             tmo_on;
  logic [  SIW-1:0] tmo_sel;
  logic [  SIW-1:0] aux_sel;
  logic             aux_is_tmo;

  assign tmo_on = (axi_timeout_i != '0);

  always_comb begin
    for (int s = 0; s < NLS; s++) begin
      ar_for[s]    = ar_load && (arq_slot == SIW'(s));
      r_for[s]     = rvalid_i && (rslot == SIW'(s));
      rlast_for[s] = r_last_beat && (rslot == SIW'(s));
      done_for[s]  = slot_done_i && (slot_done_slot_i == SIW'(s));
      alloc_for[s] = alloc && (free_idx == SIW'(s));
      outst_d[s]   = outst_q[s] + OUT_W'(ar_for[s]) - OUT_W'(rlast_for[s]);
    end
  end

  for (genvar s = 0; s < NLS; s++) begin : g_slot
    // slot state
    always_ff @(posedge clk) begin
      if (!rst_ni) begin
        state_q[s] <= SL_FREE;
      end else if (flush_i) begin
        if (state_q[s] != SL_FREE) state_q[s] <= (outst_d[s] == '0) ? SL_FREE : SL_DRAIN;
      end else begin
        case (state_q[s])
          SL_FREE:   if (alloc_for[s]) state_q[s] <= SL_ACTIVE;
          SL_ACTIVE: if (done_for[s]) state_q[s] <= SL_FREE;
          SL_DRAIN:  if (outst_d[s] == '0) state_q[s] <= SL_FREE;
          default:   state_q[s] <= SL_FREE;
        endcase
      end
    end

    // counters
    always_ff @(posedge clk) begin
      if (!rst_ni) begin
        recv_q[s]  <= '0;
        outst_q[s] <= '0;
        dep_q[s]   <= '0;
      end else begin
        outst_q[s] <= outst_d[s];
        if (alloc_for[s]) begin
          recv_q[s] <= '0;
          dep_q[s]  <= head_dep;
        end else begin
          if (r_for[s] && state_q[s] == SL_ACTIVE) recv_q[s] <= recv_q[s] + 1'b1;
          dep_q[s] <= dep_q[s] & st_live_i;
        end
      end
    end

    // landing write pointer (datapath): the first burst of the load sets it
    // to the reservation pointer, each landed beat advances it
    always_ff @(posedge clk) begin
      if (ar_for[s] && ar_first_q) lwp_q[s] <= lres_q[LAW-1:0];
      else if (r_for[s] && state_q[s] == SL_ACTIVE) lwp_q[s] <= lwp_q[s] + 1'b1;
    end

    // descriptor (datapath)
    always_ff @(posedge clk) begin
      if (alloc_for[s]) desc_q[s] <= head_desc;
    end

    // Read timeout: cycles since the slot's oldest outstanding burst was
    // loaded into AR or last returned a beat.
    always_ff @(posedge clk) begin
      if (!rst_ni) begin
        tmr_q[s]       <= '0;
        tmo_fired_q[s] <= 1'b0;
        tmo_rep_q[s]   <= 1'b0;
        tmo_cpl_q[s]   <= 1'b0;
        cpl_done_q[s]  <= 1'b0;
      end else begin
        if (outst_q[s] == '0 || r_for[s]) tmr_q[s] <= '0;
        else if (tmr_q[s] != '1) tmr_q[s] <= tmr_q[s] + 1'b1;
        if (alloc_for[s]) tmo_fired_q[s] <= 1'b0;
        else if (tmo_on && outst_q[s] != '0 && tmr_q[s] >= axi_timeout_i) tmo_fired_q[s] <= 1'b1;
        // report: once per slot use, also for a flushed (draining) load
        if (tmo_on && outst_q[s] != '0 && tmr_q[s] >= axi_timeout_i && !tmo_fired_q[s])
          tmo_rep_q[s] <= 1'b1;
        else if (tmo_ack_i && tmo_sel == SIW'(s)) tmo_rep_q[s] <= 1'b0;
        // machine-check completion: only for a load still in flight
        if (flush_i || done_for[s] || alloc_for[s]) tmo_cpl_q[s] <= 1'b0;
        else if (tmo_on && outst_q[s] != '0 && tmr_q[s] >= axi_timeout_i && !tmo_fired_q[s] &&
                 state_q[s] == SL_ACTIVE && !cpl_done_q[s])
          tmo_cpl_q[s] <= 1'b1;
        else if (aux_ack_i && aux_is_tmo && aux_sel == SIW'(s)) tmo_cpl_q[s] <= 1'b0;
        if (alloc_for[s]) cpl_done_q[s] <= 1'b0;
        else if (aux_ack_i && aux_is_tmo && aux_sel == SIW'(s)) cpl_done_q[s] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Timeout report and auxiliary completion selection (lowest slot first)
  // ---------------------------------------------------------------------------
  always_comb begin
    tmo_sel    = '0;
    tmo_req_o  = 1'b0;
    aux_sel    = '0;
    aux_is_tmo = 1'b0;
    for (int s = NLS - 1; s >= 0; s--) begin
      if (tmo_rep_q[s]) begin
        tmo_sel   = SIW'(s);
        tmo_req_o = 1'b1;
      end
      if (tmo_cpl_q[s]) begin
        aux_sel    = SIW'(s);
        aux_is_tmo = 1'b1;
      end
    end
  end

  always_comb begin
    aux_cpl_o = '0;
    if (aux_is_tmo) begin
      aux_cpl_o.tag    = desc_q[aux_sel].tag;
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

  assign aux_valid_o = !flush_i && (aux_is_tmo || (!lq_empty && head_imm));
  assign lq_pop      = alloc || (aux_ack_i && !aux_is_tmo);

  logic unused_rid;
  assign unused_rid      = ^rid_i;

  assign slot_desc_o     = desc_q;
  assign slot_recv_o     = recv_q;
  assign slot_cpl_done_o = cpl_done_q;
  assign slot_flt_o      = sc_flt;
  assign slot_fpos_o     = sc_ok;
  assign slot_fcause_o   = sc_cause;
  assign slot_felem_o    = sc_elem;

endmodule
