// ogv_fma_lane_mul: split-mode multiplier and FDOT4 product sum of an FMA lane.
// Function : the shared radix-4 Booth array (one FP64 product, two 32-bit
//            products, or eight FP8 products; S2 partial products and four
//            3:2 levels, internal S2/S3 register, S3 four 3:2 levels and the
//            carry-propagate add), the product of each path (the low 32-bit
//            product at the top of the wide path's 106-bit field, the high one
//            the narrow path's 48 bits), the FDOT4 products and exact
//            fixed-point sum of each half from the array's last rows, and the
//            S3/S4 register of products and sums.
// Latency  : products and sums at S4 (registered at the end of S3, loaded
//            with the S3 valid bit); the FP8 products (residue check tap) are
//            combinational in S3.
// Handshake: none: stage enables from the lane's valid bits.
module ogv_fma_lane_mul (
    input  logic                                                                  clk,
    // S2: valid, beat kind and the array's operands (registered by the formatter block)
    input  logic                                                                  vld_s2_i,
    input  logic                                                                  is_fp64_s2_i,
    input  logic                                                                  dot_s2_i,
    input  logic                           [     ogv_fma_lane_pkg::MC_W-1:0]      mcand_s2_i,
    input  logic                           [     ogv_fma_lane_pkg::NDIG-1:0]      bneg_s2_i,
    input  logic                           [     ogv_fma_lane_pkg::NDIG-1:0]      bone_s2_i,
    input  logic                           [     ogv_fma_lane_pkg::NDIG-1:0]      btwo_s2_i,
    // S3: valid and FDOT4 product positions and signs of each half
    input  logic                                                                  vld_s3_i,
    input  ogv_fma_lane_pkg::dot_sum_ctl_t                                        dsum_w_s3_i,
    input  ogv_fma_lane_pkg::dot_sum_ctl_t                                        dsum_n_s3_i,
    // S3: FP8 products of each half (residue check tap)
    output logic                           [                            3:0][7:0] dprod_w_s3_o,
    output logic                           [                            3:0][7:0] dprod_n_s3_o,
    // S4: path products and FDOT4 carry-save sums (registered)
    output logic                           [2*ogv_fma_lane_pkg::PW_PREC-1:0]      prod_w_s4_o,
    output logic                           [2*ogv_fma_lane_pkg::PN_PREC-1:0]      prod_n_s4_o,
    output logic                           [      ogv_fma_lane_pkg::DRW-1:0]      dr1_w_s4_o,
    output logic                           [      ogv_fma_lane_pkg::DRW-1:0]      dr2_w_s4_o,
    output logic                           [      ogv_fma_lane_pkg::DRW-1:0]      dr1_n_s4_o,
    output logic                           [      ogv_fma_lane_pkg::DRW-1:0]      dr2_n_s4_o
);

  import ogv_fma_lane_pkg::*;

  // ---------------------------------------------------------------------------
  // S2-S3: the array
  // ---------------------------------------------------------------------------
  logic [PROD_W-1:0] prod_s3;
  logic [PROD_W-1:0] rows_s3    [2];
  logic              is_fp64_s3;

  ogv_fma_mul #(
      .NDIG(NDIG),
      .MC_W(MC_W)
  ) u_mul (
      .clk    (clk),
      .en_i   (vld_s2_i),
      .mcand_i(mcand_s2_i),
      .neg_i  (bneg_s2_i),
      .one_i  (bone_s2_i),
      .two_i  (btwo_s2_i),
      .split_i(!is_fp64_s2_i),
      .dot_i  (dot_s2_i),
      .prod_o (prod_s3),
      .rows_o (rows_s3)
  );

  always_ff @(posedge clk) begin
    if (vld_s2_i) is_fp64_s3 <= is_fp64_s2_i;
  end

  // Product per path: FP64 in [105:0]; the low 32-bit product moves to the
  // top of the wide path's 106-bit product field; the high product is the
  // narrow path's 48-bit product.
  logic [2*PW_PREC-1:0] prod_w_s3;
  logic [2*PN_PREC-1:0] prod_n_s3;

  assign prod_w_s3 = is_fp64_s3 ? prod_s3[2*PW_PREC-1:0] :
      {prod_s3[2*PN_PREC-1:0], {(2 * SPLIT_ALIGN) {1'b0}}};
  assign prod_n_s3 = prod_s3[64+:2*PN_PREC];

  // ---------------------------------------------------------------------------
  // S3: FDOT4 products and exact sums of both halves
  // ---------------------------------------------------------------------------
  logic [DRW-1:0] dr1_w_s3;
  logic [DRW-1:0] dr2_w_s3;
  logic [DRW-1:0] dr1_n_s3;
  logic [DRW-1:0] dr2_n_s3;

  ogv_fma_dot_sum #(
      .HALF(0),
      .PW  (PROD_W)
  ) u_dot_sum_w (
      .rows_i(rows_s3),
      .pos_i (dsum_w_s3_i.pos),
      .neg_i (dsum_w_s3_i.neg),
      .prod_o(dprod_w_s3_o),
      .r1_o  (dr1_w_s3),
      .r2_o  (dr2_w_s3)
  );

  ogv_fma_dot_sum #(
      .HALF(1),
      .PW  (PROD_W)
  ) u_dot_sum_n (
      .rows_i(rows_s3),
      .pos_i (dsum_n_s3_i.pos),
      .neg_i (dsum_n_s3_i.neg),
      .prod_o(dprod_n_s3_o),
      .r1_o  (dr1_n_s3),
      .r2_o  (dr2_n_s3)
  );

  // ---------------------------------------------------------------------------
  // S3/S4 register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (vld_s3_i) begin
      prod_w_s4_o <= prod_w_s3;
      prod_n_s4_o <= prod_n_s3;
      dr1_w_s4_o  <= dr1_w_s3;
      dr2_w_s4_o  <= dr2_w_s3;
      dr1_n_s4_o  <= dr1_n_s3;
      dr2_n_s4_o  <= dr2_n_s3;
    end
  end

endmodule
