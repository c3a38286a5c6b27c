// ogv_sync_pulse: single-cycle pulse crossing between two unrelated clocks.
// Function : pulse_i toggles a source-domain level; ogv_sync_bit carries it to
//            the destination, where an edge detector emits one pulse per
//            toggle.
// Latency  : pulse_o (synchronizer output XOR its registered copy) is high
//            for one dst_clk cycle from the second dst_clk edge after the
//            src_clk edge that takes pulse_i (one edge more when the first
//            synchronizer flop resolves late).
// Handshake: none. Pulses closer than three destination cycles plus one
//            source cycle merge; the sender keeps them further apart. The
//            toggles reset to 0: reset both sides together.
module ogv_sync_pulse (
    // source domain
    input  logic src_clk,
    input  logic src_rst_ni,
    input  logic pulse_i,
    // destination domain
    input  logic dst_clk,
    input  logic dst_rst_ni,
    output logic pulse_o
);

  logic src_toggle_q;
  logic dst_toggle;
  logic dst_toggle_q;

  always_ff @(posedge src_clk) begin
    if (!src_rst_ni) begin
      src_toggle_q <= 1'b0;
    end else if (pulse_i) begin
      src_toggle_q <= !src_toggle_q;
    end
  end

  ogv_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_sync (
      .clk   (dst_clk),
      .rst_ni(dst_rst_ni),
      .d_i   (src_toggle_q),
      .q_o   (dst_toggle)
  );

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_ni) begin
      dst_toggle_q <= 1'b0;
    end else begin
      dst_toggle_q <= dst_toggle;
    end
  end

  assign pulse_o = dst_toggle ^ dst_toggle_q;

endmodule
