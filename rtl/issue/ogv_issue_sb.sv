// ogv_issue_sb: per-register-beat scoreboard.
// Function : per slot s: current generation parity gen[s]; per generation p
//            a written flag and a pending-reader count. An issue event adds
//            the instruction's reads of the current generation and, for each
//            slot it writes, flips gen[s] and clears written of the new
//            generation. Read events (FMA launches, LSU store-data reads)
//            subtract, summed per slot; VRF write events set written. Reset
//            and flush: all written, all counts zero, all generations 0. A
//            load writer has passed its checks once the previous generation
//            is written and has no pending reader (it then waits for no one).
// Latency  : state is registered; outputs reflect events of earlier cycles,
//            except wr_now_o: written, or written by a write event this cycle.
// Handshake: events are valid-only pulses; the issue logic only issues when
//            the generation to be reused has no reader and is written (or is
//            being written in the issue cycle).
module ogv_issue_sb #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NS    = ogv_pkg::nslot(CFG),
    localparam int unsigned   NEVT  = CFG.nfma * ogv_issue_pkg::NRD + 3,
    localparam int unsigned   NWR   = CFG.nbank,
    localparam int unsigned   NFMA  = CFG.nfma,
    localparam int unsigned   CNT_W = $clog2(3 * CFG.cq_depth + 1)
) (
    // clock and reset
    input  logic                                      clk,
    input  logic                                      rst_ni,
    // flush of all uncommitted work
    input  logic                                      flush_i,
    // issue event: reads added to the current generation, slots written
    input  logic                                      iss_valid_i,
    input  logic           [  NS-1:0][1:0]            iss_inc_i,
    input  logic           [  NS-1:0]                 iss_wr_i,
    input  logic                                      iss_ld_i,     // a load or divide
    // read events (pipe ports, LSU load and store clients, divide unit)
    input  logic           [NEVT-1:0]                 rd_valid_i,
    input  ogv_pkg::slot_t [NEVT-1:0]                 rd_slot_i,
    input  logic           [NEVT-1:0]                 rd_par_i,
    // FMA steps that passed their write checks (one per pipe)
    input  logic           [NFMA-1:0]                 wl_valid_i,
    input  ogv_pkg::slot_t [NFMA-1:0]                 wl_slot_i,
    // write events from the writeback network
    input  logic           [ NWR-1:0]                 wr_valid_i,
    input  ogv_pkg::slot_t [ NWR-1:0]                 wr_slot_i,
    input  logic           [ NWR-1:0]                 wr_par_i,
    // state
    output logic           [  NS-1:0]                 gen_o,
    output logic           [  NS-1:0]                 wpend_o,
    output logic           [  NS-1:0][1:0]            written_o,
    output logic           [  NS-1:0][1:0]            wr_now_o,
    output logic           [  NS-1:0][1:0][CNT_W-1:0] rdcnt_o
);

  localparam int unsigned DEC_W = $clog2(NEVT + 1);

  if (CFG.nbank != 2) begin : g_chk
    $fatal(1, "ogv_issue_sb: two VRF banks expected");
  end

  logic [NS-1:0]                 gen_q;
  logic [NS-1:0]                 wpend_q;
  logic [NS-1:0]                 wld_q;  // the pending writer is a load
  logic [NS-1:0][1:0]            written_q;
  logic [NS-1:0][1:0][CNT_W-1:0] rdcnt_q;

  for (genvar s = 0; s < NS; s++) begin : g_slot
    logic [1:0][DEC_W-1:0] dec;
    logic [1:0]            set_wr;
    logic                  wr_done;
    logic                  gen_d;
    logic [1:0]            written_d;
    logic [1:0][CNT_W-1:0] rdcnt_d;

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

    always_comb begin
      set_wr = '0;
      for (int w = 0; w < NWR; w++) begin
        if (wr_valid_i[w] && (32'(wr_slot_i[w]) == s)) set_wr[wr_par_i[w]] = 1'b1;
      end
    end

    // A generation written in this cycle may be reused by an issue in this
    // cycle: the issue clears its written flag after the write sets it.
    assign wr_now_o[s] = written_q[s] | set_wr;

    // The current generation's writer no longer looks at the previous
    // generation once an FMA step has passed its checks or its own write
    // happened. The write of the previous generation (an older writer still
    // in flight) does not count: the current writer has not checked it yet.
    // A load's checks are the previous generation's written flag and reader
    // count: once both hold they stay true until that generation is reused,
    // and the reuse waits for this. The load's data may arrive much later; it
    // then writes on the flags or on wr_ok (ogv_sb_if), which stays set.
    always_comb begin
      wr_done = set_wr[gen_q[s]];
      if (wld_q[s] && written_q[s][!gen_q[s]] && (rdcnt_q[s][!gen_q[s]] == '0)) wr_done = 1'b1;
      for (int q = 0; q < NFMA; q++) begin
        if (wl_valid_i[q] && (32'(wl_slot_i[q]) == s)) wr_done = 1'b1;
      end
    end

    // Counts: the issue increment goes to the current generation.
    always_comb begin
      for (int p = 0; p < 2; p++) begin
        rdcnt_d[p] = rdcnt_q[s][p] - CNT_W'(dec[p]);
        if (iss_valid_i && (gen_q[s] == 1'(p))) begin
          rdcnt_d[p] = rdcnt_d[p] + CNT_W'(iss_inc_i[s]);
        end
      end
    end

    // Generation flip and written flags of the new generation.
    always_comb begin
      gen_d     = gen_q[s];
      written_d = written_q[s] | set_wr;
      if (iss_valid_i && iss_wr_i[s]) begin
        gen_d                = !gen_q[s];
        written_d[!gen_q[s]] = 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_ni || flush_i) begin
        wpend_q[s]   <= 1'b0;
        wld_q[s]     <= 1'b0;
        gen_q[s]     <= 1'b0;
        written_q[s] <= 2'b11;
        rdcnt_q[s]   <= '0;
      end else begin
        wpend_q[s]   <= (iss_valid_i && iss_wr_i[s]) || (wpend_q[s] && !wr_done);
        wld_q[s]     <= (iss_valid_i && iss_wr_i[s]) ? iss_ld_i : wld_q[s];
        gen_q[s]     <= gen_d;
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
