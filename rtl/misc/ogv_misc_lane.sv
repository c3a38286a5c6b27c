// ogv_misc_lane: short operations of the misc pipe on one 64-bit lane word.
// Function : one FP64, two FP32 or four FP16/BF16 elements (fmt_i) of a_i and
//            b_i through ogv_misc_elem; element e of width w is bits
//            [e*w +: w]; flags_o[e] are its flags (elements beyond the
//            format's count give zero flags).
// Latency  : combinational.
// Handshake: none.
module ogv_misc_lane (
    // operation
    input  ogv_pkg::fp_fmt_e                            fmt_i,
    input  logic             [ogv_pkg::CMD_FUNCT_W-1:0] funct_i,
    // operands
    input  logic             [                    63:0] a_i,
    input  logic             [                    63:0] b_i,
    // result
    output logic             [                    63:0] res_o,
    output ogv_pkg::flags_t  [                     3:0] flags_o
);

  import ogv_pkg::*;

  logic   [63:0]       res64;
  flags_t              fl64;
  logic   [ 1:0][31:0] res32;
  flags_t [ 1:0]       fl32;
  logic   [ 3:0][15:0] res16;
  flags_t [ 3:0]       fl16;

  ogv_misc_elem #(
      .W(64)
  ) u_e64 (
      .fmt_i  (fmt_i),
      .funct_i(funct_i),
      .a_i    (a_i),
      .b_i    (b_i),
      .res_o  (res64),
      .flags_o(fl64)
  );

  for (genvar e = 0; e < 2; e++) begin : g_e32
    ogv_misc_elem #(
        .W(32)
    ) u_e32 (
        .fmt_i  (fmt_i),
        .funct_i(funct_i),
        .a_i    (a_i[32*e+:32]),
        .b_i    (b_i[32*e+:32]),
        .res_o  (res32[e]),
        .flags_o(fl32[e])
    );
  end

  for (genvar e = 0; e < 4; e++) begin : g_e16
    ogv_misc_elem #(
        .W(16)
    ) u_e16 (
        .fmt_i  (fmt_i),
        .funct_i(funct_i),
        .a_i    (a_i[16*e+:16]),
        .b_i    (b_i[16*e+:16]),
        .res_o  (res16[e]),
        .flags_o(fl16[e])
    );
  end

  always_comb begin
    case (fmt_i)
      FMT_FP64: begin
        res_o   = res64;
        flags_o = {{3{NFLAGS'(0)}}, fl64};
      end
      FMT_FP32: begin
        res_o   = res32;
        flags_o = {{2{NFLAGS'(0)}}, fl32};
      end
      default: begin
        res_o   = res16;
        flags_o = fl16;
      end
    endcase
  end

endmodule
