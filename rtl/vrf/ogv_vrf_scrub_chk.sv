// ogv_vrf_scrub_chk: bound assertion checker of ogv_vrf_scrub (ogv_vrf_bind).
// Function : the read request holds its slot until granted and is granted
//            within SCRUB_WAIT_LIMIT refused cycles; the force bit is up
//            exactly at the limit (and then granted); the scrubber's wait
//            count equals the refused cycles; no read starts while paused or
//            disabled (these read-wait properties are also proved on the
//            block by SymbiYosys, formal vrf_scrub); one word at a time (no read request
//            with a write-back request); the read-correct queue is contiguous
//            and holds no slot twice; the write-back holds slot and data and
//            only narrows its lanes, its lanes are corrected lanes of its read,
//            and (from this checker's own record of the bank writes since the
//            read's grant) no granted lane was written by any writer since.
// Latency  : none (checker only).
// Handshake: observes rd_req/rd_gnt and wr_req/wr_gnt.
module ogv_vrf_scrub_chk #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NL    = CFG.nlanes,
    localparam int unsigned   NBANK = CFG.nbank,
    localparam int unsigned   AW    = $clog2(ogv_pkg::bank_depth(CFG)),
    localparam int unsigned   BW    = ogv_pkg::beat_w(CFG),
    localparam int unsigned   QD    = ogv_vrf_pkg::SCRUB_QDEPTH,
    localparam int unsigned   WW    = $clog2(ogv_vrf_pkg::SCRUB_WAIT_LIMIT + 1)
) (
    // clock and reset
    input logic                               clk,
    input logic                               rst_ni,
    input logic                               pause_i,
    input logic                               en_i,            // applied enable
    // read
    input logic                               rd_req_o,
    input ogv_pkg::slot_t                     rd_slot_o,
    input logic                               rd_force_o,
    input logic                               rd_gnt_i,
    input logic           [   WW-1:0]         wait_q,          // the scrubber's wait count
    input logic           [   NL-1:0]         rd_ce_i,
    input logic           [   NL-1:0]         rd_ue_i,
    // bank writes
    input logic           [NBANK-1:0]         bank_valid_i,
    input logic           [NBANK-1:0][AW-1:0] bank_addr_i,
    input logic           [NBANK-1:0][NL-1:0] bank_lane_we_i,
    // queue state
    input logic           [   QD-1:0]         q_valid_q,
    input ogv_pkg::slot_t [   QD-1:0]         q_slot_q,
    // write-back
    input logic                               wr_req_o,
    input ogv_pkg::slot_t                     wr_slot_o,
    input logic           [   BW-1:0]         wr_data_o,
    input logic           [   NL-1:0]         wr_lane_we_o,
    input logic                               wr_gnt_i
);

  localparam int unsigned WL = ogv_vrf_pkg::SCRUB_WAIT_LIMIT;
  localparam int unsigned NSLOT = ogv_pkg::nslot(CFG);

  // Checks are off while rst_ni is low and in the cycle after its release.
  logic rst_past_q;
  logic chk_off;
  always_ff @(posedge clk) begin
    rst_past_q <= rst_ni;
  end
  assign chk_off = !rst_ni || !rst_past_q;

  // Refused cycles of the current read request.
  logic [7:0] refused_q;
  always_ff @(posedge clk) begin
    if (!rst_ni || !rd_req_o || rd_gnt_i) refused_q <= '0;
    else if (refused_q != '1) refused_q <= refused_q + 1'b1;
  end

  // Own record of the lanes of the scrub slot written since the read's grant
  // (the grant cycle's write included), and of the read's corrected lanes.
  ogv_pkg::slot_t          rec_slot_q;
  logic           [NL-1:0] rec_written_q;
  logic           [NL-1:0] rec_fix_q;
  logic                    rec_c1_q;
  logic           [NL-1:0] now_written;
  logic                    rec_bank;

  assign rec_bank = rd_gnt_i ? rd_slot_o[ogv_vrf_pkg::BANK_BIT] : rec_slot_q[ogv_vrf_pkg::BANK_BIT];
  always_comb begin
    now_written = '0;
    for (int unsigned b = 0; b < NBANK; b++) begin
      if (bank_valid_i[b] && (1'(b) == rec_bank) && bank_addr_i[b] ==
          (rd_gnt_i ? rd_slot_o[ogv_vrf_pkg::ADDR_LSB+:AW] :
           rec_slot_q[ogv_vrf_pkg::ADDR_LSB+:AW])) begin
        now_written = bank_lane_we_i[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      rec_c1_q <= 1'b0;
    end else begin
      rec_c1_q <= rd_req_o && rd_gnt_i;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_req_o && rd_gnt_i) begin
      rec_slot_q    <= rd_slot_o;
      rec_written_q <= now_written;
    end else begin
      rec_written_q <= rec_written_q | now_written;
    end
    if (rec_c1_q) rec_fix_q <= rd_ce_i & ~rd_ue_i;
  end

  a_rd_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      rd_req_o && !rd_gnt_i |=> rd_req_o && $stable(
      rd_slot_o
  ))
  else $error("ogv_vrf_scrub: read request dropped or changed while waiting");

  a_rd_gnt_to_req :
  assert property (@(posedge clk) disable iff (chk_off) rd_gnt_i |-> rd_req_o)
  else $error("ogv_vrf_scrub: read granted without a request");

  a_rd_wait_bound :
  assert property (@(posedge clk) disable iff (chk_off) 32'(refused_q) <= WL)
  else $error("ogv_vrf_scrub: read refused more than %0d cycles", WL);

  a_rd_force_at_limit :
  assert property (@(posedge clk) disable iff (chk_off)
      rd_req_o && rd_force_o |-> 32'(refused_q) == WL && rd_gnt_i)
  else $error("ogv_vrf_scrub: force before the wait limit, or a forced read refused");

  a_rd_force_raised :
  assert property (@(posedge clk) disable iff (chk_off)
      rd_req_o && 32'(refused_q) == WL |-> rd_force_o)
  else $error("ogv_vrf_scrub: no force bit at the wait limit");

  a_wait_track :
  assert property (@(posedge clk) disable iff (chk_off) 32'(wait_q) == 32'(refused_q))
  else $error("ogv_vrf_scrub: wait count differs from the refused cycles");

  a_rd_slot_range :
  assert property (@(posedge clk) disable iff (chk_off) rd_req_o |-> 32'(rd_slot_o) < NSLOT)
  else $error("ogv_vrf_scrub: read slot out of range");

  a_no_start_paused :
  assert property (@(posedge clk) disable iff (chk_off) $rose(rd_req_o) |-> !$past(pause_i))
  else $error("ogv_vrf_scrub: a read started while paused");

  a_no_start_disabled :
  assert property (@(posedge clk) disable iff (chk_off) $rose(rd_req_o) |-> $past(en_i))
  else $error("ogv_vrf_scrub: a read started while disabled");

  a_one_word :
  assert property (@(posedge clk) disable iff (chk_off) !(rd_req_o && wr_req_o))
  else $error("ogv_vrf_scrub: read request during a write-back");

  a_wr_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      wr_req_o && !wr_gnt_i ##1 wr_req_o |-> $stable(
      wr_slot_o
  ) && $stable(
      wr_data_o
  ) && ((wr_lane_we_o & ~$past(
      wr_lane_we_o
  )) == '0))
  else $error("ogv_vrf_scrub: write-back changed its slot or data, or widened its lanes");

  a_wr_lanes :
  assert property (@(posedge clk) disable iff (chk_off)
      wr_req_o |-> wr_lane_we_o != '0 && (wr_lane_we_o & ~rec_fix_q) == '0 &&
      wr_slot_o == rec_slot_q)
  else $error("ogv_vrf_scrub: write-back lanes not corrected lanes of its read");

  a_wr_no_newer :
  assert property (@(posedge clk) disable iff (chk_off)
      wr_req_o && wr_gnt_i |-> (wr_lane_we_o & rec_written_q) == '0)
  else $error("ogv_vrf_scrub: write-back of a lane written since the scrub read");

  a_wr_gnt_to_req :
  assert property (@(posedge clk) disable iff (chk_off) wr_gnt_i |-> wr_req_o)
  else $error("ogv_vrf_scrub: write-back granted without a request");

  for (genvar i = 0; i < QD; i++) begin : g_q
    if (i + 1 < QD) begin : g_contig
      a_q_contig :
      assert property (@(posedge clk) disable iff (chk_off) q_valid_q[i+1] |-> q_valid_q[i])
      else $error("ogv_vrf_scrub: queue entry %0d valid after a free one", i + 1);
    end
    for (genvar j = i + 1; j < QD; j++) begin : g_dup
      a_q_unique :
      assert property (@(posedge clk) disable iff (chk_off)
          q_valid_q[i] && q_valid_q[j] |-> q_slot_q[i] != q_slot_q[j])
      else $error("ogv_vrf_scrub: queue entries %0d and %0d hold one slot", i, j);
    end
  end

endmodule
