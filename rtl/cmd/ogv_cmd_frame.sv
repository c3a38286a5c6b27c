// ogv_cmd_frame: command frame assembly on the s_cmd AXI4-Stream.
// Function : accepts one beat per cycle, keeps the command word and up to two
//            scalar beats, and on the TLAST beat pushes the frame into the
//            command queue, marked malformed when the number of scalar beats
//            differs from the command-stream table (early or late TLAST).
//            Beats past the third of a long frame are consumed and dropped.
// Latency  : the frame is pushed in the cycle its TLAST beat is accepted.
// Handshake: TREADY is high whenever the command queue is not full, so a
//            malformed frame never stalls the stream; while stop_i is high it
//            is low at a command boundary (no beat of a frame taken yet).
module ogv_cmd_frame (
    // clock and reset
    input  logic                clk,
    input  logic                rst_ni,
    // command stream (AXI4-Stream subordinate, 64-bit)
           ogv_axis_if.dst      s_cmd,
    // command queue write side
    input  logic                q_full_i,
    output logic                push_o,
    output ogv_cmd_pkg::frame_t frame_o,
    // quiesce: stop at the next command boundary; at a boundary, no beat now
    input  logic                stop_i,
    output logic                bound_o
);

  import ogv_cmd_pkg::*;

  localparam logic [FRAME_CNT_W-1:0] CNT_SAT = '1;
  localparam logic [FRAME_CNT_W-1:0] CNT_WORD = '0;  // beat 0: the command word

  logic                                          beat;  // a beat is accepted
  logic [   FRAME_CNT_W-1:0]                     cnt_q;  // beats taken so far in this frame
  logic [   FRAME_CNT_W-1:0]                     cnt_d;
  logic [   FRAME_CNT_W-1:0]                     nsc_q;  // scalar beats the command word asks for
  logic [   FRAME_CNT_W-1:0]                     nsc_first;
  logic [ogv_pkg::CMD_W-1:0]                     word_q;
  logic [   MAX_SCALARS-1:0][ogv_pkg::CMD_W-1:0] scalar_q;

  assign s_cmd.tready = !q_full_i && !(stop_i && cnt_q == CNT_WORD);
  assign beat         = s_cmd.tvalid && s_cmd.tready;
  assign nsc_first    = frame_scalars(s_cmd.tdata);

  // Beat position within the frame; saturates so that a long frame stays
  // malformed however many beats it has.
  always_comb begin
    cnt_d = cnt_q;
    if (beat) begin
      if (s_cmd.tlast) cnt_d = '0;
      else if (cnt_q != CNT_SAT) cnt_d = cnt_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q <= cnt_d;
    end
  end

  // Frame payload registers (datapath: enables, no reset).
  always_ff @(posedge clk) begin
    if (beat && cnt_q == CNT_WORD) begin
      word_q <= s_cmd.tdata;
      nsc_q  <= nsc_first;
    end
  end

  for (genvar s = 0; s < MAX_SCALARS; s++) begin : g_scalar
    always_ff @(posedge clk) begin
      if (beat && cnt_q == FRAME_CNT_W'(s + 1)) scalar_q[s] <= s_cmd.tdata;
    end
  end

  // Frame as pushed on the TLAST beat: the current beat completes it. Scalar
  // beats that the frame does not have read as zero.
  always_comb begin
    frame_o.word      = (cnt_q == CNT_WORD) ? s_cmd.tdata : word_q;
    frame_o.malformed = (cnt_q == CNT_WORD) ? (nsc_first != '0) : (cnt_q != nsc_q);
    for (int unsigned s = 0; s < MAX_SCALARS; s++) begin
      if (cnt_q == FRAME_CNT_W'(s + 1)) frame_o.scalar[s] = s_cmd.tdata;
      else if (cnt_q > FRAME_CNT_W'(s + 1)) frame_o.scalar[s] = scalar_q[s];
      else frame_o.scalar[s] = '0;
    end
  end

  assign push_o  = beat && s_cmd.tlast;

  // Command boundary: no beat of a frame has been taken, and none is now.
  assign bound_o = (cnt_q == CNT_WORD) && !beat;

endmodule
