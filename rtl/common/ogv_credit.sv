// ogv_credit: available-credit counter.
// Function : counts credits between 0 and MAX, starting at INIT after reset.
//            take_i consumes one, give_i returns one; both in one cycle leave
//            the count unchanged.
// Latency  : count_o and avail_o reflect takes and gives of earlier cycles.
// Handshake: take_i is legal only while avail_o (count_o > 0); give_i is
//            illegal when it would raise the count above MAX. Illegal requests
//            are dropped (and flagged by the bound checker).
module ogv_credit #(
    parameter  int unsigned MAX   = 8,
    parameter  int unsigned INIT  = MAX,
    localparam int unsigned CNT_W = $clog2(MAX + 1)
) (
    // clock and reset
    input  logic             clk,
    input  logic             rst_ni,
    // credit events
    input  logic             take_i,
    input  logic             give_i,
    // state
    output logic             avail_o,
    output logic [CNT_W-1:0] count_o
);

  localparam logic [CNT_W-1:0] MAX_CNT = CNT_W'(MAX);
  localparam logic [CNT_W-1:0] INIT_CNT = CNT_W'(INIT);

  if (MAX < 1 || INIT > MAX) begin : g_chk
    $fatal(1, "ogv_credit: need MAX >= 1 and INIT <= MAX");
  end

  logic [CNT_W-1:0] cnt_q;
  logic             do_take;
  logic             do_give;

  assign do_take = take_i && (cnt_q != '0);
  assign do_give = give_i && ((cnt_q != MAX_CNT) || do_take);

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      cnt_q <= INIT_CNT;
    end else if (do_take && !do_give) begin
      cnt_q <= cnt_q - 1'b1;
    end else if (do_give && !do_take) begin
      cnt_q <= cnt_q + 1'b1;
    end
  end

  assign avail_o = (cnt_q != '0);
  assign count_o = cnt_q;

endmodule
