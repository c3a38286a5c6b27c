// ogv_lsu_ld_ctl: load control of the load-store unit.
// Function : load instruction queue (uq_depth), load slots (one AXI read ID
//            each, in program order through two order queues), memory-order
//            check against older stores, address generation and burst split
//            (INCR, full bus width, at most 8 beats, never crossing an
//            8-beat-aligned block and so never 4 KB), read-burst credits,
//            landing-buffer space reserved per burst before AR, R acceptance
//            (rready = 1) into the landing buffer, drain of flushed loads and
//            the per-slot read timeout.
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
    // AXI read data channel (always accepted)
    input logic rvalid_i,
    input logic [ogv_pkg::AXI_ID_W-1:0] rid_i,
    input logic [BW-1:0] rdata_i,
    input logic [1:0] rresp_i,
    input logic rlast_i,
    // landing-buffer write port
    output logic lb_we_o,
    output logic [LAW-1:0] lb_waddr_o,
    output logic [LBW-1:0] lb_wdata_o,
    // slot table view (ogv_lsu_ld_data)
    output ogv_lsu_pkg::acc_desc_t [NLS-1:0] slot_desc_o,
    output logic [NLS-1:0][ogv_lsu_pkg::BCNT_W-1:0] slot_recv_o,
    output logic [NLS-1:0] slot_cpl_done_o,
    output logic wrq_valid_o,
    output logic [SIW-1:0] wrq_slot_o,
    input logic wrq_pop_i,
    input logic lb_rd_i,
    input logic [SIW-1:0] lb_rd_slot_i,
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
  localparam int unsigned LR = CFG.ldb_depth / NLS;
  localparam int unsigned LR_W = $clog2(LR);
  localparam int unsigned LBC_W = $clog2(LR + 1);
  localparam int unsigned OUT_W = LBC_W;  // bursts of one slot: at most its region
  localparam int unsigned BLK_W = $clog2(ogv_pkg::AXI_MAX_BURST);
  localparam logic [LBC_W-1:0] LR_CNT = LBC_W'(LR);

  if ((NLS & (NLS - 1)) != 0 || (CFG.ldb_depth % NLS) != 0 || (LR & (LR - 1)) != 0 ||
      LR < ogv_pkg::AXI_MAX_BURST || SIW > ogv_pkg::AXI_ID_W ||
      (CFG.uq_depth & (CFG.uq_depth - 1)) != 0) begin : g_chk
    $fatal(1, "ogv_lsu_ld_ctl: load slots and landing-buffer regions must be powers of two");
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
  logic [LBC_W-1:0] used_q[NLS];  // landing entries reserved, not yet read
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
  logic head_mis;
  logic [NST-1:0] head_dep;
  logic [NLS-1:0] slot_free;
  logic [SIW-1:0] free_idx;
  logic any_free;
  logic alloc;

  always_comb begin
    head_desc          = '0;
    head_desc.tag      = lq_head.tag;
    head_desc.host_tag = lq_head.host_tag;
    head_desc.seq      = lq_head.seq;
    head_desc.vd       = lq_head.vd;
    head_desc.addr     = lq_head.addr[ogv_pkg::AXI_ADDR_W-1:0];
    head_desc.len      = acc_len(lq_head.vl, lq_head.sew);
    head_desc.sew      = lq_head.sew;
    head_desc.beats    = BCNT_W'(lq_head.dst_beats);
    head_desc.par      = lq_head.par_vd;
    head_desc.strided  = (lq_head.funct == ogv_pkg::CMD_FUNCT_W'(ogv_pkg::LS_STRIDED));
    head_desc.stride   = lq_head.stride[ogv_pkg::AXI_ADDR_W-1:0];
    head_off           = lq_head.addr[OFF_W-1:0];
    if (head_desc.strided) begin
      head_desc.nbus = BCNT_W'(lq_head.vl);
    end else if (head_desc.len == '0) begin
      head_desc.nbus = '0;
    end else begin
      head_desc.nbus = BCNT_W'(((LEN_W + 1)'(head_off) + (LEN_W + 1)'(head_desc.len) - 1'b1)
                               >> OFF_W) + 1'b1;
    end
  end

  // Indexed accesses are not built: they complete as illegal. A strided
  // access with a misaligned element completes as a precise trap before any
  // burst.
  assign head_unsup = (lq_head.funct != ogv_pkg::CMD_FUNCT_W'(ogv_pkg::LS_UNIT)) &&
                      !head_desc.strided;
  assign head_mis = head_desc.strided && (head_desc.len != '0) && misaligned(
      head_desc.addr, head_desc.stride, lq_head.vl, lq_head.sew
  );
  assign head_imm = head_unsup || head_mis || (head_desc.len == '0);

  // Older stores the load waits for: a unit-stride load waits for those whose
  // byte range overlaps [base, base + len); a strided load, whose elements
  // are not in that range, waits for every older store (a strided store
  // reports the whole address space as its range). Committed stores are
  // always older; uncommitted ones are compared by tag. Stores entering the
  // table later are younger (issue is in order), so the mask is final here.
  always_comb begin
    for (int e = 0; e < NST; e++) begin
      logic [XADDR_W-1:0] lo;
      logic [XADDR_W-1:0] hi;
      logic               older;
      logic               overlap;
      lo          = XADDR_W'(head_desc.addr);
      hi          = XADDR_W'(head_desc.addr) + XADDR_W'(head_desc.len);
      older       = st_cmt_i[e] || ogv_pkg::tag_older(st_tag_i[e], head_desc.tag);
      overlap     = (lo < st_hi_i[e]) && (st_lo_i[e] < hi);
      head_dep[e] = st_live_i[e] && older && (head_desc.strided || overlap);
    end
  end

  always_comb begin
    free_idx = '0;
    any_free = 1'b0;
    for (int s = NLS - 1; s >= 0; s--) begin
      slot_free[s] = (state_q[s] == SL_FREE);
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
  // Address generation and burst split
  // ---------------------------------------------------------------------------
  logic                             ar_first_q;  // next burst is the first of the arq head
  logic [  ogv_pkg::AXI_ADDR_W-1:0] ar_ea_q;  // next address of the arq head
  logic [               BCNT_W-1:0] ar_rem_q;  // bus beats still to request
  logic [                 BA_W-1:0] cur_nba;
  logic [  ogv_pkg::AXI_ADDR_W-1:0] cur_ea;
  logic                             ar_strided;
  logic [               BCNT_W-1:0] cur_rem;
  logic [                  BLK_W:0] blk_room;
  logic [               BCNT_W-1:0] blen;
  logic                             perm_ok;
  logic                             cred_avail;
  logic                             ar_slot_ok;
  logic                             ar_load;
  logic                             arvalid_q;
  logic [    ogv_pkg::AXI_ID_W-1:0] arid_q;
  logic [  ogv_pkg::AXI_ADDR_W-1:0] araddr_q;
  logic [                      7:0] arlen_q;
  logic                             r_last_beat;
  logic [$clog2(CFG.nrd_out+1)-1:0] unused_rd_cred_cnt;
  logic [                  SIW-1:0] rslot;

  // Unit stride: the next burst starts at the next bus beat. Strided: one
  // single-beat burst per element, at the element's bus beat.
  assign cur_ea = ar_first_q ? desc_q[arq_slot].addr : ar_ea_q;
  assign cur_nba = cur_ea[ogv_pkg::AXI_ADDR_W-1:OFF_W];
  assign ar_strided = desc_q[arq_slot].strided;
  assign cur_rem = ar_first_q ? desc_q[arq_slot].nbus : ar_rem_q;
  assign blk_room = (BLK_W + 1)'(ogv_pkg::AXI_MAX_BURST) - (BLK_W + 1)'(cur_nba[BLK_W-1:0]);
  assign blen = ar_strided ? BCNT_W'(1) :
                (BCNT_W'(blk_room) < cur_rem) ? BCNT_W'(blk_room) : cur_rem;

  // Memory-protection check point: every element of the burst is checked
  // here before AR is loaded. Regions are not checked yet: all accesses pass.
  assign perm_ok = 1'b1;

  assign ar_slot_ok = !arq_empty && ((dep_q[arq_slot] & st_live_i) == '0) &&
                      ((LBC_W + 1)'(used_q[arq_slot]) + (LBC_W + 1)'(blen) <=
                       (LBC_W + 1)'(LR_CNT));
  assign ar_load = ar_slot_ok && perm_ok && cred_avail && (!arvalid_q || arready_i) && !flush_i;
  assign arq_pop = ar_load && (cur_rem == blen);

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
    end else if (flush_i) begin
      ar_first_q <= 1'b1;
    end else if (ar_load) begin
      ar_first_q <= arq_pop;
      ar_ea_q <= ar_strided ? cur_ea + desc_q[arq_slot].stride : {cur_nba + BA_W'(blen), OFF_W'(0)};
      ar_rem_q <= cur_rem - blen;
    end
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
      araddr_q <= {cur_nba, OFF_W'(0)};
      arlen_q  <= 8'(blen - 1'b1);
    end
  end

  assign arvalid_o   = arvalid_q;
  assign arid_o      = arid_q;
  assign araddr_o    = araddr_q;
  assign arlen_o     = arlen_q;

  // ---------------------------------------------------------------------------
  // R acceptance into the landing buffer
  // ---------------------------------------------------------------------------
  // IDs above the slot count are never issued; their bits are not decoded.
  assign rslot       = rid_i[SIW-1:0];
  assign r_last_beat = rvalid_i && rlast_i;
  assign lb_we_o     = rvalid_i && (state_q[rslot] == SL_ACTIVE);
  assign lb_waddr_o  = {rslot, recv_q[rslot][LR_W-1:0]};
  assign lb_wdata_o  = {rresp_i, rdata_i};

  // ---------------------------------------------------------------------------
  // Per-slot state
  // ---------------------------------------------------------------------------
  logic [  NLS-1:0] ar_for;
  logic [  NLS-1:0] r_for;
  logic [  NLS-1:0] rlast_for;
  logic [  NLS-1:0] rd_for;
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
      rd_for[s]    = lb_rd_i && (lb_rd_slot_i == SIW'(s));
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
        used_q[s]  <= '0;
        outst_q[s] <= '0;
        dep_q[s]   <= '0;
      end else begin
        outst_q[s] <= outst_d[s];
        if (alloc_for[s]) begin
          recv_q[s] <= '0;
          used_q[s] <= '0;
          dep_q[s]  <= head_dep;
        end else begin
          if (r_for[s] && state_q[s] == SL_ACTIVE) recv_q[s] <= recv_q[s] + 1'b1;
          used_q[s] <= used_q[s] + (ar_for[s] ? LBC_W'(blen) : '0) - LBC_W'(rd_for[s]);
          dep_q[s]  <= dep_q[s] & st_live_i;
        end
      end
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
      end else if (head_mis) begin
        aux_cpl_o.trap = 1'b1;
        aux_cpl_o.cause = ogv_pkg::CAUSE_MISALIGNED;
        aux_cpl_o.elem = (head_desc.addr[2:0] & 3'((4'd1 << esz_log2(head_desc.sew)) - 4'd1)) !=
            '0 ? '0 : ogv_pkg::ELEM_IDX_W'(1);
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

endmodule
