// ogv_lsu_st_axi: store AXI side of the load-store unit.
// Function : for committed stores in program order: burst split (INCR, full
//            bus width, at most 8 beats, never crossing an 8-beat-aligned
//            block and so never 4 KB; indexed: one element-sized burst per
//            element at its address from the element-address buffer),
//            write-burst credits (nwr_out), AW output register with the
//            store-table entry as AWID, write order (a store's first burst
//            waits while an overlapping older store has a B outstanding),
//            W stream realigned from the store buffer (bus beat k from
//            register beats k-1 and k) with exact WSTRB and WLAST, B
//            acceptance (bready = 1) in any order across IDs with bursts
//            outstanding counted per entry, one bus-error report per store,
//            and the write timeout.
// Latency  : AW is valid the cycle after the store commits; W beats follow
//            two cycles after their store-buffer read, one per cycle; the W
//            beats of a burst are offered from the first cycle its AW is
//            valid, without waiting for AWREADY or for the AW handshake.
// Handshake: AW and W valid held with a stable payload until ready; buserr
//            held until ready; timeout report held until acknowledged.
module ogv_lsu_st_axi #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NST = ogv_lsu_pkg::nst_entries(CFG),
    localparam int unsigned   NTW = $clog2(NST),
    localparam int unsigned   BW  = ogv_pkg::axi_data_w(CFG),
    localparam int unsigned   SW  = ogv_pkg::axi_strb_w(CFG),
    localparam int unsigned   SBW = $clog2(CFG.stb_depth),
    localparam int unsigned   EAW = $clog2(ogv_lsu_pkg::ea_depth(CFG))
) (
    // clock and reset
    input logic clk,
    input logic rst_ni,
    // store table (ogv_lsu_st_ctl)
    input ogv_lsu_pkg::acc_desc_t [NST-1:0] desc_i,
    input logic [NST-1:0][ogv_lsu_pkg::XADDR_W-1:0] st_lo_i,
    input logic [NST-1:0][ogv_lsu_pkg::XADDR_W-1:0] st_hi_i,
    input logic [NTW:0] cm_ptr_i,
    output logic [NTW:0] aw_ptr_o,
    output logic [NTW:0] w_ptr_o,
    output logic bdone_o,
    output logic [NTW-1:0] bdone_idx_o,
    // store buffer read port
    output logic sb_re_o,
    output logic [SBW-1:0] sb_raddr_o,
    input logic [BW-1:0] sb_rdata_i,
    output logic [SBW:0] sb_rptr_o,
    // element-address buffer of indexed stores (port 0: AW, port 1: W)
    output logic [1:0] ea_re_o,
    output logic [1:0][EAW-1:0] ea_raddr_o,
    input logic [1:0][ogv_pkg::AXI_ADDR_W-1:0] ea_rdata_i,
    output logic [1:0][EAW:0] ea_rptr_o,
    // AXI write address channel
    output logic awvalid_o,
    input logic awready_i,
    output logic [ogv_pkg::AXI_ID_W-1:0] awid_o,
    output logic [ogv_pkg::AXI_ADDR_W-1:0] awaddr_o,
    output logic [7:0] awlen_o,
    output logic [2:0] awsize_o,
    // AXI write data channel
    output logic wvalid_o,
    input logic wready_i,
    output logic [BW-1:0] wdata_o,
    output logic [SW-1:0] wstrb_o,
    output logic wlast_o,
    // AXI write response channel (always accepted)
    input logic bvalid_i,
    input logic [ogv_pkg::AXI_ID_W-1:0] bid_i,
    input logic [1:0] bresp_i,
    // bus-error report (commit)
    output logic berr_valid_o,
    input logic berr_ready_i,
    output ogv_pkg::buserr_t berr_o,
    // write timeout
    input logic [31:0] axi_timeout_i,
    output logic tmo_req_o,
    input logic tmo_ack_i
);

  import ogv_lsu_pkg::*;

  localparam int unsigned BB = SW;
  localparam int unsigned OFF_W = $clog2(BB);
  localparam int unsigned BA_W = ogv_pkg::AXI_ADDR_W - OFF_W;
  localparam int unsigned BLK_W = $clog2(ogv_pkg::AXI_MAX_BURST);
  localparam int unsigned NWR = CFG.nwr_out;
  localparam int unsigned WF_DEPTH = 4;
  localparam int unsigned WF_CNT_W = $clog2(WF_DEPTH + 1);
  localparam int unsigned AHEAD_W = $clog2(NWR + 2);
  localparam int unsigned BCNT_W_E = $clog2(NWR + 1);  // bursts outstanding per entry

  if (NTW > ogv_pkg::AXI_ID_W || NST < 2) begin : g_chk
    $fatal(1, "ogv_lsu_st_axi: the store-table index must fit AWID");
  end

  // ---------------------------------------------------------------------------
  // AW: burst split of the oldest committed store not yet requested
  // ---------------------------------------------------------------------------
  logic [NTW:0] aw_ptr_q;
  logic [NTW-1:0] aw_e;
  acc_desc_t ad;
  logic aw_has;
  logic aw_first_q;
  logic [ogv_pkg::AXI_ADDR_W-1:0] aw_ea_q;  // next address of the entry
  logic [ogv_pkg::AXI_ADDR_W-1:0] cur_ea;
  logic aw_str;
  logic [BCNT_W-1:0] aw_rem_q;
  logic [BA_W-1:0] cur_nba;
  logic [BCNT_W-1:0] cur_rem;
  logic [BLK_W:0] blk_room;
  logic [BCNT_W-1:0] blen;
  logic aw_load;
  logic aw_skip;
  logic aw_done;
  logic cred_avail;
  logic [$clog2(NWR+1)-1:0] wr_cred_cnt;
  logic awvalid_q;
  logic [ogv_pkg::AXI_ID_W-1:0] awid_q;
  logic [ogv_pkg::AXI_ADDR_W-1:0] awaddr_q;
  logic [7:0] awlen_q;
  logic berr_empty;
  logic wr_none;  // no write burst outstanding
  logic wr_order_ok;
  logic [NTW-1:0] b_e;  // store-table entry of the B response
  logic [BCNT_W_E-1:0] bcnt_q[NST];  // bursts loaded, B not yet seen
  logic [NST-1:0] blast_q;  // the entry's last burst is loaded
  logic [NST-1:0] berr_seen_q;

  assign aw_e   = aw_ptr_q[NTW-1:0];
  assign ad     = desc_i[aw_e];
  assign aw_has = (aw_ptr_q != cm_ptr_i);
  // Unit stride: the next burst starts at the next bus beat. Strided: one
  // single-beat burst per element, at the element's bus beat. Indexed: one
  // single-beat burst of the element's size at each element address, read
  // from the element-address buffer (port 0 is read every cycle at the
  // pointer's next value, so its data is the entry at the pointer).
  logic [                  EAW:0] ea_awp_q;
  logic [                  EAW:0] ea_awp_d;
  logic                           aw_ix;
  logic [      ogv_pkg::NF_W-1:0] aw_f;
  logic [      ogv_pkg::NF_W-1:0] aw_f_q;
  logic [      ogv_pkg::NF_W-1:0] w_f;
  logic [      ogv_pkg::NF_W-1:0] w_f_q;
  logic [ogv_pkg::AXI_ADDR_W-1:0] w_stp;
  logic [              OFF_W-1:0] w_stp_off;
  logic [                    2:0] awsize_q;

  assign aw_ix = ad.indexed;
  assign cur_ea = aw_ix ? ea_rdata_i[0] : aw_first_q ? ad.addr : aw_ea_q;
  assign aw_f = aw_first_q ? '0 : aw_f_q;  // field (strided segmented)
  assign cur_nba = cur_ea[ogv_pkg::AXI_ADDR_W-1:OFF_W];
  assign aw_str = ad.strided;
  assign cur_rem = aw_first_q ? ad.nbus : aw_rem_q;
  assign blk_room = (BLK_W + 1)'(ogv_pkg::AXI_MAX_BURST) - (BLK_W + 1)'(cur_nba[BLK_W-1:0]);
  assign blen = aw_str ? BCNT_W'(1) : (BCNT_W'(blk_room) < cur_rem) ? BCNT_W'(blk_room) : cur_rem;
  assign aw_skip = aw_has && (ad.nbus == '0);
  // Write order across IDs: AXI orders writes only within one ID, so the
  // first burst of a store waits while an older store whose byte range
  // overlaps its own still has a B outstanding (the ranges of the
  // memory-order check: strided, indexed and wrapping stores cover all of
  // memory). Every entry with bursts outstanding is older than the AW entry.
  always_comb begin
    wr_order_ok = 1'b1;
    for (int e = 0; e < NST; e++) begin
      if (bcnt_q[e] != '0 && NTW'(e) != aw_e && (st_lo_i[aw_e] < st_hi_i[e]) &&
          (st_lo_i[e] < st_hi_i[aw_e]))
        wr_order_ok = 1'b0;
    end
  end

  // A pending bus-error report holds new bursts back, so that the report
  // queue (nwr_out deep) can take one report per outstanding burst.
  assign aw_load  = aw_has && (ad.nbus != '0) && cred_avail && berr_empty &&
                    (!awvalid_q || awready_i) && (wr_order_ok || !aw_first_q);
  assign aw_done = aw_skip || (aw_load && (cur_rem == blen));
  assign ea_awp_d = (aw_load && aw_ix) ? ea_awp_q + 1'b1 : ea_awp_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) ea_awp_q <= '0;
    else ea_awp_q <= ea_awp_d;
  end

  ogv_credit #(
      .MAX (NWR),
      .INIT(NWR)
  ) u_wr_cred (
      .clk    (clk),
      .rst_ni (rst_ni),
      .take_i (aw_load),
      .give_i (bvalid_i),
      .avail_o(cred_avail),
      .count_o(wr_cred_cnt)
  );

  assign wr_none = (wr_cred_cnt == ($clog2(NWR + 1))'(NWR));

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      aw_ptr_q   <= '0;
      aw_first_q <= 1'b1;
      aw_ea_q    <= '0;
      aw_rem_q   <= '0;
    end else begin
      if (aw_done) aw_ptr_q <= aw_ptr_q + 1'b1;
      if (aw_skip) begin
        aw_first_q <= 1'b1;
      end else if (aw_load) begin
        aw_first_q <= (cur_rem == blen);
        aw_ea_q    <= aw_str ? cur_ea + str_step(ad, aw_f) : {cur_nba + BA_W'(blen), OFF_W'(0)};
        aw_f_q     <= str_fnext(ad, aw_f);
        aw_rem_q   <= cur_rem - blen;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      awvalid_q <= 1'b0;
    end else if (aw_load) begin
      awvalid_q <= 1'b1;
    end else if (awready_i) begin
      awvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      awid_q   <= ogv_pkg::AXI_ID_W'(aw_e);
      awaddr_q <= aw_ix ? cur_ea : {cur_nba, OFF_W'(0)};
      awlen_q  <= 8'(blen - 1'b1);
      awsize_q <= aw_ix ? 3'(esz_log2(ad.sew)) : 3'(OFF_W);
    end
  end

  assign awvalid_o = awvalid_q;
  assign awid_o    = awid_q;
  assign awaddr_o  = awaddr_q;
  assign awlen_o   = awlen_q;
  assign awsize_o  = awsize_q;
  assign aw_ptr_o  = aw_ptr_q;

  // Bursts outstanding per store-table entry (AWID): counted from the AW
  // load to the B response; the B responses of one ID return in AW order,
  // those of different IDs in any order. An entry's ID is reused only after
  // the store table freed it, which needs all its B responses.
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      for (int e = 0; e < NST; e++) bcnt_q[e] <= '0;
      blast_q <= '0;
    end else begin
      for (int e = 0; e < NST; e++) begin
        bcnt_q[e] <= bcnt_q[e] + BCNT_W_E'(aw_load && aw_e == NTW'(e)) -
                     BCNT_W_E'(bvalid_i && b_e == NTW'(e));
        if (aw_load && aw_e == NTW'(e)) blast_q[e] <= (cur_rem == blen);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // W: read the store buffer, realign, strobe, queue
  // ---------------------------------------------------------------------------
  logic          [       NTW:0] w_ptr_q;
  logic          [     NTW-1:0] w_e;
  acc_desc_t                    wd;
  logic                         w_has;
  logic          [  BCNT_W-1:0] wk_q;
  logic                         w_need;
  logic          [   OFF_W-1:0] w_eoff;
  logic          [   OFF_W-1:0] w_eoff_q;
  logic          [   OFF_W-1:0] w_spos;
  logic                         wd_str_q;
  ogv_pkg::sew_e                wd_sew_q;
  logic          [   OFF_W-1:0] wd_spos_q;
  logic          [      BW-1:0] vsel;
  logic          [      BW-1:0] s_raw;
  logic          [      BW-1:0] s_mask;
  logic          [      BW-1:0] s_data;
  logic          [      SW-1:0] s_strb;
  logic                         w_space;
  logic                         w_step;
  logic                         w_skip;
  logic                         w_last;
  logic          [       SBW:0] rptr_q;
  logic          [WF_CNT_W-1:0] wf_cnt;
  logic                         wd_valid_q;
  logic          [  BCNT_W-1:0] wd_k_q;
  logic          [   OFF_W-1:0] wd_off_q;
  logic          [   LEN_W-1:0] wd_len_q;
  logic                         wd_rd_q;
  logic                         wd_end_q;  // last bus beat of the store
  logic          [   BLK_W-1:0] wd_ba_q;  // low bits of the bus-beat address
  logic          [      BW-1:0] vprev_q;
  logic          [      BW-1:0] vcur;
  logic          [      BW-1:0] rot_data;
  logic          [      SW-1:0] strb;
  logic          [     BW+SW:0] wf_in;
  logic          [     BW+SW:0] wf_out;
  logic                         wf_empty;
  logic                         wf_full;
  logic                         wf_pop;

  assign w_e   = w_ptr_q[NTW-1:0];
  assign wd    = desc_i[w_e];
  assign w_has = (w_ptr_q != cm_ptr_i);
  // Strided: element k is at group byte k * esz; its register beat is read
  // when the element is the first of that beat. Indexed: the element's offset
  // in its bus beat comes from the element-address buffer (port 1, read at
  // the pointer's next value every cycle).
  logic [EAW:0] ea_wp_q;
  logic [EAW:0] ea_wp_d;

  assign w_eoff = wd.indexed ? ea_rdata_i[1][OFF_W-1:0] :
                  (wk_q == '0) ? wd.addr[OFF_W-1:0] : w_eoff_q;
  assign ea_wp_d = (w_step && wd.indexed) ? ea_wp_q + 1'b1 : ea_wp_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) ea_wp_q <= '0;
    else ea_wp_q <= ea_wp_d;
  end

  assign ea_re_o = 2'b11;
  assign ea_raddr_o[0] = ea_awp_d[EAW-1:0];
  assign ea_raddr_o[1] = ea_wp_d[EAW-1:0];
  assign ea_rptr_o[0] = ea_awp_q;
  assign ea_rptr_o[1] = ea_wp_q;
  assign w_spos = OFF_W'(LEN_W'(wk_q) << esz_log2(wd.sew));
  assign w_f = (wk_q == '0) ? '0 : w_f_q;  // field (strided segmented)
  assign w_stp = str_step(wd, w_f);
  assign w_stp_off = w_stp[OFF_W-1:0];
  assign w_need = wd.strided ? (w_spos == '0) : (wk_q < wd.beats);
  assign w_space = ((WF_CNT_W + 1)'(wf_cnt) + (WF_CNT_W + 1)'(wd_valid_q)) <
                   (WF_CNT_W + 1)'(WF_DEPTH);
  assign w_skip = w_has && (wd.nbus == '0);
  assign w_step = w_has && (wd.nbus != '0) && w_space;
  assign w_last = (wk_q == wd.nbus - 1'b1);

  assign sb_re_o = w_step && w_need;
  assign sb_raddr_o = rptr_q[SBW-1:0];
  assign sb_rptr_o = rptr_q;
  assign w_ptr_o = w_ptr_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      w_ptr_q <= '0;
      wk_q    <= '0;
      rptr_q  <= '0;
    end else begin
      if (w_skip || (w_step && w_last)) w_ptr_q <= w_ptr_q + 1'b1;
      if (w_step) wk_q <= w_last ? '0 : wk_q + 1'b1;
      if (sb_re_o) rptr_q <= rptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) wd_valid_q <= 1'b0;
    else wd_valid_q <= w_step;
  end

  always_ff @(posedge clk) begin
    if (w_step) begin
      wd_k_q    <= wk_q;
      wd_off_q  <= wd.strided ? w_eoff : wd.addr[OFF_W-1:0];
      wd_str_q  <= wd.strided;
      wd_sew_q  <= wd.sew;
      wd_spos_q <= w_spos;
      w_eoff_q  <= w_eoff + w_stp_off;
      w_f_q     <= str_fnext(wd, w_f);
      wd_len_q  <= wd.len;
      wd_rd_q   <= w_need;
      wd_end_q  <= w_last;
      wd_ba_q   <= wd.addr[OFF_W+:BLK_W] + BLK_W'(wk_q);
    end
  end

  assign vcur = wd_rd_q ? sb_rdata_i : '0;

  always_ff @(posedge clk) begin
    if (wd_valid_q) vprev_q <= wd_str_q ? vsel : vcur;
  end

  // Bus byte b of beat k holds group byte k * BB + b - off.
  ogv_lsu_rot #(
      .NBYTES(BB)
  ) u_rot (
      .lo_i  (vprev_q),
      .hi_i  (vcur),
      .sh_i  (OFF_W'(BB) - wd_off_q),
      .data_o(rot_data)
  );

  always_comb begin
    for (int b = 0; b < SW; b++) begin
      logic [LEN_W:0] pos;
      pos = ((LEN_W + 1)'(wd_k_q) << OFF_W) + (LEN_W + 1)'(b);
      strb[b] = (pos >= (LEN_W + 1)'(wd_off_q)) &&
                (pos < (LEN_W + 1)'(wd_off_q) + (LEN_W + 1)'(wd_len_q));
    end
  end

  // Strided element: bytes [pos, pos + esz) of its register beat, placed at
  // its offset in the bus beat, strobed alone, one beat per burst.
  assign vsel = wd_rd_q ? sb_rdata_i : vprev_q;

  ogv_lsu_rot #(
      .NBYTES(BB)
  ) u_srot (
      .lo_i  (vsel),
      .hi_i  ('0),
      .sh_i  (wd_spos_q),
      .data_o(s_raw)
  );

  assign s_mask = ~(BW'('1) << (8 << esz_log2(wd_sew_q)));
  assign s_data = (s_raw & s_mask) << {wd_off_q, 3'b000};
  assign s_strb = ~(SW'('1) << (1 << esz_log2(wd_sew_q))) << wd_off_q;

  assign wf_in = wd_str_q ? {1'b1, s_strb, s_data} :
                 {(wd_ba_q == '1) || wd_end_q, strb, (wd_off_q == '0) ? vcur : rot_data};

  ogv_fifo #(
      .WIDTH(BW + SW + 1),
      .DEPTH(WF_DEPTH)
  ) u_wf (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (wd_valid_q),
      .wdata_i(wf_in),
      .full_o (wf_full),
      .pop_i  (wf_pop),
      .rdata_o(wf_out),
      .empty_o(wf_empty),
      .count_o(wf_cnt)
  );

  // W order and the AW dependency (AXI4 has no WID, so W beats follow the
  // order of the AW addresses). w_open_q counts the bursts whose AW was
  // loaded into the AW register (presented: AWVALID is high from the next
  // cycle until its handshake) less the WLAST handshakes. The W beats at the
  // queue head belong to the oldest burst without its WLAST, so they are
  // offered once that burst's AW is presented and never wait for AWREADY: a
  // subordinate may wait for the burst's write data before it raises AWREADY
  // (AWREADY only while WVALID is high or once it holds W beats of that
  // burst), or accept every W beat of a burst, WLAST included, before its AW.
  // At most nwr_out bursts hold a write credit from the AW load to their B,
  // which follows their WLAST, so the count stays within nwr_out.
  logic [AHEAD_W-1:0] w_open_q;
  logic               wlast_hs;

  assign wvalid_o = !wf_empty && (w_open_q != '0);
  assign wf_pop   = wvalid_o && wready_i;
  assign wlast_hs = wf_pop && wf_out[BW+SW];
  assign wdata_o  = wf_out[BW-1:0];
  assign wstrb_o  = wf_out[BW+:SW];
  assign wlast_o  = wf_out[BW+SW];

  always_ff @(posedge clk) begin
    if (!rst_ni) w_open_q <= '0;
    else w_open_q <= w_open_q + AHEAD_W'(aw_load) - AHEAD_W'(wlast_hs);
  end

  // ---------------------------------------------------------------------------
  // B: any order across IDs; one bus-error report per store
  // ---------------------------------------------------------------------------
  logic                                 berr_push;
  ogv_pkg::buserr_t                     berr_in;
  logic                                 unused_berr_full;
  logic             [$clog2(NWR+1)-1:0] unused_berr_cnt;
  logic                                 berr_empty_q;

  // IDs above the store-table size are never issued; their bits are not
  // decoded. The B that leaves no burst outstanding after the entry's last
  // burst was loaded acknowledges the store.
  assign b_e         = bid_i[NTW-1:0];
  assign berr_push   = bvalid_i && bresp_i[1] && !berr_seen_q[b_e];
  assign bdone_o     = bvalid_i && blast_q[b_e] && (bcnt_q[b_e] == BCNT_W_E'(1));
  assign bdone_idx_o = b_e;

  always_comb begin
    berr_in = '0;
    berr_in.host_tag = desc_i[b_e].host_tag;
    berr_in.seq = desc_i[b_e].seq;
    berr_in.cause    = (bresp_i == RESP_DECERR) ? ogv_pkg::CAUSE_STORE_DECERR :
                                                  ogv_pkg::CAUSE_STORE_SLVERR;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      berr_seen_q <= '0;
    end else begin
      for (int e = 0; e < NST; e++) begin
        if (aw_load && aw_first_q && aw_e == NTW'(e)) berr_seen_q[e] <= 1'b0;
        else if (berr_push && b_e == NTW'(e)) berr_seen_q[e] <= 1'b1;
      end
    end
  end

  ogv_fifo #(
      .WIDTH($bits(ogv_pkg::buserr_t)),
      .DEPTH(NWR)
  ) u_berr (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (berr_push),
      .wdata_i(berr_in),
      .full_o (unused_berr_full),
      .pop_i  (berr_valid_o && berr_ready_i),
      .rdata_o(berr_o),
      .empty_o(berr_empty_q),
      .count_o(unused_berr_cnt)
  );

  assign berr_empty   = berr_empty_q;
  assign berr_valid_o = !berr_empty_q;

  // ---------------------------------------------------------------------------
  // Write timeout: cycles with write bursts outstanding since the previous B
  // arrived, or since the first AW load when none was outstanding.
  // ---------------------------------------------------------------------------
  logic [31:0] wtmr_q;
  logic        wtmo_fired_q;
  logic        wtmo_req_q;
  logic        wtmo_hit;

  assign wtmo_hit = (axi_timeout_i != '0) && !wr_none && (wtmr_q >= axi_timeout_i);

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      wtmr_q       <= '0;
      wtmo_fired_q <= 1'b0;
      wtmo_req_q   <= 1'b0;
    end else begin
      if (wr_none || bvalid_i) wtmr_q <= '0;
      else if (wtmr_q != '1) wtmr_q <= wtmr_q + 1'b1;
      if (bvalid_i) wtmo_fired_q <= 1'b0;
      else if (wtmo_hit) wtmo_fired_q <= 1'b1;
      if (wtmo_hit && !wtmo_fired_q) wtmo_req_q <= 1'b1;
      else if (tmo_ack_i) wtmo_req_q <= 1'b0;
    end
  end

  assign tmo_req_o = wtmo_req_q;

  logic unused_wf_full;
  assign unused_wf_full = ^{wf_full, w_stp};

  logic unused_bid;
  assign unused_bid = ^bid_i;

endmodule
