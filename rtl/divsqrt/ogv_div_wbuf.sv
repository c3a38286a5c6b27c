// ogv_div_wbuf: write buffer of the divide and square-root unit.
// Function : holds the lanes' results and flags of one destination beat (both
//            passes of an FP16/BF16 beat: pass p fills the 16-bit element p
//            of each 32-bit half), and forms from it the beat's write: data
//            merged per 16-bit chunk with the old destination word (elements
//            at or past VL keep their old value), the lane write enables
//            (a lane word holding an element below VL), whether the beat is
//            partial (needs the old word), the OR of the beat's flags and its
//            lowest element whose flags meet the trap enables.
// Latency  : results taken with take_i are visible from the next cycle; the
//            outputs are combinational from the registers and the inputs.
// Handshake: none (the unit's back sequencer takes a lane's result when
//            take_i is high for that lane).
module ogv_div_wbuf #(
    parameter int unsigned NL = 4
) (
    input  logic                                             clk,
    // the back's instruction and beat
    input  ogv_pkg::fp_fmt_e                                 fmt_i,
    input  logic             [ogv_pkg::GRP_BEAT_W-1:0]       j_i,
    input  logic             [      ogv_pkg::VL_W-1:0]       vl_i,
    input  ogv_pkg::flags_t                                  trap_en_i,
    // lane results of the current pass
    input  logic                                             pass_i,
    input  logic             [                 NL-1:0]       take_i,
    input  logic             [                 NL-1:0][63:0] res_i,
    input  ogv_pkg::flags_t  [                 NL-1:0][ 1:0] flags_i,
    // old destination word (partial beats)
    input  logic             [              64*NL-1:0]       old_i,
    // write of the beat
    output logic             [              64*NL-1:0]       wdata_o,
    output logic             [                 NL-1:0]       lane_we_o,
    output logic                                             need_merge_o,
    // flags of the beat
    output ogv_pkg::flags_t                                  flags_o,
    output logic                                             trap_o,
    output logic             [ogv_pkg::ELEM_IDX_W-1:0]       elem_o
);

  import ogv_pkg::*;
  import ogv_div_pkg::*;

  if (NL < 1 || NL > MAX_LANES) begin : g_chk
    $fatal(1, "ogv_div_wbuf: NL out of range");
  end

  logic   [NL-1:0][63:0]      res_q;
  flags_t [NL-1:0][ 1:0][1:0] fl_q;  // [lane][pass][half]
  logic                       two_pass;

  assign two_pass = is_two_pass(fmt_i);

  for (genvar l = 0; l < NL; l++) begin : g_lane
    always_ff @(posedge clk) begin
      if (take_i[l]) begin
        fl_q[l][pass_i] <= flags_i[l];
        if (two_pass) begin
          for (int h = 0; h < 2; h++) begin
            res_q[l][32*h+16*int'(pass_i)+:16] <= res_i[l][32*h+:16];
          end
        end else begin
          res_q[l] <= res_i[l];
        end
      end
    end
  end

  // Chunks below VL take the result, the others the old word.
  logic [NL-1:0][3:0] chunk_act;

  always_comb begin
    need_merge_o = 1'b0;
    for (int l = 0; l < NL; l++) begin
      for (int c = 0; c < 4; c++) begin
        chunk_act[l][c]        = chunk_elem(fmt_i, j_i, NL, l, c) < ELEM_IDX_W'(vl_i);
        wdata_o[64*l+16*c+:16] = chunk_act[l][c] ? res_q[l][16*c+:16] : old_i[64*l+16*c+:16];
      end
      lane_we_o[l] = |chunk_act[l];
      if (lane_we_o[l] && !(&chunk_act[l])) need_merge_o = 1'b1;
    end
  end

  // Elements in (lane, half, pass) order have increasing indices; the flags
  // of pass 1 count only for two-pass formats.
  always_comb begin
    flags_o = '0;
    trap_o  = 1'b0;
    elem_o  = '0;
    for (int l = 0; l < NL; l++) begin
      for (int h = 0; h < 2; h++) begin
        for (int p = 0; p < 2; p++) begin
          if (p == 0 || two_pass) begin
            flags_o = flags_o | fl_q[l][p][h];
            if (!trap_o && ((fl_q[l][p][h] & trap_en_i) != '0)) begin
              trap_o = 1'b1;
              elem_o = lane_elem(fmt_i, j_i, NL, l, h, 1'(p));
            end
          end
        end
      end
    end
  end

endmodule
