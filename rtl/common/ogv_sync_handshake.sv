// ogv_sync_handshake: multi-bit transfer between two unrelated clocks.
// Function : four-phase request/acknowledge. The source registers the word and
//            raises the request; the destination, on seeing it high through
//            ogv_sync_bit, captures the word, pulses dst_valid_o and raises
//            the acknowledge; the source then drops the request and the
//            destination the acknowledge. Each side's reset puts it in the
//            acknowledged phase (the source takes the acknowledge as high, the
//            destination the request as high and taken), so a side acts only
//            on a level it has seen low since its reset: a reset of one side
//            with no transfer pending neither captures nor delivers a word.
// Latency  : dst_valid_o high for one dst_clk cycle from the third dst_clk
//            edge after the src_clk edge that accepts the transfer;
//            src_ready_o high again from the 2nd src_clk edge after the 3rd
//            dst_clk edge after the 3rd src_clk edge after that dst_clk edge
//            (one edge more wherever a synchronizer resolves late).
// Handshake: a transfer starts when src_valid_i and src_ready_o are high;
//            dst_valid_o is a one-cycle pulse and dst_data_o holds the word
//            until the next transfer. src_ready_o is low in the source's reset
//            and while the acknowledge is seen high.
module ogv_sync_handshake #(
    parameter int unsigned WIDTH = 32
) (
    // source domain
    input  logic             src_clk,
    input  logic             src_rst_ni,
    input  logic             src_valid_i,
    output logic             src_ready_o,
    input  logic [WIDTH-1:0] src_data_i,
    // destination domain
    input  logic             dst_clk,
    input  logic             dst_rst_ni,
    output logic             dst_valid_o,
    output logic [WIDTH-1:0] dst_data_o
);

  if (WIDTH < 1) begin : g_chk
    $fatal(1, "ogv_sync_handshake: WIDTH must be at least 1");
  end

  // Reset phase of each side: acknowledged (request and acknowledge taken high).
  localparam bit ACKED = 1'b1;

  // source domain
  logic             src_req_q;
  logic             src_ack;
  logic             src_take;
  logic [WIDTH-1:0] src_data_q;
  // destination domain
  logic             dst_req;
  logic             dst_ack_q;
  logic             dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;
  logic             dst_new;

  // Ready only in the idle phase: request low and acknowledge seen low.
  assign src_ready_o = !src_req_q && !src_ack;
  assign src_take    = src_valid_i && src_ready_o;

  // Raised on an accepted transfer, dropped once the acknowledge is seen high.
  always_ff @(posedge src_clk) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_take) begin
      src_req_q <= 1'b1;
    end else if (src_ack) begin
      src_req_q <= 1'b0;
    end
  end

  // Held stable from the request until the acknowledge is seen low again.
  always_ff @(posedge src_clk) begin
    if (src_take) src_data_q <= src_data_i;
  end

  ogv_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(ACKED)
  ) u_req_sync (
      .clk   (dst_clk),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req)
  );

  // A new transfer is a request seen high after the acknowledge was low.
  assign dst_new = dst_req && !dst_ack_q;

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_ni) begin
      dst_ack_q   <= ACKED;
      dst_valid_q <= 1'b0;
    end else begin
      dst_ack_q   <= dst_req;
      dst_valid_q <= dst_new;
    end
  end

  // Captured from the source register, which is stable while dst_new is high.
  always_ff @(posedge dst_clk) begin
    if (dst_new) dst_data_q <= src_data_q;
  end

  ogv_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(ACKED)
  ) u_ack_sync (
      .clk   (src_clk),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack)
  );

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

endmodule
