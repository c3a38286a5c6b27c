// ogv_misc_cvt_tb: simulation wrapper of ogv_misc_cvt for the converter bench.
// Function : packs the converter's inputs (with its residue injection
//            request and its FP8 side) into one stimulus word and its
//            outputs (with the residue error outputs) into one response word
//            (one write and one read per cycle), and exposes
//            ogv_misc_pkg::CVT_LAT.
//            CONFIG is accepted for the shared unit runner and range-checked.
// Latency  : none added (wiring only); the converter's CVT_LAT applies.
// Handshake: none; stimulus fields are the converter's ports, in_valid in bit 0.
//            inj_i, res_err_o and chk_err_o: misc and convert pipe chapter.
module ogv_misc_cvt_tb #(
    parameter int unsigned CONFIG = 0,
    parameter int unsigned STIM_W = 1 + 3 + 3 + 3 + 2 + 64 + 6 + 3,
    parameter int unsigned RESP_W = 1 + 64 + 10 + 2 + 6
) (
    input  logic              clk,
    input  logic              rst_ni,
    // stimulus: {f8, inj, src, act, rm, dtype, stype, in_valid}
    input  logic [STIM_W-1:0] stim_i,
    // response: {chk_err, res_err, flags, res, out_valid}
    output logic [RESP_W-1:0] resp_o,
    // ogv_misc_pkg::CVT_LAT
    output logic [       7:0] cvt_lat_o
);

  if (CONFIG > 1) begin : g_chk_config
    $fatal(1, "ogv_misc_cvt_tb: CONFIG must be 0 or 1");
  end
  localparam int unsigned TypeW = $bits(ogv_pkg::elem_type_e);
  localparam int unsigned RmW = $bits(ogv_pkg::rm_e);

  localparam int unsigned InjW = $bits(ogv_pkg::res_inj_t);
  localparam int unsigned F8W = $bits(ogv_misc_pkg::cvt_f8_t);
  // residue checkers of the core: three per slot, two slots (misc and convert
  // pipe chapter, Residue checking)
  localparam int unsigned NChk = 6;

  if (STIM_W != 1 + 2 * TypeW + RmW + 2 + 64 + InjW + F8W) begin : g_chk_stim
    $fatal(1, "ogv_misc_cvt_tb: STIM_W does not match the port types");
  end
  if (RESP_W != 1 + 64 + 2 * $bits(ogv_pkg::flags_t) + 2 + NChk) begin : g_chk_resp
    $fatal(1, "ogv_misc_cvt_tb: RESP_W does not match flags_t");
  end

  logic                             in_valid;
  logic                  [     2:0] stype;
  logic                  [     2:0] dtype;
  logic                  [     2:0] rm;
  logic                  [     1:0] act;
  ogv_misc_pkg::cvt_f8_t            f8;
  logic                  [    63:0] src;
  logic                             out_valid;
  logic                  [    63:0] res;
  ogv_pkg::flags_t       [     1:0] flags;
  // The residue ports connect by name (.*). With a core that lacks them the
  // two error nets are undriven: only the residue test reads them, and it
  // fails on the missing ports.
  ogv_pkg::res_inj_t                inj_i;
  wire                   [     1:0] res_err_o;
  wire                   [NChk-1:0] chk_err_o;

  assign {f8, inj_i, src, act, rm, dtype, stype, in_valid} = stim_i;
  assign resp_o = {chk_err_o, res_err_o, flags, res, out_valid};
  assign cvt_lat_o = 8'(ogv_misc_pkg::CVT_LAT);

  ogv_misc_cvt u_cvt (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .stype_i    (ogv_pkg::elem_type_e'(stype)),
      .dtype_i    (ogv_pkg::elem_type_e'(dtype)),
      .rm_i       (ogv_pkg::rm_e'(rm)),
      .f8_i       (f8),
      .act_i      (act),
      .src_i      (src),
      .out_valid_o(out_valid),
      .res_o      (res),
      .flags_o    (flags),
      .*
  );

endmodule
