// ogv_misc_cvt: converter core of one 64-bit lane (misc and convert pipe).
// Function : converts the active slots of src_i from stype_i to dtype_i with
//            rounding mode rm_i: FP to FP and integer to FP rounded once
//            through ogv_fp_round, FP to integer rounded and saturated (NaN
//            and positive overflow: largest value, negative overflow:
//            smallest, 0 for unsigned, with NV; NX when inexact in range).
//            With f8_i.en the TYP_FP64 side is FP8 (format f8_i.fmt; to FP8
//            the saturation of f8_i.sat). Slot 0 is the whole word (64-bit
//            types) or its low 32, 16 or 8 bits; slot 1 is bits [63:32]
//            ([47:32], [39:32] for 16- and 8-bit types), used only when
//            neither side is a 64-bit type. Inactive or unused slots
//            give zero result and flags; bits above an element are zero.
//            Three residue checkers per slot (rounder, integer-to-FP
//            normalizer, FP-to-integer path); inj_i arms one flip, held until
//            the chosen checker applies it.
// Latency  : ogv_misc_pkg::CVT_LAT = 3 cycles, fully pipelined (stage 1
//            unpack or integer magnitude, stage 2 shift, stage 3 rounding).
//            res_err_o with out_valid_o; chk_err_o one cycle later.
// Handshake: in_valid_i only; out_valid_o is in_valid_i delayed by CVT_LAT.
module ogv_misc_cvt (
    input logic clk,
    input logic rst_ni,
    input logic in_valid_i,  // one conversion (pair) per cycle, fully pipelined
    input ogv_pkg::elem_type_e stype_i,
    input ogv_pkg::elem_type_e dtype_i,
    input ogv_pkg::rm_e rm_i,  // resolved mode (never RM_DYN)
    input ogv_misc_pkg::cvt_f8_t f8_i,  // FP8 side (the type field TYP_FP64)
    input logic [1:0] act_i,  // active slots
    input logic [63:0] src_i,
    output logic out_valid_o,  // in_valid_i delayed by ogv_misc_pkg::CVT_LAT cycles
    output logic [63:0] res_o,
    output ogv_pkg::flags_t [1:0] flags_o,
    // residue checks: injection request of this lane (block BLK_CVT,
    // BLK_CVT_NORM or BLK_CVT_INT, sub = slot)
    input ogv_pkg::res_inj_t inj_i,
    // per slot: a check of the conversion on res_o mismatched (with out_valid_o)
    output logic [1:0] res_err_o,
    // checker errors (index slot * CVT_NCHK_SLOT + k), the cycle after out_valid_o
    output logic [ogv_misc_pkg::CVT_NCHK-1:0] chk_err_o
);

  import ogv_pkg::*;
  import ogv_misc_pkg::*;

  if (CVT_LAT != 3) begin : g_chk
    $fatal(1, "ogv_misc_cvt: the stage structure gives CVT_LAT = 3");
  end

  // Valid bits of the three stages (control state, reset).
  logic [CVT_LAT-1:0] vld_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) vld_q <= '0;
    else vld_q <= {vld_q[CVT_LAT-2:0], in_valid_i};
  end

  assign out_valid_o = vld_q[CVT_LAT-1];

  // Slot 1 only when neither side is a 64-bit type (an FP8 side is 8-bit).
  logic        pair;
  logic [ 1:0] act;
  logic [63:0] res0;
  logic [31:0] res1;
  logic [ 2:0] slot_inj  [2];
  logic [ 2:0] slot_taken[2];
  logic [ 2:0] slot_err  [2];

  assign pair = (side_wlog(stype_i, f8_i.en) != 3'd6) && (side_wlog(dtype_i, f8_i.en) != 3'd6);
  assign act  = {act_i[1] && pair, act_i[0]};

  ogv_misc_cvt_slot #(
      .PREC(53),
      .IW  (64)
  ) u_slot0 (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       ({vld_q, in_valid_i}),
      .stype_i    (stype_i),
      .dtype_i    (dtype_i),
      .rm_i       (rm_i),
      .f8_i       (f8_i),
      .act_i      (act[0]),
      .src_i      (src_i),
      .res_o      (res0),
      .flags_o    (flags_o[0]),
      .inj_i      (slot_inj[0]),
      .inj_taken_o(slot_taken[0]),
      .err_o      (slot_err[0])
  );

  ogv_misc_cvt_slot #(
      .PREC(24),
      .IW  (32)
  ) u_slot1 (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       ({vld_q, in_valid_i}),
      .stype_i    (stype_i),
      .dtype_i    (dtype_i),
      .rm_i       (rm_i),
      .f8_i       (f8_i),
      .act_i      (act[1]),
      .src_i      (src_i[63:32]),
      .res_o      (res1),
      .flags_o    (flags_o[1]),
      .inj_i      (slot_inj[1]),
      .inj_taken_o(slot_taken[1]),
      .err_o      (slot_err[1])
  );

  // Slot 0 results narrower than 64 bits have zeros above their element.
  assign res_o = res0 | {res1, 32'b0};

  // ---------------------------------------------------------------------------
  // Residue injection: one armed flip (block, slot) until its checker applies
  // it; a new request replaces it. Control state, reset.
  // ---------------------------------------------------------------------------
  logic       armed_q;
  res_block_e arm_block_q;
  logic       arm_sub_q;
  logic       taken;

  assign taken = (slot_taken[0] != '0) || (slot_taken[1] != '0);

  always_ff @(posedge clk) begin
    if (!rst_ni) armed_q <= 1'b0;
    else if (inj_i.valid) armed_q <= 1'b1;
    else if (taken) armed_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      arm_block_q <= BLK_CVT;
      arm_sub_q   <= 1'b0;
    end else if (inj_i.valid) begin
      arm_block_q <= inj_i.block;
      arm_sub_q   <= inj_i.sub;
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < CVT_NCHK_SLOT; k++) begin
        slot_inj[s][k] = armed_q && (arm_sub_q == 1'(s)) && (arm_block_q == cvt_chk_block(k));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Errors: per slot with out_valid_o (to the unit's gather stage), and per
  // checker registered (the report to the safety manager)
  // ---------------------------------------------------------------------------
  logic [CVT_NCHK-1:0] chk_err;
  logic [CVT_NCHK-1:0] chk_err_q;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < CVT_NCHK_SLOT; k++) begin
        chk_err[s*CVT_NCHK_SLOT+k] = out_valid_o && slot_err[s][k];
      end
    end
  end

  assign res_err_o = {chk_err[CVT_NCHK-1-:CVT_NCHK_SLOT] != '0, chk_err[CVT_NCHK_SLOT-1:0] != '0};

  always_ff @(posedge clk) begin
    if (!rst_ni) chk_err_q <= '0;
    else chk_err_q <= chk_err;
  end

  assign chk_err_o = chk_err_q;

endmodule
