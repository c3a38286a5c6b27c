// ogv_issue_sb: per-register-beat scoreboard.
// Function : per slot s: current generation gen[s] (NGEN generations, modulo
//            NGEN); per generation p a written flag, a pending-reader count and
//            a pending-writer bit. An issue event adds the instruction's reads
//            of the current generation and, for each slot it writes, advances
//            gen[s] and clears written of the new generation. Read events (FMA
//            launches, LSU store-data reads) subtract, summed per slot. Writes
//            of a slot happen in generation order, so a VRF write event, which
//            carries only the parity, completes the oldest unwritten
//            generation. Reset and flush: all written, all counts zero, all
//            generations 0. A load writer has passed its checks once the
//            previous generation is written and has no pending reader.
// Latency  : state is registered; outputs reflect events of earlier cycles,
//            except wr_now_o: written, or written by a write event this cycle.
// Handshake: events are valid-only pulses; the issue logic only issues when
//            the generation to be reused has no reader, is written (or is
//            being written in the issue cycle) and its successor's writer has
//            passed its checks.
module ogv_issue_sb #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NS    = ogv_pkg::nslot(CFG),
    localparam int unsigned   NG    = ogv_pkg::NGEN,
    localparam int unsigned   NEVT  = CFG.nfma * ogv_issue_pkg::NRD + 4,
    localparam int unsigned   NWR   = CFG.nbank,
    localparam int unsigned   NFMA  = CFG.nfma,
    localparam int unsigned   CNT_W = $clog2(3 * CFG.cq_depth + 1)
) (
    // clock and reset
    input  logic                                         clk,
    input  logic                                         rst_ni,
    // flush of all uncommitted work
    input  logic                                         flush_i,
    // issue event: reads added to the current generation, slots written
    input  logic                                         iss_valid_i,
    input  logic           [  NS-1:0][   1:0]            iss_inc_i,
    input  logic           [  NS-1:0]                    iss_wr_i,
    input  logic                                         iss_ld_i,     // a load or divide
    // read events (pipe ports, then the misc, LSU load and store, divide clients)
    input  logic           [NEVT-1:0]                    rd_valid_i,
    input  ogv_pkg::slot_t [NEVT-1:0]                    rd_slot_i,
    input  ogv_pkg::gen_t  [NEVT-1:0]                    rd_par_i,
    // FMA steps that passed their write checks (one per pipe)
    input  logic           [NFMA-1:0]                    wl_valid_i,
    input  ogv_pkg::slot_t [NFMA-1:0]                    wl_slot_i,
    input  ogv_pkg::gen_t  [NFMA-1:0]                    wl_gen_i,     // generation it writes
    // write events from the writeback network (generation parity only)
    input  logic           [ NWR-1:0]                    wr_valid_i,
    input  ogv_pkg::slot_t [ NWR-1:0]                    wr_slot_i,
    input  logic           [ NWR-1:0]                    wr_par_i,
    // state
    output ogv_pkg::gen_t  [  NS-1:0]                    gen_o,
    output logic           [  NS-1:0][NG-1:0]            wpend_o,
    output logic           [  NS-1:0][NG-1:0]            written_o,
    output logic           [  NS-1:0][NG-1:0]            wr_now_o,
    output logic           [  NS-1:0][NG-1:0]            prev_wr_o,
    output logic           [  NS-1:0][NG-1:0][CNT_W-1:0] rdcnt_o
);

  localparam int unsigned DEC_W = $clog2(NEVT + 1);
  localparam int unsigned GW = ogv_pkg::GEN_W;

  if (CFG.nbank != 2 || NG < 2) begin : g_chk
    $fatal(1, "ogv_issue_sb: two VRF banks and at least two generations expected");
  end

  ogv_pkg::gen_t [NS-1:0]                    gen_q;
  logic          [NS-1:0][NG-1:0]            wpend_q;
  logic          [NS-1:0][NG-1:0]            wld_q;  // the generation's writer is a load
  logic          [NS-1:0][NG-1:0]            written_q;
  logic          [NS-1:0][NG-1:0][CNT_W-1:0] rdcnt_q;

  for (genvar s = 0; s < NS; s++) begin : g_slot
    logic          [NG-1:0][DEC_W-1:0] dec;
    logic                              wr_hit;
    ogv_pkg::gen_t                     oldest;  // oldest unwritten generation
    logic          [NG-1:0]            set_wr;
    logic          [NG-1:0]            wr_done;
    ogv_pkg::gen_t                     gen_new;
    logic                              iss_here;
    logic          [NG-1:0]            written_d;
    logic          [NG-1:0][CNT_W-1:0] rdcnt_d;

    assign iss_here = iss_valid_i && iss_wr_i[s];
    assign gen_new  = gen_q[s] + 1'b1;

    // Read events of this slot, summed per generation (several pipe ports and
    // the LSU may read the same beat in one cycle).
    always_comb begin
      dec = '0;
      for (int e = 0; e < NEVT; e++) begin
        if (rd_valid_i[e] && (32'(rd_slot_i[e]) == s)) begin
          dec[rd_par_i[e]] = dec[rd_par_i[e]] + 1'b1;
        end
      end
    end

    // The unwritten generations of a slot are its newest ones (writes come in
    // generation order), so the oldest unwritten one is the first unwritten
    // generation after gen[s]. A write event completes it; its parity is
    // checked against the event's in the bound checker.
    always_comb begin
      oldest = gen_q[s];
      for (int d = NG - 1; d >= 1; d--) begin
        if (!written_q[s][GW'(gen_q[s]+GW'(NG-d))] && (oldest == gen_q[s])) begin
          oldest = gen_q[s] + GW'(NG - d);
        end
      end
    end

    // Every generation older than p is written: p is the oldest unwritten
    // one (meaningful for an unwritten p). The written flag of p - 1 cannot
    // tell this once its number has been reused by a younger writer.
    for (genvar p = 0; p < NG; p++) begin : g_prev
      assign prev_wr_o[s][p] = (GW'(p) == oldest);
    end

    always_comb begin
      wr_hit = 1'b0;
      for (int w = 0; w < NWR; w++) begin
        if (wr_valid_i[w] && (32'(wr_slot_i[w]) == s)) wr_hit = 1'b1;
      end
      set_wr = '0;
      if (wr_hit) set_wr[oldest] = 1'b1;
    end

    // A generation written in this cycle may be reused by an issue in this
    // cycle: the issue clears its written flag after the write sets it.
    assign wr_now_o[s] = written_q[s] | set_wr;

    // A generation's writer no longer looks at the previous generation once
    // an FMA step writing it has passed its checks or its own write happened.
    // A load's checks are the previous generation's written flag and reader
    // count: once both hold they stay true until that generation is reused,
    // and the reuse waits for this. The load's data may arrive much later; it
    // then writes on wr_ok (ogv_sb_if), which stays set.
    for (genvar p = 0; p < NG; p++) begin : g_done
      localparam int unsigned PREV = (p + NG - 1) % NG;
      always_comb begin
        wr_done[p] = set_wr[p];
        if (wld_q[s][p] && written_q[s][PREV] && (rdcnt_q[s][PREV] == '0)) wr_done[p] = 1'b1;
        for (int q = 0; q < NFMA; q++) begin
          if (wl_valid_i[q] && (32'(wl_slot_i[q]) == s) && (wl_gen_i[q] == GW'(p))) begin
            wr_done[p] = 1'b1;
          end
        end
      end
    end

    // Counts: the issue increment goes to the current generation.
    always_comb begin
      for (int p = 0; p < NG; p++) begin
        rdcnt_d[p] = rdcnt_q[s][p] - CNT_W'(dec[p]);
        if (iss_valid_i && (gen_q[s] == GW'(p))) begin
          rdcnt_d[p] = rdcnt_d[p] + CNT_W'(iss_inc_i[s]);
        end
      end
    end

    // Written flags: the write event, then the issue of a new generation.
    always_comb begin
      written_d = written_q[s] | set_wr;
      if (iss_here) written_d[gen_new] = 1'b0;
    end

    always_ff @(posedge clk) begin
      if (!rst_ni || flush_i) begin
        wpend_q[s]   <= '0;
        wld_q[s]     <= '0;
        gen_q[s]     <= '0;
        written_q[s] <= '1;
        rdcnt_q[s]   <= '0;
      end else begin
        for (int p = 0; p < NG; p++) begin
          if (iss_here && (gen_new == GW'(p))) begin
            wpend_q[s][p] <= 1'b1;
            wld_q[s][p]   <= iss_ld_i;
          end else if (wr_done[p]) begin
            wpend_q[s][p] <= 1'b0;
          end
        end
        if (iss_here) gen_q[s] <= gen_new;
        written_q[s] <= written_d;
        rdcnt_q[s]   <= rdcnt_d;
      end
    end
  end

  assign gen_o     = gen_q;
  assign wpend_o   = wpend_q;
  assign written_o = written_q;
  assign rdcnt_o   = rdcnt_q;

endmodule
