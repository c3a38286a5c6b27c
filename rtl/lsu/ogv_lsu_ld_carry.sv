// ogv_lsu_ld_carry: carried boundary beats of consecutive unit-stride loads.
// Function : two candidates, each the last bus beat of a unit-stride load
//            (the source) that ends inside it, made when the source's last
//            burst is loaded into AR; a candidate serves a later unit-stride
//            load (the destination) whose first bus beat it is and which
//            starts at or after the source's end. Until claimed it is dropped
//            when a store whose range overlaps the bytes from the source's end
//            to the end of the beat has its last B response (it is then older
//            than any later claimant), and when the source's final RLAST
//            passes. A claim moves it to one of NCP carry slots, which takes
//            the beat from R at the source's final RLAST (the destination's
//            first beat has then arrived) and supplies it in place of the
//            landing-buffer word when the read stage reads the destination's
//            first landing entry (that entry is reserved and never written).
// Latency  : lookup combinational; the supplied word is registered, in step
//            with the landing buffer's read data.
// Handshake: create_i, claim_i and r_final_i are single-cycle events; a
//            claim needs a free carry slot (hit_o includes it); a flush drops
//            every candidate and carry slot.
module ogv_lsu_ld_carry #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NLS = ogv_lsu_pkg::nld_slots(CFG),
    localparam int unsigned   SIW = (NLS > 1) ? $clog2(NLS) : 1,
    localparam int unsigned   NST = ogv_lsu_pkg::nst_entries(CFG),
    localparam int unsigned   LBW = ogv_pkg::axi_data_w(CFG) + 2,
    localparam int unsigned   LAW = $clog2(CFG.ldb_depth),
    localparam int unsigned   BAW = ogv_pkg::AXI_ADDR_W - $clog2(ogv_pkg::axi_strb_w(CFG))
) (
    // clock and reset
    input logic clk,
    input logic rst_ni,
    input logic flush_i,
    // source: last burst of a unit-stride load loaded into AR
    input logic create_i,
    input logic [BAW-1:0] create_ba_i,  // bus-beat address of its last beat
    input logic [ogv_pkg::AXI_ADDR_W-1:0] create_end_i,  // first byte after the load
    input logic [SIW-1:0] create_slot_i,
    // final RLAST of a slot (its last outstanding burst) with the beat
    input logic r_final_i,
    input logic [SIW-1:0] r_slot_i,
    input logic [LBW-1:0] r_wdata_i,
    // store table view (an acknowledged overlapping store drops a candidate)
    input logic [NST-1:0] st_live_i,
    input logic [NST-1:0][ogv_lsu_pkg::XADDR_W-1:0] st_lo_i,
    input logic [NST-1:0][ogv_lsu_pkg::XADDR_W-1:0] st_hi_i,
    // destination lookup and claim (first step of a unit-stride load)
    input logic [BAW-1:0] look_ba_i,
    input logic [ogv_pkg::AXI_ADDR_W-1:0] look_addr_i,
    output logic hit_o,
    input logic claim_i,
    input logic [LAW-1:0] claim_entry_i,
    input logic [SIW-1:0] claim_slot_i,
    // the destination's carried beat has arrived
    output logic land_o,
    output logic [SIW-1:0] land_slot_o,
    // landing-buffer read by the read stage, and the word supplied instead
    input logic lb_rd_i,
    input logic [LAW-1:0] lb_raddr_i,
    output logic ovr_o,
    output logic [LBW-1:0] ovr_data_o
);

  import ogv_lsu_pkg::*;

  localparam int unsigned NCAN = 2;  // candidates (two streams)
  localparam int unsigned NCP = 8;  // carry slots (claimed beats in flight)
  localparam int unsigned CAW = $clog2(NCAN);
  localparam int unsigned CPW = $clog2(NCP);
  localparam int unsigned OFF_W = $clog2(ogv_pkg::axi_strb_w(CFG));

  // candidates (control and addresses)
  logic [NCAN-1:0]                          cv_q;
  logic [NCAN-1:0][                BAW-1:0] cba_q;
  logic [NCAN-1:0][ogv_pkg::AXI_ADDR_W-1:0] cend_q;
  logic [NCAN-1:0][                SIW-1:0] csrc_q;
  logic [ CAW-1:0]                          victim_q;
  // carry slots
  logic [ NCP-1:0]                          pv_q;  // claimed, not yet read
  logic [ NCP-1:0]                          pd_q;  // beat taken from R
  logic [ NCP-1:0][                SIW-1:0] psrc_q;
  logic [ NCP-1:0][                LAW-1:0] pent_q;
  logic [ NCP-1:0][                SIW-1:0] pdst_q;
  logic [ NCP-1:0][                LBW-1:0] pdata_q;
  logic [ NST-1:0]                          st_live_q;  // st_live_i of the previous cycle
  logic [ NST-1:0]                          st_ack;  // store acknowledged this cycle

  always_ff @(posedge clk) begin
    if (!rst_ni) st_live_q <= '0;
    else st_live_q <= st_live_i;
  end

  assign st_ack = st_live_q & ~st_live_i;

  // ---------------------------------------------------------------------------
  // Candidate drops: the last B response of a store over bytes [end, end of
  // the beat), or the source's final RLAST (its beat is gone). A store
  // acknowledged before a load's claim is older than that load (stores commit
  // in order after older loads complete); one acknowledged before the
  // source's AR was read by it. A store still live at the claim and older
  // than the claimant overlaps its range, and the claimant waits for it.
  // ---------------------------------------------------------------------------
  logic [NCAN-1:0] c_drop;

  always_comb begin
    for (int c = 0; c < NCAN; c++) begin
      logic [XADDR_W-1:0] lo;
      logic [XADDR_W-1:0] hi;
      lo        = XADDR_W'(cend_q[c]);
      hi        = XADDR_W'({cba_q[c], OFF_W'(0)}) + XADDR_W'(ogv_pkg::axi_strb_w(CFG));
      c_drop[c] = r_final_i && (r_slot_i == csrc_q[c]);
      for (int e = 0; e < NST; e++) begin
        if (st_ack[e] && (lo < st_hi_i[e]) && (st_lo_i[e] < hi)) c_drop[c] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup: a kept candidate of the same bus beat whose bytes hold the
  // destination's bytes in it, and a free carry slot
  // ---------------------------------------------------------------------------
  logic [NCAN-1:0] look_hit;
  logic [ CAW-1:0] look_sel;
  logic [ CPW-1:0] free_sel;
  logic            free_any;

  always_comb begin
    look_sel = '0;
    for (int c = NCAN - 1; c >= 0; c--) begin
      look_hit[c] = cv_q[c] && !c_drop[c] && (cba_q[c] == look_ba_i) && (look_addr_i >= cend_q[c]);
      if (look_hit[c]) look_sel = CAW'(c);
    end
    free_sel = '0;
    free_any = 1'b0;
    for (int p = NCP - 1; p >= 0; p--) begin
      if (!pv_q[p]) begin
        free_sel = CPW'(p);
        free_any = 1'b1;
      end
    end
  end

  assign hit_o = (|look_hit) && free_any;

  // ---------------------------------------------------------------------------
  // Creation: a free candidate, else the victim in turn
  // ---------------------------------------------------------------------------
  logic [CAW-1:0] new_sel;

  always_comb begin
    new_sel = victim_q;
    for (int c = NCAN - 1; c >= 0; c--) begin
      if (!cv_q[c]) new_sel = CAW'(c);
    end
  end

  // ---------------------------------------------------------------------------
  // Arrival of a claimed beat (one R beat per cycle: at most one slot), and
  // the read of the destination's first landing entry
  // ---------------------------------------------------------------------------
  logic [NCP-1:0] p_land;
  logic [CPW-1:0] land_sel;
  logic [NCP-1:0] p_read;
  logic [CPW-1:0] read_sel;
  logic           ovr_q;
  logic [LBW-1:0] ovr_data_q;

  always_comb begin
    land_sel = '0;
    read_sel = '0;
    for (int p = NCP - 1; p >= 0; p--) begin
      p_land[p] = pv_q[p] && !pd_q[p] && r_final_i && (r_slot_i == psrc_q[p]);
      p_read[p] = pv_q[p] && pd_q[p] && lb_rd_i && (lb_raddr_i == pent_q[p]);
      if (p_land[p]) land_sel = CPW'(p);
      if (p_read[p]) read_sel = CPW'(p);
    end
  end

  assign land_o      = |p_land;
  assign land_slot_o = pdst_q[land_sel];

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) ovr_q <= 1'b0;
    else ovr_q <= |p_read;
  end

  always_ff @(posedge clk) begin
    if (|p_read) ovr_data_q <= pdata_q[read_sel];
  end

  assign ovr_o      = ovr_q;
  assign ovr_data_o = ovr_data_q;

  // ---------------------------------------------------------------------------
  // Candidate and carry-slot state (control)
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      cv_q     <= '0;
      victim_q <= '0;
    end else begin
      for (int c = 0; c < NCAN; c++) begin
        if (create_i && new_sel == CAW'(c)) cv_q[c] <= 1'b1;
        else if (c_drop[c] || (claim_i && look_sel == CAW'(c))) cv_q[c] <= 1'b0;
      end
      if (create_i && new_sel == victim_q) victim_q <= victim_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      pv_q <= '0;
      pd_q <= '0;
    end else begin
      for (int p = 0; p < NCP; p++) begin
        // a candidate is not claimed in the cycle of its source's final RLAST
        if (claim_i && free_sel == CPW'(p)) begin
          pv_q[p] <= 1'b1;
          pd_q[p] <= 1'b0;
        end else if (p_read[p]) begin
          pv_q[p] <= 1'b0;
          pd_q[p] <= 1'b0;
        end else if (p_land[p]) begin
          pd_q[p] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Contents (datapath)
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int c = 0; c < NCAN; c++) begin
      if (create_i && new_sel == CAW'(c)) begin
        cba_q[c]  <= create_ba_i;
        cend_q[c] <= create_end_i;
        csrc_q[c] <= create_slot_i;
      end
    end
    for (int p = 0; p < NCP; p++) begin
      if (claim_i && free_sel == CPW'(p)) begin
        psrc_q[p] <= csrc_q[look_sel];
        pent_q[p] <= claim_entry_i;
        pdst_q[p] <= claim_slot_i;
      end
      if (p_land[p]) pdata_q[p] <= r_wdata_i;
    end
  end

endmodule
