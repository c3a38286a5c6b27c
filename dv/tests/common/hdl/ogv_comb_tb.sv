// ogv_comb_tb: test harness of the combinational common cells.
// Function : SECDED encoder and decoder side by side, ogv_residue15 at widths
//            64, 27 and 4, and ogv_lzc at widths 64, 53 and 1, each with its
//            own flat ports, so one build serves all of their tests.
// Latency  : combinational.
// Handshake: none.
module ogv_comb_tb (
    // SECDED encoder
    input  logic [63:0] enc_data_i,
    output logic [ 7:0] enc_check_o,
    // SECDED decoder
    input  logic [63:0] dec_data_i,
    input  logic [ 7:0] dec_check_i,
    output logic [63:0] dec_data_o,
    output logic        dec_ce_o,
    output logic        dec_ue_o,
    output logic [ 7:0] dec_syndrome_o,
    // residue modulo 15
    input  logic [63:0] res64_data_i,
    output logic [ 3:0] res64_res_o,
    input  logic [26:0] res27_data_i,
    output logic [ 3:0] res27_res_o,
    input  logic [ 3:0] res4_data_i,
    output logic [ 3:0] res4_res_o,
    // leading-zero count
    input  logic [63:0] lzc64_data_i,
    output logic [ 6:0] lzc64_cnt_o,
    output logic        lzc64_zero_o,
    input  logic [52:0] lzc53_data_i,
    output logic [ 5:0] lzc53_cnt_o,
    output logic        lzc53_zero_o,
    input  logic        lzc1_data_i,
    output logic        lzc1_cnt_o,
    output logic        lzc1_zero_o
);

  ogv_secded_enc u_enc (
      .data_i (enc_data_i),
      .check_o(enc_check_o)
  );

  ogv_secded_dec u_dec (
      .data_i    (dec_data_i),
      .check_i   (dec_check_i),
      .data_o    (dec_data_o),
      .ce_o      (dec_ce_o),
      .ue_o      (dec_ue_o),
      .syndrome_o(dec_syndrome_o)
  );

  ogv_residue15 #(
      .WIDTH(64)
  ) u_res64 (
      .data_i(res64_data_i),
      .res_o (res64_res_o)
  );

  ogv_residue15 #(
      .WIDTH(27)
  ) u_res27 (
      .data_i(res27_data_i),
      .res_o (res27_res_o)
  );

  ogv_residue15 #(
      .WIDTH(4)
  ) u_res4 (
      .data_i(res4_data_i),
      .res_o (res4_res_o)
  );

  ogv_lzc #(
      .WIDTH(64)
  ) u_lzc64 (
      .data_i(lzc64_data_i),
      .cnt_o (lzc64_cnt_o),
      .zero_o(lzc64_zero_o)
  );

  ogv_lzc #(
      .WIDTH(53)
  ) u_lzc53 (
      .data_i(lzc53_data_i),
      .cnt_o (lzc53_cnt_o),
      .zero_o(lzc53_zero_o)
  );

  ogv_lzc #(
      .WIDTH(1)
  ) u_lzc1 (
      .data_i(lzc1_data_i),
      .cnt_o (lzc1_cnt_o),
      .zero_o(lzc1_zero_o)
  );

endmodule
