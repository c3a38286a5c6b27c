// ogv_lsu_st_ctl: store control of the load-store unit.
// Function : store table (2 x uq_depth entries in program order, each held
//            until its last B response), commit tracking (a committed store is
//            released to AXI), flush of uncommitted stores, access-fault scan
//            (ogv_lsu_scan: misaligned element, MPU write permission),
//            store-data reader (one register beat per cycle, from the VRF once
//            the scoreboard says it is written, or from a result bus that
//            carries it before, ogv_lsu_st_fwd), index reader of indexed
//            stores (ogv_lsu_idx) on the same registered port request, one
//            registered read event per taken beat, store buffer (stb_depth
//            beats), element-address buffer (ogv_ram_1wnr, circular),
//            completion in program order (OK, TRAP, MCHECK on an uncorrectable
//            data or index word), byte ranges of held stores for load ordering.
// Latency  : a VRF read is requested (from a register) the cycle after the
//            beat is seen written; data enter the buffer, and the read event
//            (registered) comes, the cycle after the grant or the bus take;
//            completion two cycles after the last beat or the scan's end.
// Handshake: uop valid/ready; st_rd req and slot from a register, held until
//            gnt; read events and completions valid-only.
module ogv_lsu_st_ctl #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NST = ogv_lsu_pkg::nst_entries(CFG),
    localparam int unsigned   NTW = $clog2(NST),
    localparam int unsigned   BW  = ogv_pkg::axi_data_w(CFG),
    localparam int unsigned   NS  = ogv_pkg::nslot(CFG),
    localparam int unsigned   NL  = CFG.nlanes,
    localparam int unsigned   SBW = $clog2(CFG.stb_depth),
    localparam int unsigned   EAW = $clog2(ogv_lsu_pkg::ea_depth(CFG)),
    localparam int unsigned   NFB = ogv_lsu_pkg::nfwd_bus(CFG)
) (
    // clock and reset
    input  logic                                                            clk,
    // gated clock of the store and element-address buffers
    input  logic                                                            clk_buf_i,
    input  logic                                                            rst_ni,
    // commit broadcast
    input  logic                                                            flush_i,
    input  logic                                                            commit_valid_i,
    input  ogv_pkg::tag_t                                                   commit_tag_i,
    output logic                                                            wr_idle_o,
    // regions (register block, applied set)
    input  ogv_pkg::mpu_region_t   [CFG.nmpu-1:0]                           mpu_i,
    // store instruction queue input (issue)
    input  logic                                                            uop_valid_i,
    output logic                                                            uop_ready_o,
    input  ogv_pkg::uop_t                                                   uop_i,
    // scoreboard view and read events
    input  logic                   [      NS-1:0][       ogv_pkg::NGEN-1:0] sb_written_i,
    output logic                                                            evt_valid_o,
    output ogv_pkg::slot_t                                                  evt_slot_o,
    output ogv_pkg::gen_t                                                   evt_par_o,
    // store-data read port (shared VRF port)
    output logic                                                            rd_req_o,
    output ogv_pkg::slot_t                                                  rd_slot_o,
    output ogv_pkg::tag_t                                                   rd_tag_o,
    output logic                                                            rd_orphan_o,
    input  logic                                                            rd_gnt_i,
    input  logic                   [      BW-1:0]                           rd_rdata_i,
    input  logic                   [      NL-1:0]                           rd_ue_i,
    // result buses (store-data forwarding, in ogv_lsu_pkg::nfwd_bus order)
    input  logic                   [     NFB-1:0]                           fwd_valid_i,
    input  ogv_pkg::slot_t         [     NFB-1:0]                           fwd_slot_i,
    input  ogv_pkg::gen_t          [     NFB-1:0]                           fwd_gen_i,
    input  logic                   [     NFB-1:0][                  BW-1:0] fwd_data_i,
    // completion report
    output logic                                                            cpl_valid_o,
    output ogv_pkg::cpl_t                                                   cpl_o,
    // store table view (load ordering, AXI side)
    output logic                   [     NST-1:0]                           st_live_o,
    output logic                   [     NST-1:0]                           st_cmt_o,
    output ogv_pkg::tag_t          [     NST-1:0]                           st_tag_o,
    output logic                   [     NST-1:0][ogv_lsu_pkg::XADDR_W-1:0] st_lo_o,
    output logic                   [     NST-1:0][ogv_lsu_pkg::XADDR_W-1:0] st_hi_o,
    output ogv_lsu_pkg::acc_desc_t [     NST-1:0]                           desc_o,
    output logic                   [       NTW:0]                           cm_ptr_o,
    input  logic                   [       NTW:0]                           aw_ptr_i,
    input  logic                   [       NTW:0]                           w_ptr_i,
    input  logic                                                            bdone_i,
    input  logic                   [     NTW-1:0]                           bdone_idx_i,
    // store buffer read port (AXI side)
    input  logic                                                            sb_re_i,
    input  logic                   [     SBW-1:0]                           sb_raddr_i,
    output logic                   [      BW-1:0]                           sb_rdata_o,
    input  logic                   [       SBW:0]                           sb_rptr_i,
    // element-address buffer of indexed stores: read ports (AW, W) and their
    // pointers (AXI side)
    input  logic                   [         1:0]                           ea_re_i,
    input  logic                   [         1:0][                 EAW-1:0] ea_raddr_i,
    output logic                   [         1:0][ ogv_pkg::AXI_ADDR_W-1:0] ea_rdata_o,
    input  logic                   [         1:0][                   EAW:0] ea_rptr_i,
    // clock gating: the store table holds an entry (registered)
    output logic                                                            busy_o
);

  import ogv_lsu_pkg::*;

  localparam int unsigned BB = ogv_pkg::axi_strb_w(CFG);
  localparam int unsigned OFF_W = $clog2(BB);
  localparam int unsigned BPR = ogv_pkg::bpr(CFG);
  localparam logic [SBW:0] STB_CNT = (SBW + 1)'(CFG.stb_depth);

  if ((NST & (NST - 1)) != 0 || NST < 2 || (CFG.stb_depth & (CFG.stb_depth - 1)) != 0) begin : g_chk
    $fatal(1, "ogv_lsu_st_ctl: store-table and store-buffer depths must be powers of two");
  end

  // ---------------------------------------------------------------------------
  // Store table
  // ---------------------------------------------------------------------------
  acc_desc_t [NST-1:0] desc_q;
  logic      [NST-1:0] valid_q;
  logic      [NST-1:0] cmt_q;
  logic      [NST-1:0] bdone_q;  // every B received (or nothing to write)
  logic      [NST-1:0] unsup_q;  // access type not built: completes illegal
  logic      [NST-1:0] ue_q;  // uncorrectable error on its data
  logic      [NST-1:0] dd_q;  // all its data read (or none to read)
  logic      [NST-1:0] sc_flt;  // the scan found an access fault
  logic      [NST-1:0] ix_ue;  // uncorrectable error on an index beat
  logic      [  NTW:0] head_q;
  logic      [  NTW:0] tail_q;
  logic      [  NTW:0] cm_q;  // oldest uncommitted entry
  logic      [  NTW:0] rd_q;  // entry whose data is being read
  logic      [  NTW:0] cm_d;
  logic                full;
  logic                alloc;
  logic                commit_hit;
  logic                head_free;
  logic      [NTW-1:0] head_e;
  logic      [NTW-1:0] tail_e;
  logic      [NTW-1:0] cm_e;
  acc_desc_t           new_desc;

  assign head_e = head_q[NTW-1:0];
  assign tail_e = tail_q[NTW-1:0];
  assign cm_e = cm_q[NTW-1:0];
  assign full = (tail_q[NTW] != head_q[NTW]) && (tail_e == head_e);
  assign alloc = uop_valid_i && !full && !flush_i;
  assign uop_ready_o = !full;

  assign new_desc = acc_desc(uop_i, BCNT_W'(uop_i.src_beats), OFF_W);

  // A store commits in program order: only the oldest uncommitted entry can
  // match. A faulted store never commits (its trap flushes it).
  assign commit_hit = commit_valid_i && (cm_q != tail_q) && (desc_q[cm_e].tag == commit_tag_i) &&
                      !ue_q[cm_e] && !ix_ue[cm_e] && !unsup_q[cm_e] && !sc_flt[cm_e];
  assign cm_d = commit_hit ? cm_q + 1'b1 : cm_q;
  // The head leaves when all its B responses are in and both AXI-side
  // pointers have passed it.
  assign head_free  = valid_q[head_e] && bdone_q[head_e] && (head_q != aw_ptr_i) &&
                      (head_q != w_ptr_i);

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      cm_q   <= '0;
    end else begin
      if (head_free) head_q <= head_q + 1'b1;
      cm_q <= cm_d;
      if (flush_i) tail_q <= cm_d;
      else if (alloc) tail_q <= tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      valid_q <= '0;
      cmt_q   <= '0;
      bdone_q <= '0;
      unsup_q <= '0;
    end else begin
      for (int e = 0; e < NST; e++) begin
        if (alloc && tail_e == NTW'(e)) begin
          valid_q[e] <= 1'b1;
          cmt_q[e]   <= 1'b0;
          bdone_q[e] <= 1'b0;
          unsup_q[e] <= (uop_i.funct > ogv_pkg::CMD_FUNCT_W'(ogv_pkg::LS_INDEXED));
        end else begin
          if (commit_hit && cm_e == NTW'(e)) begin
            cmt_q[e] <= 1'b1;
            if (desc_q[e].nbus == '0) bdone_q[e] <= 1'b1;
          end
          if (bdone_i && bdone_idx_i == NTW'(e)) bdone_q[e] <= 1'b1;
          if (head_free && head_e == NTW'(e)) begin
            valid_q[e] <= 1'b0;
            cmt_q[e]   <= 1'b0;
          end
          if (flush_i && !cmt_q[e] && !(commit_hit && cm_e == NTW'(e))) valid_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) desc_q[tail_e] <= new_desc;
  end

  // ---------------------------------------------------------------------------
  // Access-fault scan, in program order
  // ---------------------------------------------------------------------------
  logic            [  NTW:0]                          sc_q;  // next entry to scan
  logic            [NTW-1:0]                          sc_e;
  logic                                               sc_pop;
  logic            [NST-1:0]                          sc_done;
  logic            [NST-1:0][             BCNT_W-1:0] unused_sc_ok;
  ogv_pkg::cause_e [NST-1:0]                          sc_cause;
  logic            [NST-1:0][ogv_pkg::ELEM_IDX_W-1:0] sc_elem;

  assign sc_e = sc_q[NTW-1:0];

  // ---------------------------------------------------------------------------
  // Index reader of indexed stores (store-table order) and element-address
  // buffer: the scan writes the permitted element addresses in program
  // order; AW and W read them after commit.
  // ---------------------------------------------------------------------------
  localparam int unsigned EA_DEPTH = ogv_lsu_pkg::ea_depth(CFG);
  localparam int unsigned EAW2 = EAW + 2;

  logic                                     ix_valid;
  logic           [ogv_pkg::AXI_ADDR_W-1:0] ix_ea;
  logic                                     ix_pop;
  logic           [                NTW-1:0] ix_cur;
  logic                                     ix_nreq;
  ogv_pkg::slot_t                           ix_nslot;
  ogv_pkg::tag_t                            ix_ntag;
  logic                                     ix_gnt;
  logic                                     ix_evt;  // index beat taken (granted)
  ogv_pkg::slot_t                           ix_evt_slot;
  ogv_pkg::gen_t                            ix_evt_par;
  logic                                     ea_push;
  logic           [ogv_pkg::AXI_ADDR_W-1:0] ea_wdata;
  logic                                     ea_pend;
  logic                                     ea_room;
  logic           [                  EAW:0] ea_wp_q;  // next entry written
  logic           [                  EAW:0] ea_cwp_q;  // end of the committed stores' addresses
  logic           [                  EAW:0] ea_cwp_d;

  // An indexed store of length zero has no element: it is not queued (the
  // reader would wait for a beat that is never read).
  logic                                     ix_push;
  assign ix_push = alloc && new_desc.indexed && (new_desc.nbus != '0);

  ogv_lsu_idx #(
      .CFG (CFG),
      .NENT(NST)
  ) u_idx (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .in_push_i   (ix_push),
      .in_idx_i    (tail_e),
      .clr_i       (alloc),
      .clr_idx_i   (tail_e),
      .cur_idx_o   (ix_cur),
      .cur_desc_i  (desc_q[ix_cur]),
      .sb_written_i(sb_written_i),
      .take_o      (ix_evt),
      .take_slot_o (ix_evt_slot),
      .take_par_o  (ix_evt_par),
      .rd_nreq_o   (ix_nreq),
      .rd_nslot_o  (ix_nslot),
      .rd_ntag_o   (ix_ntag),
      .rd_gnt_i    (ix_gnt),
      .rd_rdata_i  (rd_rdata_i),
      .rd_ue_i     (rd_ue_i),
      .ea_valid_o  (ix_valid),
      .ea_o        (ix_ea),
      .ea_pop_i    (ix_pop),
      .ue_o        (ix_ue)
  );

  // Room for the checked addresses: both AXI-side readers must have passed
  // an entry before it is written again.
  // entries in use as seen by each reader (the pointer difference modulo
  // twice the depth, taken at the pointers' width before it is widened)
  logic [EAW:0] ea_used_aw;
  logic [EAW:0] ea_used_w;

  assign ea_used_aw = ea_wp_q - ea_rptr_i[0];
  assign ea_used_w = ea_wp_q - ea_rptr_i[1];
  assign ea_room = (EAW2'(ea_used_aw) + EAW2'(ea_pend)) < EAW2'(EA_DEPTH) &&
                   (EAW2'(ea_used_w) + EAW2'(ea_pend)) < EAW2'(EA_DEPTH);
  // a committed indexed store has every element address in the buffer
  assign ea_cwp_d = (commit_hit && desc_q[cm_e].indexed) ?
                    ea_cwp_q + (EAW + 1)'(desc_q[cm_e].nbus) : ea_cwp_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      ea_wp_q  <= '0;
      ea_cwp_q <= '0;
    end else begin
      ea_cwp_q <= ea_cwp_d;
      if (flush_i) ea_wp_q <= ea_cwp_d;
      else if (ea_push) ea_wp_q <= ea_wp_q + 1'b1;
    end
  end

  ogv_ram_1wnr #(
      .WIDTH      (ogv_pkg::AXI_ADDR_W),
      .DEPTH      (EA_DEPTH),
      .NREAD      (2),
      .FORCE_MACRO(CFG.force_macro != 0)
  ) u_eabuf (
      .clk    (clk_buf_i),
      .we_i   (ea_push && !flush_i),
      .waddr_i(ea_wp_q[EAW-1:0]),
      .wdata_i(ea_wdata),
      .re_i   (ea_re_i),
      .raddr_i(ea_raddr_i),
      .rdata_o(ea_rdata_o)
  );

  ogv_lsu_scan #(
      .CFG  (CFG),
      .NENT (NST),
      .WRITE(1'b1)
  ) u_scan (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .mpu_i     (mpu_i),
      .in_valid_i(sc_q != tail_q),
      .in_idx_i  (sc_e),
      .in_desc_i (desc_q[sc_e]),
      .in_skip_i (unsup_q[sc_e]),
      .in_pop_o  (sc_pop),
      .ix_valid_i(ix_valid),
      .ix_ea_i   (ix_ea),
      .ix_room_i (ea_room),
      .ix_pop_o  (ix_pop),
      .ea_push_o (ea_push),
      .ea_o      (ea_wdata),
      .ea_pend_o (ea_pend),
      .clr_i     (alloc),
      .clr_idx_i (tail_e),
      .ok_o      (unused_sc_ok),
      .flt_o     (sc_flt),
      .cause_o   (sc_cause),
      .elem_o    (sc_elem),
      .done_o    (sc_done)
  );

  // Entries surviving a flush are committed, so already scanned.
  always_ff @(posedge clk) begin
    if (!rst_ni) sc_q <= '0;
    else if (flush_i) sc_q <= cm_d;
    else if (sc_pop) sc_q <= sc_q + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Store-data reader
  // ---------------------------------------------------------------------------
  logic [NTW-1:0] rd_e;
  logic [NTW-1:0] ne_e;  // the entry after rd_e
  acc_desc_t rdsc;
  logic rd_active;
  logic rd_imm;
  logic [BCNT_W-1:0] rj_q;
  logic [BCNT_W-1:0] rj_nb;
  ogv_pkg::gen_t rd_par;
  logic rd_last;
  logic [SBW:0] res_q;  // store-buffer entries reserved (granted reads)
  logic [SBW:0] wptr_q;  // next store-buffer entry written
  logic [SBW:0] cwptr_q;  // end of the data of committed stores
  logic [SBW:0] cwptr_d;
  logic space;
  logic space_n;  // room for the next beat after a take
  logic rd_take;
  logic imm_cpl;
  logic dv_q;  // store data arrives this cycle
  logic [NTW-1:0] dv_e_q;
  logic dv_last_q;
  logic d_cpl;
  logic ue_now;
  ogv_pkg::slot_t dt_slot;
  ogv_pkg::slot_t nb_slot;
  ogv_pkg::slot_t ne_slot;
  ogv_pkg::gen_t nb_par;
  ogv_pkg::gen_t ne_par;
  logic dt_nreq;
  ogv_pkg::slot_t dt_nslot;
  ogv_pkg::tag_t dt_ntag;  // the store of the offered beat
  logic dt_gnt;
  logic rd_want;  // a beat to take and store-buffer room
  logic rd_wr;  // the beat is written
  logic nb_ok;  // the next beat of the entry is written
  logic ne_ok;  // the first beat of the next entry is written
  logic vrf_take;
  logic fw_take;
  logic fw_hit;
  logic prev_ok;
  logic [BW-1:0] fw_data;
  logic dv_fwd_q;  // the beat arriving came from a bus
  logic [BW-1:0] sb_wdata;
  // Segmented stores: the reader walks the register span block by block,
  // position (field beat rk_q, field rf_q); span beat rf x G + rk. The span
  // beat of this read and the next position are registers, advanced at
  // each take (a non-segmented store walks positions (k, 0): span beat k).
  logic rseg;  // the entry being read is segmented
  logic [2:0] rglog;  // log2 of its field group beats
  logic [BCNT_W-1:0] rk_q;
  logic [ogv_pkg::NF_W-1:0] rf_q;
  logic [BCNT_W-1:0] rsq_q;  // stream beats reserved for the entry
  logic [BCNT_W-1:0] cur_j_q;  // span beat of this read
  logic rdat_q;  // ... a field beat (not a filler)
  logic at0_q;  // this read is the entry's first
  logic [BCNT_W-1:0] nk_q;  // next position, when not at0_q
  logic [ogv_pkg::NF_W-1:0] nf_q;
  logic [BCNT_W-1:0] nj_q;
  logic ndat_q;
  logic [BCNT_W-1:0] nk_e;  // next position
  logic [ogv_pkg::NF_W-1:0] nf_e;
  logic [BCNT_W-1:0] nj_e;
  logic ndat_e;
  logic [ogv_pkg::NF_W-1:0] nfk2;  // last field at nk_e
  logic [BCNT_W-1:0] nk2;  // the position after the next
  logic [ogv_pkg::NF_W-1:0] nf2;
  logic [BCNT_W-1:0] cur_j;  // span beat of this read
  logic [BCNT_W-1:0] nb_j;  // ... of the next read of the entry
  logic rdat;  // a field beat (not a filler)
  logic rres;  // ... that reserves a stream beat
  logic rbend;  // ... the last field of its block
  logic nres;  // the next read of the entry reserves
  logic tkh_q;  // gather half of the next field beat
  logic tkh_n;  // ... after this take
  logic half_ok;  // the field beat has a free half
  logic nhalf_ok;  // ... the next one, after this take
  logic xn_busy;  // the gather holds or receives data
  logic ne_seg;  // the next entry is segmented
  logic ne_go;  // the next entry may be read after this one
  logic [1:0] xn_full;
  logic [1:0] xn_ok;  // a field beat may be taken into the half
  logic xn_fill_h;
  logic xn_busy_o;
  logic xn_we;
  logic [BW-1:0] xn_wdata;
  logic xn_last;
  logic [NTW-1:0] xn_entry;
  logic dv_seg_q;
  logic dv_dat_q;
  logic dv_res_q;
  logic dv_bend_q;
  logic dv_slast_q;
  logic [ogv_pkg::NF_W-1:0] dv_row_q;
  logic [NST-1:0] emd_q;  // a segmented entry's stream beats are all in the buffer

  assign rd_e      = rd_q[NTW-1:0];
  assign ne_e      = rd_e + 1'b1;
  assign rdsc      = desc_q[rd_e];
  assign rd_active = (rd_q != tail_q) && !flush_i;
  assign rd_imm    = unsup_q[rd_e] || (rdsc.rbeats == '0);
  assign rj_nb     = rj_q + 1'b1;
  assign rseg      = (rdsc.nf != '0);
  assign rglog     = 3'(32'(rdsc.lmul) + $clog2(BPR));
  // the next position: after the first, (0, 1) of a segmented store or
  // (1, 0); later, the registered one
  assign nk_e      = at0_q ? BCNT_W'(!rseg) : nk_q;
  assign nf_e      = at0_q ? ogv_pkg::NF_W'(rseg) : nf_q;
  assign nj_e      = at0_q ? (rseg ? BCNT_W'(1) << rglog : BCNT_W'(1)) : nj_q;
  assign ndat_e    = at0_q ? 1'b1 : ndat_q;
  // the position after it, registered at the take
  assign nfk2      = (nk_e < rdsc.fbeats) ? rdsc.nf : rdsc.nf - 1'b1;
  assign nk2       = (nf_e == nfk2) ? nk_e + 1'b1 : nk_e;
  assign nf2       = (nf_e == nfk2) ? '0 : nf_e + 1'b1;
  assign cur_j     = cur_j_q;
  assign nb_j      = nj_e;
  assign rdat      = !rseg || rdat_q;
  assign rres      = rdat && (!rseg || (rsq_q < rdsc.beats));
  assign rbend     = rseg && rdat && (rf_q == rdsc.nf);
  assign nres      = !rseg || (ndat_e && ((rsq_q + BCNT_W'(rres)) < rdsc.beats));
  assign tkh_n     = tkh_q ^ rbend;
  assign half_ok   = !rseg || !rdat || xn_ok[tkh_q];
  assign nhalf_ok  = !rseg || !ndat_e || xn_ok[tkh_n];
  assign xn_busy   = xn_busy_o || (dv_q && dv_seg_q);
  // A store that does not pass the gather starts when it has drained, so the
  // store buffer is written in program order.
  assign ne_seg    = (desc_q[ne_e].nf != '0);
  assign ne_go     = ne_seg ? xn_ok[tkh_n] : (!rseg && !xn_busy);
  assign dt_slot   = ogv_pkg::slot_t'(rdsc.vd) * ogv_pkg::slot_t'(BPR) + ogv_pkg::slot_t'(cur_j);
  assign rd_par    = rdsc.par[cur_j[GBEAT_W-1:0]];
  assign rd_last   = (rj_q == rdsc.rbeats - 1'b1);
  assign space     = (res_q - sb_rptr_i) < STB_CNT;
  assign space_n   = (res_q + (SBW + 1)'(rres) - sb_rptr_i) < STB_CNT;
  assign rd_want   = rd_active && !rd_imm && (space || !rres) && half_ok && (rseg || !xn_busy);
  assign rd_wr     = sb_written_i[dt_slot][rd_par];
  // The VRF read was requested in the cycle before, when the beat was seen
  // written with room (the registered request of ogv_lsu_rd_share); the
  // grant is the take.
  assign vrf_take  = dt_gnt;
  // A beat not yet written is taken from a result bus that carries it. Once
  // written it is read from the VRF, so a registered request on st_rd always
  // names a written beat and no bus take meets it. The take is not a port
  // grant: it waits while the index reader is granted, so one read event per
  // cycle is registered.
  assign fw_take   = rd_want && !rd_wr && prev_ok && fw_hit && !ix_gnt;
  assign rd_take   = vrf_take || fw_take;
  assign d_cpl     = dv_q && dv_last_q;
  assign imm_cpl   = rd_active && rd_imm;

  // With more than two generations per beat, a bus copy of the beat's parity
  // is its generation's only once the generation before it is written (an
  // older writer of that parity is then done).
  if (ogv_pkg::NGEN > 2) begin : g_prev_gen
    assign prev_ok = sb_written_i[dt_slot][ogv_pkg::gen_t'(rd_par-1'b1)];
  end else begin : g_two_gen
    assign prev_ok = 1'b1;
  end

  ogv_lsu_st_fwd #(
      .CFG(CFG)
  ) u_fwd (
      .clk        (clk),
      .bus_valid_i(fwd_valid_i),
      .bus_slot_i (fwd_slot_i),
      .bus_gen_i  (fwd_gen_i),
      .bus_data_i (fwd_data_i),
      .slot_i     (dt_slot),
      .gen_i      (rd_par),
      .hit_o      (fw_hit),
      .data_o     (fw_data)
  );

  // The VRF request of the next cycle, decided one cycle ahead from the
  // reader's state after this cycle's take: the next beat of the entry, the
  // first beat of the next entry (one allocated before this cycle), or the
  // same beat. A written flag seen now still holds in the next cycle (its
  // generation's number is reused only after this read's event), and the
  // store-buffer room only grows while no beat is taken.
  assign nb_slot = ogv_pkg::slot_t'(rdsc.vd) * ogv_pkg::slot_t'(BPR) + ogv_pkg::slot_t'(nb_j);
  assign nb_par = rdsc.par[nb_j[GBEAT_W-1:0]];
  assign nb_ok = sb_written_i[nb_slot][nb_par];
  assign ne_slot = ogv_pkg::slot_t'(desc_q[ne_e].vd) * ogv_pkg::slot_t'(BPR);
  assign ne_par = desc_q[ne_e].par[0];
  assign ne_ok   = (rd_q + 1'b1 != tail_q) && !unsup_q[ne_e] && (desc_q[ne_e].rbeats != '0) &&
                   sb_written_i[ne_slot][ne_par];

  always_comb begin
    dt_nreq  = 1'b0;
    dt_nslot = dt_slot;
    dt_ntag  = rdsc.tag;
    if (rd_take) begin
      dt_nreq  = rd_last ? (space_n && ne_ok && ne_go) : ((space_n || !nres) && nhalf_ok && nb_ok);
      dt_nslot = rd_last ? ne_slot : nb_slot;
      dt_ntag  = rd_last ? desc_q[ne_e].tag : rdsc.tag;
    end else if (imm_cpl) begin
      dt_nreq  = space && ne_ok && (ne_seg ? xn_ok[tkh_q] : !xn_busy);
      dt_nslot = ne_slot;
      dt_ntag  = desc_q[ne_e].tag;
    end else begin
      dt_nreq = rd_want && rd_wr;
    end
    if (flush_i) dt_nreq = 1'b0;
  end

  // Read events, registered: one per cycle, the beat taken in the cycle before
  // (a data beat from the VRF or a bus, or an index beat). A flush cycle
  // takes nothing; an event of the cycle before it reaches the scoreboard in
  // the flush cycle, which clears the counts.
  logic           evt_q;
  ogv_pkg::slot_t evt_slot_q;
  ogv_pkg::gen_t  evt_par_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) evt_q <= 1'b0;
    else evt_q <= (rd_take || ix_evt) && !flush_i;
  end

  always_ff @(posedge clk) begin
    if (rd_take || ix_evt) begin
      evt_slot_q <= ix_evt ? ix_evt_slot : dt_slot;
      evt_par_q  <= ix_evt ? ix_evt_par : rd_par;
    end
  end

  assign evt_valid_o = evt_q;
  assign evt_slot_o  = evt_slot_q;
  assign evt_par_o   = evt_par_q;

  // The shared port: the port request is a register of ogv_lsu_rd_share,
  // loaded from the data reader's or the index reader's offer (they alternate
  // when both offer).
  ogv_lsu_rd_share u_rd_share (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .c0_nreq_i  (dt_nreq),
      .c0_nslot_i (dt_nslot),
      .c0_ntag_i  (dt_ntag),
      .c0_gnt_o   (dt_gnt),
      .c1_nreq_i  (ix_nreq),
      .c1_nslot_i (ix_nslot),
      .c1_ntag_i  (ix_ntag),
      .c1_gnt_o   (ix_gnt),
      .rd_req_o   (rd_req_o),
      .rd_slot_o  (rd_slot_o),
      .rd_tag_o   (rd_tag_o),
      .rd_orphan_o(rd_orphan_o),
      .rd_gnt_i   (rd_gnt_i)
  );

  assign cwptr_d = commit_hit ? cwptr_q + (SBW + 1)'(desc_q[cm_e].beats) : cwptr_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      rd_q    <= '0;
      rj_q    <= '0;
      res_q   <= '0;
      wptr_q  <= '0;
      cwptr_q <= '0;
      dv_q    <= 1'b0;
      rk_q    <= '0;
      rf_q    <= '0;
      rsq_q   <= '0;
      tkh_q   <= 1'b0;
      cur_j_q <= '0;
      rdat_q  <= 1'b1;
      at0_q   <= 1'b1;
    end else begin
      cwptr_q <= cwptr_d;
      if (flush_i) begin
        rd_q    <= cm_d;
        rj_q    <= '0;
        res_q   <= cwptr_d;
        wptr_q  <= cwptr_d;
        dv_q    <= 1'b0;
        rk_q    <= '0;
        rf_q    <= '0;
        rsq_q   <= '0;
        tkh_q   <= 1'b0;
        cur_j_q <= '0;
        rdat_q  <= 1'b1;
        at0_q   <= 1'b1;
      end else begin
        dv_q <= rd_take;
        if (rd_take) begin
          res_q   <= res_q + (SBW + 1)'(rres);
          rj_q    <= rd_last ? '0 : rj_nb;
          rk_q    <= rd_last ? '0 : nk_e;
          rf_q    <= rd_last ? '0 : nf_e;
          cur_j_q <= rd_last ? '0 : nj_e;
          rdat_q  <= rd_last || ndat_e;
          at0_q   <= rd_last;
          rsq_q   <= rd_last ? '0 : rsq_q + BCNT_W'(rres && rseg);
          tkh_q   <= tkh_n;
          if (rd_last) rd_q <= rd_q + 1'b1;
        end else if (imm_cpl) begin
          rd_q <= rd_q + 1'b1;
        end
        if ((dv_q && !dv_seg_q) || xn_we) wptr_q <= wptr_q + 1'b1;
      end
    end
  end

  // The position after the next one (datapath registers; valid while at0_q
  // is low).
  always_ff @(posedge clk) begin
    if (rd_take) begin
      nk_q   <= nk2;
      nf_q   <= nf2;
      nj_q   <= (BCNT_W'(nf2) << rglog) + nk2;
      ndat_q <= nk2 < rdsc.fbeats;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_take) begin
      dv_e_q     <= rd_e;
      dv_last_q  <= rd_last;
      dv_fwd_q   <= fw_take;
      dv_seg_q   <= rseg;
      dv_dat_q   <= rdat;
      dv_res_q   <= rres;
      dv_bend_q  <= rbend;
      dv_slast_q <= rk_q == rdsc.fbeats - 1'b1;
      dv_row_q   <= rf_q;
    end
  end

  // Any uncorrectable lane word of store data read from the VRF makes the
  // store MCHECK; a forwarded beat has no ECC status. The filler beats of a
  // segmented store are read for their read events only (data dropped).
  assign ue_now   = dv_q && !dv_fwd_q && (rd_ue_i != '0) && (!dv_seg_q || dv_dat_q);
  assign sb_wdata = dv_fwd_q ? fw_data : rd_rdata_i;

  // Store gather of segmented stores: field beats in, stream beats out into
  // the store buffer.
  ogv_lsu_st_seg #(
      .CFG(CFG)
  ) u_seg (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .in_valid_i  (dv_q && dv_seg_q && dv_dat_q),
      .in_row_i    (dv_row_q),
      .in_res_i    (dv_res_q),
      .in_blk_end_i(dv_bend_q),
      .in_last_i   (dv_slast_q),
      .in_entry_i  (dv_e_q),
      .in_nf_i     (desc_q[dv_e_q].nf),
      .in_sew_i    (desc_q[dv_e_q].sew),
      .in_data_i   (sb_wdata),
      .fill_half_o (xn_fill_h),
      .half_full_o (xn_full),
      .half_ok_o   (xn_ok),
      .busy_o      (xn_busy_o),
      .sb_we_o     (xn_we),
      .sb_wdata_o  (xn_wdata),
      .sb_last_o   (xn_last),
      .sb_entry_o  (xn_entry)
  );

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      ue_q  <= '0;
      dd_q  <= '0;
      emd_q <= '0;
    end else begin
      for (int e = 0; e < NST; e++) begin
        if (alloc && tail_e == NTW'(e)) begin
          ue_q[e] <= 1'b0;
          dd_q[e] <= 1'b0;
          emd_q[e] <= (new_desc.nf == '0) || (new_desc.rbeats == '0) ||
                      (uop_i.funct > ogv_pkg::CMD_FUNCT_W'(ogv_pkg::LS_INDEXED));
        end else begin
          if (ue_now && dv_e_q == NTW'(e)) ue_q[e] <= 1'b1;
          if (xn_we && xn_last && !flush_i && xn_entry == NTW'(e)) emd_q[e] <= 1'b1;
          if ((d_cpl && !flush_i && dv_e_q == NTW'(e)) || (imm_cpl && rd_e == NTW'(e))) begin
            dd_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  ogv_ram_1wnr #(
      .WIDTH      (BW),
      .DEPTH      (CFG.stb_depth),
      .NREAD      (1),
      .FORCE_MACRO(CFG.force_macro != 0)
  ) u_sbuf (
      .clk    (clk_buf_i),
      .we_i   (((dv_q && !dv_seg_q) || xn_we) && !flush_i),
      .waddr_i(wptr_q[SBW-1:0]),
      .wdata_i(xn_we ? xn_wdata : sb_wdata),
      .re_i   (sb_re_i),
      .raddr_i(sb_raddr_i),
      .rdata_o(sb_rdata_o)
  );

  // ---------------------------------------------------------------------------
  // Completion report (registered), in program order: an entry completes when
  // all its data is in the buffer and its scan is done. A machine check on the
  // data comes before an access fault.
  // ---------------------------------------------------------------------------
  logic          [  NTW:0] cp_q;  // next entry to complete
  logic          [NTW-1:0] cp_e;
  logic                    cp_fire;
  logic                    cpl_valid_q;
  ogv_pkg::cpl_t           cpl_q;
  ogv_pkg::cpl_t           cpl_d;

  assign cp_e    = cp_q[NTW-1:0];
  assign cp_fire = (cp_q != tail_q) && dd_q[cp_e] && emd_q[cp_e] && sc_done[cp_e] && !flush_i;

  always_ff @(posedge clk) begin
    if (!rst_ni) cp_q <= '0;
    else if (flush_i) cp_q <= cm_d;
    else if (cp_fire) cp_q <= cp_q + 1'b1;
  end

  always_comb begin
    cpl_d     = '0;
    cpl_d.tag = desc_q[cp_e].tag;
    if (unsup_q[cp_e]) begin
      cpl_d.trap  = 1'b1;
      cpl_d.cause = ogv_pkg::CAUSE_ILLEGAL;
    end else if (ue_q[cp_e] || ix_ue[cp_e]) begin
      cpl_d.mcheck = 1'b1;
      cpl_d.cause  = ogv_pkg::CAUSE_ECC_UE;
    end else if (sc_flt[cp_e]) begin
      // a segmented store reports the segment of the faulting element
      cpl_d.trap  = 1'b1;
      cpl_d.cause = sc_cause[cp_e];
      cpl_d.elem  = seg_of(sc_elem[cp_e], desc_q[cp_e].nf);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= cp_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (cp_fire) cpl_q <= cpl_d;
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o       = cpl_q;

  // ---------------------------------------------------------------------------
  // Views
  // ---------------------------------------------------------------------------
  // A strided store, and a unit-stride store that wraps at the top of the
  // address space, are treated as covering all of memory.
  always_comb begin
    for (int e = 0; e < NST; e++) begin
      logic [XADDR_W-1:0] end_a;
      logic               whole;
      end_a        = XADDR_W'(desc_q[e].addr) + XADDR_W'(desc_q[e].len);
      whole        = desc_q[e].strided || (end_a[XADDR_W-1] && (end_a[XADDR_W-2:0] != '0));
      st_live_o[e] = valid_q[e] && !bdone_q[e];
      st_tag_o[e]  = desc_q[e].tag;
      st_lo_o[e]   = whole ? '0 : XADDR_W'(desc_q[e].addr);
      st_hi_o[e]   = whole ? '1 : end_a;
    end
  end

  assign st_cmt_o = cmt_q;
  assign desc_o   = desc_q;

  logic unused_xn;
  assign unused_xn = ^{xn_fill_h, xn_full, cur_j, nb_j};
  assign cm_ptr_o  = cm_q;
  assign wr_idle_o = (head_q == cm_q);

  // Busy term of the buffers' clock gate (registered): the store table holds
  // an entry; the buffers are written and read only for a held entry.
  logic busy_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) busy_q <= 1'b1;
    else busy_q <= (head_q != tail_q);
  end

  assign busy_o = busy_q;

endmodule
