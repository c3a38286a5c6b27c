// ogv_divsqrt_chk: bound checker of the divide and square-root unit.
// Function : concurrent assertions on the unit's handshakes and buffers: a
//            shared-port read not yet granted is held with the same slot
//            (also across a flush), a writeback request with the same payload
//            (also in a flush cycle: never granted then, dropped after it);
//            read events only the cycle after a granted read outside a flush
//            cycle; read and write waits within their bounds; unit queue and
//            context FIFO never pushed full or popped empty; read data taken
//            into the operand buffer only while it is empty, the old value
//            only in B_ROW; lane passes presented only from a valid operand
//            buffer, once per lane, held until taken; lane results held until
//            taken, taken only while collecting, with the back's parity; one
//            completion report at a time, never two cycles in a row, and no
//            residue error of the reporting instruction in its report cycle.
// Latency  : none (checker).
// Handshake: none.
module ogv_divsqrt_chk #(
    parameter int unsigned NL       = 4,
    parameter int unsigned SW       = 7,   // slot width
    parameter int unsigned WW       = 64,  // write payload width
    parameter int unsigned OW       = 16,  // operand buffer position width (beat, pass, parity)
    parameter int unsigned RD_BOUND = 3,   // shared-port wait bound (cycles)
    parameter int unsigned WR_BOUND = 28   // writeback wait bound (cycles)
) (
    input logic                   clk,
    input logic                   rst_ni,
    input logic                   flush,
    // shared read port and read events
    input logic                   rd_req,
    input logic                   rd_gnt,
    input logic [         SW-1:0] rd_slot,
    input logic                   evt_valid,
    input logic                   a_arrive,      // source a data in this cycle
    input logic                   b_arrive,      // source b data in this cycle
    input logic                   old_arrive,    // old destination data in this cycle
    // writeback and completion
    input logic                   wr_req,
    input logic                   wr_gnt,
    input logic [         WW-1:0] wr_payload,
    input logic                   cpl_valid,
    // unit queue and context FIFO
    input logic                   q_push,
    input logic                   q_full,
    input logic                   q_pop,
    input logic                   q_empty,
    input logic                   cx_push,
    input logic                   cx_full,
    input logic                   cx_pop,
    input logic                   cx_empty,
    // sequencer states
    input logic                   fr_busy,       // the front reads an instruction
    input logic                   bk_busy,       // the back is past collecting
    input logic                   bk_row,        // the back waits for the old value
    input logic                   bk_col,        // the back collects results
    input logic                   bk_par,        // the back's instruction parity
    // operand buffer and lane requests
    input logic                   ob_v,
    input logic [         OW-1:0] ob_pos,        // beat, pass and parity of the buffer
    input logic [         NL-1:0] ob_took,
    input logic [         NL-1:0] ln_in_valid,
    input logic [         NL-1:0] ln_in_ready,
    // lane results and residue checks
    input logic [         NL-1:0] ln_out_valid,
    input logic [         NL-1:0] ln_out_ready,
    input logic [NL*64+NL*10-1:0] ln_out_data,   // results and flags
    input logic [         NL-1:0] ln_tag,
    input logic [       2*NL-1:0] ln_res_err,
    input logic [         NL-1:0] ln_err_tag,
    input logic [         NL-1:0] ln_iter        // the lanes' recurrences iterate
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

  // ---------------------------------------------------------------------------
  // Shared read port and writeback
  // ---------------------------------------------------------------------------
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

  // Source data lands only in an empty operand buffer, the old value only
  // while the back waits for it.
  a_src_into_empty :
  assert property (@(posedge clk) disable iff (!rst_ni) (a_arrive || b_arrive) |-> !ob_v)
  else $error("divide unit: source data overwrote a valid operand buffer");

  a_old_in_row :
  assert property (@(posedge clk) disable iff (!rst_ni) old_arrive && !flush |-> bk_row)
  else $error("divide unit: old destination data outside B_ROW");

  // ---------------------------------------------------------------------------
  // Unit queue and context FIFO
  // ---------------------------------------------------------------------------
  a_q_push :
  assert property (@(posedge clk) disable iff (!rst_ni) q_push |-> !q_full)
  else $error("divide unit: unit queue pushed while full");

  a_q_pop :
  assert property (@(posedge clk) disable iff (!rst_ni) q_pop |-> !q_empty)
  else $error("divide unit: unit queue popped while empty");

  a_cx_push :
  assert property (@(posedge clk) disable iff (!rst_ni) cx_push |-> !cx_full && !ob_v)
  else $error("divide unit: instruction started with the context FIFO full or operands held");

  a_cx_pop :
  assert property (@(posedge clk) disable iff (!rst_ni) cx_pop |-> !cx_empty)
  else $error("divide unit: context FIFO popped while empty");

  a_cx_inflight :
  assert property (@(posedge clk) disable iff (!rst_ni) (fr_busy || bk_busy || ob_v) |-> !cx_empty)
  else $error("divide unit: a beat in flight without an instruction context");

  // ---------------------------------------------------------------------------
  // Operand buffer to the lanes
  // ---------------------------------------------------------------------------
  a_pass_from_buffer :
  assert property (@(posedge clk) disable iff (!rst_ni) (ln_in_valid != '0) |-> ob_v)
  else $error("divide unit: lane pass presented from an empty operand buffer");

  a_pass_once :
  assert property (@(posedge clk) disable iff (!rst_ni) (ln_in_valid & ob_took) == '0)
  else $error("divide unit: lane pass presented to a lane that took it");

  a_pass_hold :
  assert property (@(posedge clk) disable iff (!rst_ni) (ln_in_valid & ~ln_in_ready) != '0 &&
      !flush |=> flush || $stable(
      ob_pos
  ))
  else $error("divide unit: untaken lane pass changed");

  for (genvar l = 0; l < NL; l++) begin : g_lane
    a_pass_held :
    assert property (@(posedge clk) disable iff (!rst_ni) ln_in_valid[l] && !ln_in_ready[l] &&
        !flush |=> flush || ln_in_valid[l])
    else $error("divide unit: lane %0d pass withdrawn before it was taken", l);

    a_out_held :
    assert property (@(posedge clk) disable iff (!rst_ni) ln_out_valid[l] && !ln_out_ready[l] |=>
        flush || (ln_out_valid[l] && $stable(
        ln_out_data[64*l+:64]
    ) && $stable(
        ln_out_data[NL*64+10*l+:10]
    ) && $stable(
        ln_tag[l]
    )))
    else $error("divide unit: lane %0d result changed or dropped before it was taken", l);

    a_take_parity :
    assert property (@(posedge clk) disable iff (!rst_ni) ln_out_valid[l] && ln_out_ready[l] |->
        bk_col && (ln_tag[l] == bk_par))
    else $error("divide unit: lane %0d result taken outside collection or of another instr", l);

    a_err_before_cpl :
    assert property (@(posedge clk) disable iff (!rst_ni) (ln_res_err[2*l+:2] != '0) &&
        (ln_err_tag[l] == bk_par) |-> !cpl_valid)
    else $error("divide unit: lane %0d residue error in its instruction's completion cycle", l);
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  a_cpl_once :
  assert property (@(posedge clk) disable iff (!rst_ni) cpl_valid |=> !cpl_valid)
  else $error("divide unit: completion reported in two consecutive cycles");

  a_iter_ctx :
  assert property (@(posedge clk) disable iff (!rst_ni) (ln_iter != '0) |-> !cx_empty)
  else $error("divide unit: a lane iterates with no instruction started");

  a_cpl_ctx :
  assert property (@(posedge clk) disable iff (!rst_ni) cpl_valid |-> !cx_empty)
  else $error("divide unit: completion report without an instruction context");

endmodule
