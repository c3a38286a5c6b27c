// ogv_vrf_ue_mark: one bank's "reported since written" mark per word and lane.
// Function : mark (w, l) is set when a read of word w addressed in cycle t
//            reports lane l uncorrectable in t+1 (rep_i: the reads that the
//            VRF's ECC_UE report covers), unless the bank wrote (w, l) in t
//            (the read returned the word before that write) or writes it in
//            t+1 (the write wins); a write of (w, l) clears it (instruction,
//            scrubber and clear writes). A restore write (rst_i) sets it to
//            rst_mark_i[l] on the lanes of rst_mark_we_i and leaves the other
//            lanes as if unwritten (their lane words were never overwritten).
//            For a save or a restore write of word w in cycle t, old_rep_o in
//            t+1 holds per lane the mark of w held in t, OR a set of w formed
//            in t, OR a report formed in t+1 by a read of w addressed in t.
// Latency  : the mark changes at the end of the write cycle (clear, restore)
//            and of the report cycle (set); old_rep_o is valid the cycle after
//            save_i or rst_i: one flop per lane ORed with that cycle's reports
//            of the word (registered addresses compared; the decode ahead).
// Handshake: none (follows the bank's write port and read reports).
module ogv_vrf_ue_mark #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    parameter  int unsigned   NREAD = 4,
    localparam int unsigned   NL    = CFG.nlanes,
    localparam int unsigned   DEPTH = ogv_pkg::bank_depth(CFG),
    localparam int unsigned   AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // clock and reset
    input  logic                     clk,
    input  logic                     rst_ni,
    // bank write (lane enables qualified by the write) and its history save
    input  logic [   NL-1:0]         we_i,
    input  logic [   AW-1:0]         waddr_i,
    input  logic                     save_i,
    // restore write (with the write): lanes whose mark it puts back, and those marks
    input  logic                     rst_i,
    input  logic [   NL-1:0]         rst_mark_we_i,
    input  logic [   NL-1:0]         rst_mark_i,
    // uncorrectable lanes reported this cycle per read port, and the word
    // address each port read in the previous cycle (registered)
    input  logic [NREAD-1:0][NL-1:0] rep_i,
    input  logic [NREAD-1:0][AW-1:0] rep_addr_i,
    // mark of the word saved or restored in the previous cycle
    output logic [   NL-1:0]         old_rep_o
);

  if (NREAD < 1 || DEPTH < 2 || (1 << AW) < DEPTH) begin : g_chk
    $fatal(1, "ogv_vrf_ue_mark: NREAD must be at least 1 and the bank at least 2 words deep");
  end

  // Lanes whose mark this cycle's write sets: every written lane, but of a
  // restore write only those the saving write wrote (rst_mark_we_i); a lane
  // word a restore writes back unchanged keeps its mark and its reads' sets.
  logic [NL-1:0] mark_we;
  logic [NL-1:0] mark_val;

  assign mark_we  = rst_i ? (we_i & rst_mark_we_i) : we_i;
  assign mark_val = rst_i ? rst_mark_i : '0;

  // The mark write of the previous cycle (a read in that cycle returned the
  // word before it).
  logic [NL-1:0] wr_we_q;
  logic [AW-1:0] wr_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) wr_we_q <= '0;
    else wr_we_q <= mark_we;
  end

  always_ff @(posedge clk) begin
    if (|mark_we) wr_addr_q <= waddr_i;
  end

  // Reports that may set the mark: not of a word written in their read cycle.
  logic [NREAD-1:0][NL-1:0] set_ok;

  for (genvar p = 0; p < NREAD; p++) begin : g_port
    assign set_ok[p] = rep_i[p] & ~(wr_we_q &{NL{rep_addr_i[p] == wr_addr_q}});
  end

  // Mark array: set by the qualifying reports; a mark write of the lane word
  // wins: it clears the mark, or puts back rst_mark_i for a restore write.
  logic [DEPTH-1:0][NL-1:0] mark_q;
  logic [DEPTH-1:0][NL-1:0] set_w;

  always_comb begin
    for (int unsigned w = 0; w < DEPTH; w++) begin
      set_w[w] = '0;
      for (int unsigned p = 0; p < NREAD; p++) begin
        if (rep_addr_i[p] == AW'(w)) set_w[w] = set_w[w] | set_ok[p];
      end
    end
  end

  for (genvar w = 0; w < DEPTH; w++) begin : g_word
    logic [NL-1:0] hit;
    assign hit = mark_we & {NL{waddr_i == AW'(w)}};

    always_ff @(posedge clk) begin
      if (!rst_ni) mark_q[w] <= '0;
      else mark_q[w] <= ((mark_q[w] | set_w[w]) & ~hit) | (mark_val & hit);
    end
  end

  // Save or restore write: the mark of the word in its write cycle with the
  // sets of that cycle, then the reports of the next cycle by reads addressed
  // in the write cycle.
  logic [NL-1:0] sav_mark;
  logic [NL-1:0] sav_set;
  logic [NL-1:0] sav_rep_q;
  logic [AW-1:0] sav_addr_q;
  logic [NL-1:0] now_rep;

  always_comb begin
    sav_mark = '0;
    for (int unsigned w = 0; w < DEPTH; w++) begin
      if (waddr_i == AW'(w)) sav_mark = sav_mark | mark_q[w];
    end
    sav_set = '0;
    for (int unsigned p = 0; p < NREAD; p++) begin
      if (rep_addr_i[p] == waddr_i) sav_set = sav_set | set_ok[p];
    end
  end

  always_ff @(posedge clk) begin
    if (save_i || rst_i) begin
      sav_rep_q  <= sav_mark | sav_set;
      sav_addr_q <= waddr_i;
    end
  end

  always_comb begin
    now_rep = '0;
    for (int unsigned p = 0; p < NREAD; p++) begin
      if (rep_addr_i[p] == sav_addr_q) now_rep = now_rep | rep_i[p];
    end
  end

  assign old_rep_o = sav_rep_q | now_rep;

endmodule
