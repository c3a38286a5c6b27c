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
//            except wr_now_o: written, or written by the (registered) write
//            event of this cycle; the units and sequencers read wr_now_o.
// Handshake: events are valid-only pulses (an FMA port's: read offered and the
//            step launched); the issue logic only issues when the generation
//            to be reused has no reader, is written (or is being written in
//            the issue cycle) and its successor's writer has passed its checks.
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
    // read events (pipe ports, then the misc, LSU load and store, divide
    // clients): an FMA pipe's port counts when it offers the read (rd_en_i)
    // and its step launches (rd_go_i); the other clients' events are rd_en_i
    input  logic           [NEVT-1:0]                    rd_en_i,
    input  logic           [NFMA-1:0]                    rd_go_i,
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
    output logic           [  NS-1:0][NG-1:0]            wr_now_o,
    output logic           [  NS-1:0][NG-1:0]            prev_wr_o,
    output logic           [  NS-1:0][NG-1:0][CNT_W-1:0] rdcnt_o
);

  localparam int unsigned NRD = ogv_issue_pkg::NRD;
  localparam int unsigned OTH_W = 3;  // reads of the four other clients
  localparam int unsigned FMA_W = $clog2(NRD + 1);  // reads of one FMA step
  // signed change of a count by the issue (up to +3) and the FMA launches
  localparam int unsigned DEL_W = $clog2(NFMA * NRD + 1) + 1;
  localparam int unsigned GW = ogv_pkg::GEN_W;

  if (CFG.nbank != 2 || NG < 2 || CNT_W < DEL_W) begin : g_chk
    $fatal(1, "ogv_issue_sb: two VRF banks, two generations and wide counts expected");
  end

  ogv_pkg::gen_t [NS-1:0]                    gen_q;
  logic          [NS-1:0][NG-1:0]            wpend_q;
  logic          [NS-1:0][NG-1:0]            wld_q;  // the generation's writer is a load
  logic          [NS-1:0][NG-1:0]            written_q;
  logic          [NS-1:0][NG-1:0][CNT_W-1:0] rdcnt_q;

  for (genvar s = 0; s < NS; s++) begin : g_slot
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

    // Read events of this slot, counted per generation (several pipe ports and
    // the LSU may read the same beat in one cycle): a hit bit per event, the
    // other clients' hits summed by a tree, each FMA pipe's offered reads
    // summed apart, since its launch decides last whether they count.
    logic [NG-1:0][ NEVT-1:0]            hit;
    logic [NG-1:0][OTH_W-1:0]            n_oth;
    logic [NG-1:0][ NFMA-1:0][FMA_W-1:0] n_fma;

    always_comb begin
      for (int p = 0; p < NG; p++) begin
        for (int e = 0; e < NEVT; e++) begin
          hit[p][e] = rd_en_i[e] && (32'(rd_slot_i[e]) == s) && (rd_par_i[e] == GW'(p));
        end
        n_oth[p] = OTH_W'(hit[p][NEVT-1]) + OTH_W'(hit[p][NEVT-2]) +
            (OTH_W'(hit[p][NEVT-3]) + OTH_W'(hit[p][NEVT-4]));
        for (int q = 0; q < NFMA; q++) begin
          n_fma[p][q] = '0;
          for (int k = 0; k < NRD; k++) begin
            n_fma[p][q] = n_fma[p][q] + FMA_W'(hit[p][q*NRD+k]);
          end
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

    // Counts: the issue increment goes to the current generation. The issue
    // and the launches arrive last: they select the terms of a small signed
    // change, added once to the count less the other clients' reads.
    always_comb begin
      for (int p = 0; p < NG; p++) begin
        logic [CNT_W-1:0] base;
        logic [DEL_W-1:0] delta;
        base  = rdcnt_q[s][p] - CNT_W'(n_oth[p]);
        delta = '0;
        if (iss_valid_i && (gen_q[s] == GW'(p))) delta = DEL_W'(iss_inc_i[s]);
        for (int q = 0; q < NFMA; q++) begin
          if (rd_go_i[q]) delta = delta - DEL_W'(n_fma[p][q]);
        end
        rdcnt_d[p] = base + CNT_W'(signed'(delta));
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

  assign gen_o   = gen_q;
  assign wpend_o = wpend_q;
  assign rdcnt_o = rdcnt_q;

endmodule
