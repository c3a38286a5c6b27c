// ogv_sync_handshake: multi-bit transfer between two unrelated clocks.
// Function : two-phase request/acknowledge. The source registers the word and
//            toggles a request level; the destination, on seeing the toggle
//            through ogv_sync_bit, captures the word (stable since the source
//            holds it until the acknowledge returns), pulses dst_valid_o and
//            returns the request level as acknowledge.
// Latency  : dst_valid_o 3 to 4 dst_clk cycles after the accepted transfer;
//            src_ready_o again 2 to 3 src_clk cycles after that.
// Handshake: a transfer starts when src_valid_i and src_ready_o are high;
//            dst_valid_o is a one-cycle pulse and dst_data_o holds the word
//            until the next transfer.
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

  // source domain
  logic             src_req_q;
  logic             src_ack;
  logic [WIDTH-1:0] src_data_q;
  // destination domain
  logic             dst_req;
  logic             dst_ack_q;
  logic             dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;
  logic             dst_new;

  assign src_ready_o = (src_req_q == src_ack);

  always_ff @(posedge src_clk) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_valid_i && src_ready_o) begin
      src_req_q <= !src_req_q;
    end
  end

  // Held stable from the request toggle until the acknowledge returns.
  always_ff @(posedge src_clk) begin
    if (src_valid_i && src_ready_o) src_data_q <= src_data_i;
  end

  ogv_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_req_sync (
      .clk   (dst_clk),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req)
  );

  assign dst_new = (dst_req != dst_ack_q);

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_ni) begin
      dst_ack_q   <= 1'b0;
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
      .RESET_VAL(1'b0)
  ) u_ack_sync (
      .clk   (src_clk),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack)
  );

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

endmodule
