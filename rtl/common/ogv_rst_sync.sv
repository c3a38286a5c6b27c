// ogv_rst_sync: reset synchronizer.
// Function : asserts rst_no asynchronously with rst_ni and releases it
//            synchronously, two clk cycles after rst_ni rises. This is the
//            only cell with an asynchronous reset; every other flop uses
//            rst_no synchronously.
// Latency  : assertion immediate; release after 2 clk rising edges.
// Handshake: none.
module ogv_rst_sync (
    // clock and asynchronous reset in
    input  logic clk,
    input  logic rst_ni,
    // synchronized reset out (active low)
    output logic rst_no
);

  localparam int unsigned STAGES = 2;

  (* async_reg = "true" *) logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

endmodule
