// ogv_fma_res_ctl: residue-check control of one FMA lane.
// Function : holds an armed residue injection (block and sub-datapath) and
//            offers it to that checker until the checker applies it once at
//            an active check; collects the checkers' registered errors of a
//            beat as the beat moves down the lane, so that res_err_o tells,
//            with the lane's result, that a checker mismatched on that beat.
//            Errors are visible one stage after their checker's compare
//            stage: formatter in S3, aligner first stage in S4, multiplier
//            and aligner second stage in S5, adder and LZA in S6, normalizer
//            and every rounder (compared in S6) in S7, with the beat.
// Latency  : res_err_o with the lane's out_valid (S7).
// Handshake: inj_i.valid is a one-cycle request; a new one replaces an armed
//            one that was not applied yet.
module ogv_fma_res_ctl #(
    localparam int unsigned NC = ogv_pkg::FMA_NCHK_SUB,
    localparam int unsigned NL = ogv_pkg::FMA_NCHK_LANE
) (
    input  logic                       clk,
    input  logic                       rst_ni,
    // beat valid per stage: vld_i[k] = a beat in stage k + 1
    input  logic              [   5:2] vld_i,
    // injection request and its application
    input  ogv_pkg::res_inj_t          inj_i,
    input  logic              [NL-1:0] inj_taken_i,
    output logic              [NL-1:0] inj_o,
    // registered checker errors (index sub * NC + checker)
    input  logic              [NL-1:0] err_i,
    // the beat at the lane output had a residue error
    output logic                       res_err_o
);

  import ogv_pkg::*;

  // ---------------------------------------------------------------------------
  // Injection: armed until taken
  // ---------------------------------------------------------------------------
  logic       armed_q;
  res_block_e arm_block_q;
  logic       arm_sub_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) armed_q <= 1'b0;
    else if (inj_i.valid) armed_q <= 1'b1;
    else if (|inj_taken_i) armed_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      arm_block_q <= BLK_FORMAT;
      arm_sub_q   <= 1'b0;
    end else if (inj_i.valid) begin
      arm_block_q <= inj_i.block;
      arm_sub_q   <= inj_i.sub;
    end
  end

  for (genvar i = 0; i < NL; i++) begin : g_inj
    localparam res_block_e BLK = fma_chk_block((i >= NC) ? i - NC : i);
    localparam logic SUB = (i >= NC);
    assign inj_o[i] = armed_q && (arm_block_q == BLK) && (arm_sub_q == SUB);
  end

  // ---------------------------------------------------------------------------
  // Beat error: errors visible in stage k join the beat there
  // ---------------------------------------------------------------------------
  logic [7:3] vis;  // an error of the beat in stage k is visible this cycle
  logic       berr_s4;
  logic       berr_s5;
  logic       berr_s6;
  logic       berr_s7;

  always_comb begin
    vis = '0;
    for (int unsigned i = 0; i < NL; i++) begin
      case (fma_chk_block(
          (i >= NC) ? i - NC : i
      ))
        BLK_FORMAT:          vis[3] = vis[3] | err_i[i];
        BLK_ALIGN:           vis[4] = vis[4] | err_i[i];
        BLK_MUL, BLK_ALIGN2: vis[5] = vis[5] | err_i[i];
        BLK_ADD, BLK_LZA:    vis[6] = vis[6] | err_i[i];
        default:             vis[7] = vis[7] | err_i[i];
      endcase
    end
  end

  // Data registers: loaded with their stage's valid bit, read with out_valid.
  always_ff @(posedge clk) begin
    if (vld_i[2]) berr_s4 <= vis[3];
    if (vld_i[3]) berr_s5 <= berr_s4 | vis[4];
    if (vld_i[4]) berr_s6 <= berr_s5 | vis[5];
    if (vld_i[5]) berr_s7 <= berr_s6 | vis[6];
  end

  assign res_err_o = berr_s7 | vis[7];

endmodule
