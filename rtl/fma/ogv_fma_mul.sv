// ogv_fma_mul: split-mode radix-4 Booth multiplier over stages S2 and S3.
// Function : one 53x53 array (multiplicand field 56 bits, multiplier field 58
//            bits, 29 Booth digits recoded in S1): prod_o = mcand * mplier for
//            FP64; in split mode (split_i) two independent 24x24 products,
//            low in prod_o[47:0] and high in prod_o[111:64], the high and low
//            halves of each partial product suppressed separately. S2: partial
//            products and four 3:2 levels (30 rows to 7); register; S3: four
//            3:2 levels (7 to 2) and the parallel-prefix carry-propagate add,
//            with the carry into bit 64 killed in split mode. FDOT4 mode
//            (dot_i, with split_i): eight 4x4 products in 12-bit slots at
//            64h + 12m (ogv_fma_mul_pp), the carry into every slot killed in
//            the tree; the tree's last two rows (rows_o, S3) carry them to
//            the FDOT4 sum, which adds each slot itself.
// Latency  : one register (S2/S3 boundary) loaded when en_i is high; prod_o
//            is combinational from that register (registered by the lane).
// Handshake: none (fixed latency, never stalls).
module ogv_fma_mul #(
    parameter  int unsigned NDIG = 29,
    parameter  int unsigned MC_W = 56,
    localparam int unsigned PW   = 116
) (
    input  logic            clk,
    // S2 operands (Booth digits from S1)
    input  logic            en_i,
    input  logic [MC_W-1:0] mcand_i,
    input  logic [NDIG-1:0] neg_i,
    input  logic [NDIG-1:0] one_i,
    input  logic [NDIG-1:0] two_i,
    input  logic            split_i,
    input  logic            dot_i,
    // S3 product; the final carry-save rows (FDOT4 products)
    output logic [  PW-1:0] prod_o,
    output logic [  PW-1:0] rows_o [2]
);

  localparam int unsigned SPLIT_POS = 64;
  localparam int unsigned NROW = NDIG + 1;
  localparam int unsigned NMID = 7;  // rows held at the S2/S3 boundary

  logic [PW-1:0] rows            [NROW];
  logic [PW-1:0] mid_d           [NMID];
  logic [PW-1:0] mid_q           [NMID];
  logic          split_q;
  logic          dot_q;
  logic [PW-1:0] fin             [   2];
  logic [PW-1:0] kill_s2;
  logic [PW-1:0] kill_s3;
  logic [PW-1:0] cpa_kill;
  logic [PW-1:0] cpa_inc_unused;
  logic          cpa_cout_unused;

  // FDOT4 slots start every 12 bits from 0 and from SPLIT_POS.
  localparam logic [PW-1:0] DOT_KILL = (PW'(1) << 12) | (PW'(1) << 24) | (PW'(1) << 36) |
      (PW'(1) << (SPLIT_POS + 12)) | (PW'(1) << (SPLIT_POS + 24)) | (PW'(1) << (SPLIT_POS + 36));

  assign kill_s2  = (PW'(split_i) << SPLIT_POS) | (dot_i ? DOT_KILL : '0);
  assign kill_s3  = (PW'(split_q) << SPLIT_POS) | (dot_q ? DOT_KILL : '0);
  assign cpa_kill = PW'(split_q) << (SPLIT_POS - 1);

  ogv_fma_mul_pp #(
      .NDIG     (NDIG),
      .MC_W     (MC_W),
      .PW       (PW),
      .SPLIT_POS(SPLIT_POS),
      .SPLIT_DIG(16)
  ) u_pp (
      .mcand_i(mcand_i),
      .neg_i  (neg_i),
      .one_i  (one_i),
      .two_i  (two_i),
      .split_i(split_i),
      .dot_i  (dot_i),
      .rows_o (rows)
  );

  ogv_fma_csa_tree #(
      .W   (PW),
      .NIN (NROW),
      .NOUT(NMID)
  ) u_tree_s2 (
      .rows_i    (rows),
      .cin_kill_i(kill_s2),
      .rows_o    (mid_d)
  );

  always_ff @(posedge clk) begin
    if (en_i) begin
      mid_q   <= mid_d;
      split_q <= split_i;
      dot_q   <= dot_i;
    end
  end

  ogv_fma_csa_tree #(
      .W   (PW),
      .NIN (NMID),
      .NOUT(2)
  ) u_tree_s3 (
      .rows_i    (mid_q),
      .cin_kill_i(kill_s3),
      .rows_o    (fin)
  );

  ogv_fp_add_pp #(
      .WIDTH(PW)
  ) u_cpa (
      .a_i      (fin[0]),
      .b_i      (fin[1]),
      .kill_i   (cpa_kill),
      .sum_o    (prod_o),
      .sum_inc_o(cpa_inc_unused),
      .cout_o   (cpa_cout_unused)
  );

  assign rows_o = fin;

endmodule
