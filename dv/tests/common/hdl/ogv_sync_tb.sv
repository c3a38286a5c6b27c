// ogv_sync_tb: test harness of the clock-crossing cells.
// Function : one ogv_sync_bit (src level into dst), one ogv_sync_pulse and
//            one 16-bit ogv_sync_handshake from src_clk to dst_clk, with a
//            reset synchronizer per domain and a clock gate on dst_clk.
// Latency  : as the cells.
// Handshake: as the cells.
module ogv_sync_tb (
    // source domain
    input  logic        src_clk,
    input  logic        src_arst_ni,
    input  logic        src_level_i,
    input  logic        src_pulse_i,
    input  logic        src_valid_i,
    output logic        src_ready_o,
    input  logic [15:0] src_data_i,
    output logic        src_rst_no,
    // destination domain
    input  logic        dst_clk,
    input  logic        dst_arst_ni,
    output logic        dst_level_o,
    output logic        dst_pulse_o,
    output logic        dst_valid_o,
    output logic [15:0] dst_data_o,
    output logic        dst_rst_no,
    // clock gate on the destination clock
    input  logic        gate_en_i,
    input  logic        gate_test_en_i,
    output logic        gated_clk_o
);

  ogv_rst_sync u_src_rst (
      .clk   (src_clk),
      .rst_ni(src_arst_ni),
      .rst_no(src_rst_no)
  );

  ogv_rst_sync u_dst_rst (
      .clk   (dst_clk),
      .rst_ni(dst_arst_ni),
      .rst_no(dst_rst_no)
  );

  ogv_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_bit (
      .clk   (dst_clk),
      .rst_ni(dst_rst_no),
      .d_i   (src_level_i),
      .q_o   (dst_level_o)
  );

  ogv_sync_pulse u_pulse (
      .src_clk   (src_clk),
      .src_rst_ni(src_rst_no),
      .pulse_i   (src_pulse_i),
      .dst_clk   (dst_clk),
      .dst_rst_ni(dst_rst_no),
      .pulse_o   (dst_pulse_o)
  );

  ogv_sync_handshake #(
      .WIDTH(16)
  ) u_hs (
      .src_clk    (src_clk),
      .src_rst_ni (src_rst_no),
      .src_valid_i(src_valid_i),
      .src_ready_o(src_ready_o),
      .src_data_i (src_data_i),
      .dst_clk    (dst_clk),
      .dst_rst_ni (dst_rst_no),
      .dst_valid_o(dst_valid_o),
      .dst_data_o (dst_data_o)
  );

  ogv_clk_gate u_gate (
      .clk_i    (dst_clk),
      .en_i     (gate_en_i),
      .test_en_i(gate_test_en_i),
      .clk_o    (gated_clk_o)
  );

endmodule
