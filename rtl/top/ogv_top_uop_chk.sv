// ogv_top_uop_chk: boundary checker of the front end's uop channel into the
// issue unit (bound into ogv_top by ogv_top_bnd_bind).
// Function : models the occupancy of the issue unit's two-entry issue
//            register from the handshakes alone: a uop accepted on uop_i
//            enters it, the allocation handshake (every issued uop allocates
//            a completion-queue entry) leaves it; a flush rewrites the held
//            uops, which still allocate. Asserts: occupancy at most two; an
//            allocation only from a held uop, oldest first (sequence
//            number), none in a flush cycle; no uop offered in a flush
//            cycle (the front end's rule, which keeps a handshake an
//            entry); uop_i.ready is exactly "occupancy below two", low for
//            a legal CLRTRAP while a uop is held (the CLRTRAP enters an
//            empty register only).
// Latency  : none (checker only); expected state registered, compared in
//            the next cycle.
// Handshake: observes uop_i (valid/ready) and alloc (valid/ready).
module ogv_top_uop_chk (
    // clock, reset, commit broadcast
    input logic                                            clk,
    input logic                                            rst_ni,
    input logic                                            flush,
    // front end -> issue
    input logic                                            uop_valid,
    input logic                                            uop_ready,
    input ogv_pkg::cmd_class_e                             uop_cls,
    input logic                 [ogv_pkg::CMD_FUNCT_W-1:0] uop_funct,
    input ogv_pkg::rsp_status_e                            uop_pre_status,
    input logic                 [      ogv_pkg::SEQ_W-1:0] uop_seq,
    // issue -> commit allocation
    input logic                                            alloc_valid,
    input logic                                            alloc_ready,
    input logic                 [      ogv_pkg::SEQ_W-1:0] alloc_seq
);

  import ogv_pkg::*;

  localparam int unsigned DEPTH = 2;  // entries of the issue register

  // Checks start with the first reset (random initial state before it).
  logic rst_seen_q;
  logic chk_off;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  assign chk_off = !rst_ni || !rst_seen_q;

  logic take_in;  // uop accepted from the front end
  logic take_out;  // uop issued (allocated)
  logic clrtrap;  // the presented uop is a legal CLRTRAP
  logic exp_ready;
  logic [1:0] occ_q;  // modelled occupancy (checker-only state)
  logic [1:0] occ_d;
  logic [SEQ_W-1:0] seq_q[DEPTH];  // sequence numbers held, oldest first
  logic [SEQ_W-1:0] head_seq;

  assign take_in = uop_valid && uop_ready;
  assign take_out = alloc_valid && alloc_ready;
  assign clrtrap = (uop_cls == CLS_CFG) && (uop_funct == CMD_FUNCT_W'(CFG_CLRTRAP)) &&
      (uop_pre_status == ST_OK);
  assign exp_ready = (occ_q < 2'(DEPTH)) && !(clrtrap && (occ_q != 2'd0));
  assign occ_d = occ_q + 2'(take_in) - 2'(take_out);
  assign head_seq = seq_q[0];

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      occ_q <= '0;
    end else begin
      occ_q <= occ_d;
    end
  end

  // Held sequence numbers: a two-entry queue in handshake order.
  always_ff @(posedge clk) begin
    if (take_out) begin
      seq_q[0] <= seq_q[1];
    end
    if (take_in) begin
      if (occ_q == 2'd0 || (occ_q == 2'd1 && take_out)) seq_q[0] <= uop_seq;
      else seq_q[1] <= uop_seq;
    end
  end

  a_occ_max :
  assert property (@(posedge clk) disable iff (chk_off) occ_q <= 2'(DEPTH))
  else $error("ogv_top: issue register holds %0d uops (two entries)", occ_q);

  a_ready_occ :
  assert property (@(posedge clk) disable iff (chk_off) uop_ready == exp_ready)
  else
    $error(
        "ogv_top: uop_i.ready %0d with %0d uops held (CLRTRAP %0d), expected %0d",
        uop_ready,
        occ_q,
        clrtrap,
        exp_ready
    );

  a_issue_held :
  assert property (@(posedge clk) disable iff (chk_off) take_out |-> (occ_q != 2'd0))
  else $error("ogv_top: allocation with the issue register empty");

  a_issue_order :
  assert property (@(posedge clk) disable iff (chk_off) take_out && (occ_q != 2'd0) |->
      (alloc_seq == head_seq))
  else $error("ogv_top: allocation of sequence %0d, oldest held uop %0d", alloc_seq, head_seq);

  a_no_offer_in_flush :
  assert property (@(posedge clk) disable iff (chk_off) flush |-> !uop_valid)
  else $error("ogv_top: uop offered to issue in a flush cycle");

  a_no_issue_in_flush :
  assert property (@(posedge clk) disable iff (chk_off) flush |-> !take_out)
  else $error("ogv_top: allocation in a flush cycle");

endmodule
