// ogv_secded_dec: (72,64) SECDED decoder and corrector.
// Function : syndrome_o = recomputed check bits XOR check_i. Zero: clean. Equal
//            to a data bit's column: that bit is flipped (ce_o). Equal to a
//            check bit's column (one bit set): data is correct (ce_o). Any
//            other value (even weight: double error; odd, unused: multiple
//            error): ue_o, data passed through uncorrected.
// Latency  : combinational.
// Handshake: none.
module ogv_secded_dec (
    // code word
    input  logic [63:0] data_i,
    input  logic [ 7:0] check_i,
    // corrected data and status
    output logic [63:0] data_o,
    output logic        ce_o,
    output logic        ue_o,
    output logic [ 7:0] syndrome_o
);

  localparam int unsigned DW = ogv_common_pkg::SECDED_DATA_W;

  logic [   7:0] recomputed;
  logic [DW-1:0] flip;
  logic          data_err;
  logic          check_err;

  ogv_secded_enc u_enc (
      .data_i (data_i),
      .check_o(recomputed)
  );

  assign syndrome_o = recomputed ^ check_i;

  for (genvar i = 0; i < DW; i++) begin : g_flip
    localparam logic [7:0] COL = ogv_common_pkg::secded_col(i);
    assign flip[i] = (syndrome_o == COL);
  end

  assign data_err  = |flip;
  assign check_err = (syndrome_o != '0) && ((syndrome_o & (syndrome_o - 1'b1)) == '0);
  assign data_o    = data_i ^ flip;
  assign ce_o      = data_err || check_err;
  assign ue_o      = (syndrome_o != '0) && !ce_o;

endmodule
