// ogv_cmd_chk: assertions of the command front end, bound into ogv_cmd.
// Function : checks the s_cmd ready rule (ready exactly while the queue has
//            room, except at a command boundary while the quiesce stop is
//            requested), the command queue against overflow
//            and underflow, the uop handshake (valid and payload held until
//            accepted, except at a flush and at a watchdog machine check of
//            the held uop), that UNIT_NONE uops touch no
//            register, and that each watchdog report is a single pulse.
// Latency  : none (checker only).
// Handshake: none.
module ogv_cmd_chk (
    input logic          clk,
    input logic          rst_ni,
    // command stream and queue
    input logic          s_tvalid,
    input logic          s_tready,
    input logic          q_full,
    input logic          stop,        // quiesce: stop at the next command boundary
    input logic          at_word,     // no beat of a frame taken yet
    input logic          q_empty,
    input logic          q_push,
    input logic          q_pop,
    // uop channel and the held stage
    input logic          uop_valid,
    input logic          uop_ready,
    input logic          out_valid,
    input ogv_pkg::uop_t out_uop,
    input logic          flush,
    // watchdog
    input logic          wdog_valid,
    input logic          wdog_mck     // the held uop becomes MCHECK WATCHDOG
);

  import ogv_pkg::*;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_ni); a_tready_only_full :
  assert property (s_tready == (!q_full && !(stop && at_word)))
  else $error("ogv_cmd: TREADY not as the queue's room and the quiesce stop require");

  a_no_overflow :
  assert property (q_push |-> !q_full)
  else $error("ogv_cmd: push into a full command queue");

  a_no_underflow :
  assert property (q_pop |-> !q_empty)
  else $error("ogv_cmd: pop from an empty command queue");

  a_push_is_beat :
  assert property (q_push |-> s_tvalid && s_tready)
  else $error("ogv_cmd: frame pushed without an accepted beat");

  a_uop_held :
  assert property (out_valid && !(uop_valid && uop_ready) && !flush |=> out_valid)
  else $error("ogv_cmd: uop withdrawn before issue accepted it");

  a_uop_stable :
  assert property (out_valid && !(uop_valid && uop_ready) && !flush && !wdog_mck |=> $stable(
      out_uop
  ))
  else $error("ogv_cmd: uop changed before issue accepted it");

  a_no_valid_at_flush :
  assert property (flush |-> !uop_valid)
  else $error("ogv_cmd: uop offered in the flush cycle");

  a_none_no_regs :
  assert property (uop_valid && out_uop.unit == UNIT_NONE
                   |-> !(out_uop.rd_vd || out_uop.rd_vs1 || out_uop.rd_vs2 || out_uop.wr_vd))
  else $error("ogv_cmd: UNIT_NONE uop with a register access");

  a_unit_ok :
  assert property (uop_valid && out_uop.unit != UNIT_NONE |-> out_uop.pre_status == ST_OK)
  else $error("ogv_cmd: executable uop with a non-OK pre-status");

  a_wdog_pulse :
  assert property (wdog_valid |=> !wdog_valid)
  else $error("ogv_cmd: watchdog report longer than one cycle");

endmodule

bind ogv_cmd ogv_cmd_chk u_cmd_chk (
    .clk       (clk),
    .rst_ni    (rst_ni),
    .s_tvalid  (s_cmd.tvalid),
    .s_tready  (s_cmd.tready),
    .q_full    (q_full),
    .stop      (stop_i),
    .at_word   (u_frame.cnt_q == '0),
    .q_empty   (q_empty),
    .q_push    (q_push),
    .q_pop     (q_pop),
    .uop_valid (uop_o.valid),
    .uop_ready (uop_o.ready),
    .out_valid (out_valid_q),
    .out_uop   (out_uop_q),
    .flush     (ctl.flush),
    .wdog_valid(wdog_fault.valid),
    .wdog_mck  (wdog_mck)
);
