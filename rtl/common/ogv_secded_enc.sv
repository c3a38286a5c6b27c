// ogv_secded_enc: (72,64) SECDED encoder.
// Function : check_o[j] is the XOR of the data bits whose code column has bit
//            j set (ogv_common_pkg::secded_col: odd-weight Hsiao columns).
// Latency  : combinational (an XOR tree of at most 27 inputs per check bit).
// Handshake: none.
module ogv_secded_enc (
    // data word
    input  logic [63:0] data_i,
    // check bits
    output logic [ 7:0] check_o
);

  localparam int unsigned CW = ogv_common_pkg::SECDED_CHECK_W;

  for (genvar j = 0; j < CW; j++) begin : g_check
    localparam logic [63:0] ROW = ogv_common_pkg::secded_row(j);
    assign check_o[j] = ^(data_i & ROW);
  end

endmodule
