// ogv_fma_pipe_chk: bound assertion checker of ogv_fma_pipe.
// Function : the bank phase rule on every step that uses the VRF (reads and
//            the write reserved at launch); no step starts in a flush cycle;
//            a later pass follows a pass of its beat by two cycles, a 16-bit
//            second pass finds on a whole-beat bus every operand its first
//            pass took from a half bus (not in a flush cycle, which withdraws
//            the buses and clears the beat); the write is granted in its
//            cycle; the registered C1 view equals the C1 record's fields and
//            the beat count follows C1; the lane valid outputs agree with
//            the pipe's stage records; a
//            later lane-compare pass follows a lane-compare pass at C8 by two
//            cycles, only a later pass writes, and a mismatch report follows
//            a lane-compare pass at C8; a write request in a flush cycle is
//            never granted and is gone in the next cycle.
// Latency  : none (checker only).
// Handshake: observes the beat launch and the VRF handshakes.
module ogv_fma_pipe_chk #(
    parameter  ogv_pkg::cfg_t CFG  = ogv_pkg::CFG_EDGE,
    parameter  int unsigned   PIPE = 0,
    localparam int unsigned   NRD  = ogv_issue_pkg::NRD,
    localparam int unsigned   NL   = CFG.nlanes,
    localparam int unsigned   DW   = ogv_issue_pkg::DIST_W,
    localparam int unsigned   NST  = ogv_issue_pkg::FMA_NST
) (
    // clock and reset
    input logic                             clk,
    input logic                             rst_ni,
    input logic                             flush,
    // step launch
    input logic                             valid,
    input logic                             phase,
    input logic                             pass_a,
    input logic                             pass_b,
    input logic                             wr,
    input logic                             wr_bank,
    input logic           [NRD-1:0]         rd_en,
    input ogv_pkg::slot_t [NRD-1:0]         rd_slot,
    input logic                             wr_req,
    input logic                             wr_gnt,
    // 16-bit second pass in C1: first-pass operands from a half bus, and
    // operands found on a whole-beat bus now
    input logic                             c1_pass_b,
    input logic           [NRD-1:0]         c1_half_rd,
    input logic           [NRD-1:0]         c1_whole,
    // C1: the registered in-flight view (index 0) and the fields of the C1
    // record it shows; the beat count and a writing first or single pass
    input logic                             c1_valid,
    input logic                             view_valid,
    input logic                             view_wr,
    input ogv_pkg::slot_t                   view_slot,
    input logic                             view_par,
    input logic           [ DW-1:0]         view_dist,
    input logic                             view_early,
    input logic                             view_half,
    input logic                             rec_wr,
    input ogv_pkg::slot_t                   rec_slot,
    input logic                             rec_par,
    input logic           [    1:0]         rec_prem,
    input logic                             rec_early,
    input logic                             rec_half,
    input logic                             perf_beat,
    input logic                             c1_beat,
    // C2..C8: the view shift register (stage c at index c - 1) and the same
    // fields as the stage records show them
    input logic           [NST-1:1]         flt_valid,
    input logic           [NST-1:1]         flt_wr,
    input ogv_pkg::slot_t [NST-1:1]         flt_slot,
    input logic           [NST-1:1]         flt_par,
    input logic           [NST-1:1][DW-1:0] flt_dist,
    input logic           [NST-1:1]         flt_early,
    input logic           [NST-1:1]         flt_half,
    input logic           [  NST:2]         st_valid,
    input logic           [  NST:2]         st_wr,
    input ogv_pkg::slot_t [  NST:2]         st_slot,
    input logic           [  NST:2]         st_par,
    input logic           [  NST:2][DW-1:0] st_dist,
    input logic           [  NST:2]         st_early,
    input logic           [  NST:2]         st_half,
    // stage records and lane outputs
    input logic                             c7_valid,
    input logic                             c7_early,
    input logic                             c8_valid,
    input logic           [ NL-1:0]         ln_early_valid,
    input logic           [ NL-1:0]         ln_out_valid,
    // lane-compare diagnostic: first and second pass at C8, the written
    // record's mark, the mismatch report
    input logic                             c8_lc_a,
    input logic                             c8_lc_b,
    input logic                             wr_lc,
    input logic                             lc_rep
);

  import ogv_issue_pkg::*;

  // Checks start with the first reset: before it, state and inputs are unknown
  // (random initial values in simulation). Checker-only state.
  logic rst_seen_q;
  logic chk_off;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  assign chk_off = !rst_ni || !rst_seen_q;

  localparam logic TWO = (CFG.nfma > 1);

  for (genvar k = 0; k < NRD; k++) begin : g_rd
    a_rd_phase :
    assert property (@(posedge clk) disable iff (chk_off) (valid && rd_en[k]) |-> phase_ok(
        rd_slot[k][0], phase, PIPE[0], TWO
    ))
    else $error("ogv_fma_pipe %0d: read port %0d outside its bank phase", PIPE, k);
  end

  a_wr_phase :
  assert property (@(posedge clk) disable iff (chk_off) (valid && wr && !pass_b) |-> phase_ok(
      wr_bank, phase, PIPE[0], TWO
  ))
  else $error("ogv_fma_pipe %0d: write reserved outside its bank phase", PIPE);

  a_no_launch_flush :
  assert property (@(posedge clk) disable iff (chk_off) valid |-> !flush)
  else $error("ogv_fma_pipe %0d: step launched in a flush cycle", PIPE);

  a_pass_b_gap :
  assert property (@(posedge clk) disable iff (chk_off) (valid && pass_b) |-> $past(
      valid && (pass_a || pass_b), 2
  ))
  else $error("ogv_fma_pipe %0d: later pass without a pass two cycles before", PIPE);

  a_half_then_whole :
  assert property (@(posedge clk) disable iff (chk_off)
      c1_pass_b && !flush |-> ((c1_half_rd & ~c1_whole) == '0))
  else $error("ogv_fma_pipe %0d: second pass without the whole beat of a half operand", PIPE);

  // The view register is loaded at C0 (a later pass from the hold); it must
  // show what the C1 record shows.
  a_view_valid :
  assert property (@(posedge clk) disable iff (chk_off) view_valid == c1_valid)
  else $error("ogv_fma_pipe %0d: C1 view valid differs from the C1 valid", PIPE);

  a_view_rec :
  assert property (@(posedge clk) disable iff (chk_off) c1_valid |-> (
      (view_wr == rec_wr) && (view_slot == rec_slot) && (view_par == rec_par) &&
      (view_dist == DW'(FMA_WLAT + PASS_GAP * int'(rec_prem) - 1)) &&
      (view_early == rec_early) && (view_half == rec_half)))
  else $error("ogv_fma_pipe %0d: C1 view differs from the C1 record", PIPE);

  // The C2..C8 view is a shift register of its own: it must show what the
  // stage records show (valid and write in every cycle, the fields of a
  // stage that holds a step).
  for (genvar c = 2; c <= NST; c++) begin : g_view_st
    a_view_st_valid :
    assert property (@(posedge clk) disable iff (chk_off)
        (flt_valid[c-1] == st_valid[c]) && (flt_wr[c-1] == st_wr[c]))
    else $error("ogv_fma_pipe %0d: C%0d view valid or write differs from the record", PIPE, c);

    a_view_st_rec :
    assert property (@(posedge clk) disable iff (chk_off) st_valid[c] |-> (
        (flt_slot[c-1] == st_slot[c]) && (flt_par[c-1] == st_par[c]) &&
        (flt_dist[c-1] == st_dist[c]) && (flt_early[c-1] == st_early[c]) &&
        (flt_half[c-1] == st_half[c])))
    else $error("ogv_fma_pipe %0d: C%0d view differs from the stage record", PIPE, c);
  end

  a_perf_beat :
  assert property (@(posedge clk) disable iff (chk_off) perf_beat == (c1_valid && c1_beat))
  else $error("ogv_fma_pipe %0d: beat count differs from the writing C1 first passes", PIPE);

  a_wr_gnt :
  assert property (@(posedge clk) disable iff (chk_off) wr_req && !flush |-> wr_gnt)
  else $error("ogv_fma_pipe %0d: write not granted in its reserved cycle", PIPE);

  // The request leaves the stage record without the flush gate: it may be up
  // in a flush cycle, is never granted then, and is gone after it.
  a_wr_not_in_flush :
  assert property (@(posedge clk) disable iff (chk_off) flush |-> !wr_gnt)
  else $error("ogv_fma_pipe %0d: write granted in a flush cycle", PIPE);

  a_wr_drop_after_flush :
  assert property (@(posedge clk) disable iff (chk_off) flush |=> !wr_req)
  else $error("ogv_fma_pipe %0d: write request after a flush cycle", PIPE);

  a_lane_out :
  assert property (@(posedge clk) disable iff (chk_off) c8_valid |-> (&ln_out_valid))
  else $error("ogv_fma_pipe %0d: stage 8 record without lane result", PIPE);

  a_lane_early :
  assert property (@(posedge clk) disable iff (chk_off)
      (c7_valid && c7_early) |-> (&ln_early_valid))
  else $error("ogv_fma_pipe %0d: early record without lane early result", PIPE);

  a_lc_second :
  assert property (@(posedge clk) disable iff (chk_off) c8_lc_b |-> $past(c8_lc_a || c8_lc_b, 2))
  else $error("ogv_fma_pipe %0d: lane-compare later pass without a pass before it", PIPE);

  a_lc_one_write :
  assert property (@(posedge clk) disable iff (chk_off) (wr_req && wr_lc) |-> c8_lc_b)
  else $error("ogv_fma_pipe %0d: lane-compare beat written outside a later pass", PIPE);

  a_lc_report :
  assert property (@(posedge clk) disable iff (chk_off) lc_rep |-> $past(c8_lc_a || c8_lc_b))
  else $error("ogv_fma_pipe %0d: lane-compare report without a lane-compare pass", PIPE);

endmodule
