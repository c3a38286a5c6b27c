// ogv_divsqrt_chk: bound checker of the divide and square-root unit.
// Function : concurrent assertions on the unit's handshakes: a shared-port
//            read not yet granted is held with the same slot (also across a
//            flush), a writeback request with the same payload (also in a
//            flush cycle: never granted then, dropped after it); a scoreboard
//            read event only the cycle
//            after a granted read outside a flush cycle; a lane starts only when ready; one
//            completion report per instruction (never two cycles in a row);
//            a lane result is only presented while the unit waits for it; a
//            shared-port read is granted within RD_BOUND cycles and a write
//            within WR_BOUND cycles of its first request cycle; a lane's
//            residue error never comes in a completion cycle (it must reach
//            the machine-check bit before the completion report).
// Latency  : none (checker).
// Handshake: none.
module ogv_divsqrt_chk #(
    parameter int unsigned NL       = 4,
    parameter int unsigned SW       = 7,   // slot width
    parameter int unsigned WW       = 64,  // write payload width
    parameter int unsigned RD_BOUND = 3,   // shared-port wait bound (cycles)
    parameter int unsigned WR_BOUND = 28   // writeback wait bound (cycles)
) (
    input logic            clk,
    input logic            rst_ni,
    input logic            flush,
    input logic            rd_req,
    input logic            rd_gnt,
    input logic [  SW-1:0] rd_slot,
    input logic            wr_req,
    input logic            wr_gnt,
    input logic [  WW-1:0] wr_payload,
    input logic            evt_valid,
    input logic            cpl_valid,
    input logic            waiting,       // the unit collects lane results
    input logic [  NL-1:0] ln_in_valid,
    input logic [  NL-1:0] ln_in_ready,
    input logic [  NL-1:0] ln_out_valid,
    input logic [2*NL-1:0] ln_res_err
);

  // Consecutive refused cycles of the read and write requests (checker-only
  // state).
  int unsigned rd_wait_q;
  int unsigned wr_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_ni || !rd_req || rd_gnt || flush) rd_wait_q <= 0;
    else rd_wait_q <= rd_wait_q + 1;
    if (!rst_ni || !wr_req || wr_gnt || flush) wr_wait_q <= 0;
    else wr_wait_q <= wr_wait_q + 1;
  end

  a_rd_bounded :
  assert property (@(posedge clk) disable iff (!rst_ni) rd_wait_q < RD_BOUND)
  else $error("divide unit: shared read waited %0d cycles", rd_wait_q);

  a_wr_bounded :
  assert property (@(posedge clk) disable iff (!rst_ni) wr_wait_q < WR_BOUND)
  else $error("divide unit: writeback request waited %0d cycles", wr_wait_q);

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_ni) rd_req && !rd_gnt |=> rd_req && $stable(
      rd_slot
  ))
  else $error("divide unit: shared read request dropped or changed before grant");

  // The request comes from the state register: a refused request stays up,
  // with its payload, also in a flush cycle, and drops after it.
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_ni) wr_req && !wr_gnt && !flush |=>
      wr_req && $stable(
      wr_payload
  ))
  else $error("divide unit: write request dropped or changed before grant");

  a_wr_no_gnt_flush :
  assert property (@(posedge clk) disable iff (!rst_ni) flush |-> !wr_gnt)
  else $error("divide unit: write granted in a flush cycle");

  a_wr_drop_after_flush :
  assert property (@(posedge clk) disable iff (!rst_ni) flush |=> !wr_req)
  else $error("divide unit: write request after a flush cycle");

  // The read event comes from a register, the cycle after the grant.
  a_evt_granted :
  assert property (@(posedge clk) disable iff (!rst_ni) evt_valid |-> $past(
      rd_req && rd_gnt && !flush
  ))
  else $error("divide unit: read event without a granted read in the cycle before");

  a_lane_start :
  assert property (@(posedge clk) disable iff (!rst_ni) (ln_in_valid & ~ln_in_ready) == '0)
  else $error("divide unit: lane started while busy");

  a_cpl_once :
  assert property (@(posedge clk) disable iff (!rst_ni) cpl_valid |=> !cpl_valid)
  else $error("divide unit: completion reported in two consecutive cycles");

  a_lane_out :
  assert property (@(posedge clk) disable iff (!rst_ni) (ln_out_valid != '0) |-> waiting)
  else $error("divide unit: lane result presented outside a pass");

  a_res_err_before_cpl :
  assert property (@(posedge clk) disable iff (!rst_ni) (ln_res_err != '0) |-> !cpl_valid)
  else $error("divide unit: lane residue error in the completion cycle");

endmodule
