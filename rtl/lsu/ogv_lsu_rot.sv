// ogv_lsu_rot: byte realigner of the load-store unit.
// Function : selects NBYTES consecutive bytes from two concatenated beats:
//            data_o = bytes [sh_i, sh_i + NBYTES) of {hi_i, lo_i}, lo_i in the
//            least significant bytes. Loads use it with sh = base % bus bytes
//            (two bus beats -> one register beat), stores with
//            sh = bus bytes - base % bus bytes (two register beats -> one bus
//            beat). A log-depth shifter of NBYTES x 8 bits.
// Latency  : combinational.
// Handshake: none.
module ogv_lsu_rot #(
    parameter  int unsigned NBYTES = 32,
    localparam int unsigned SH_W   = (NBYTES > 1) ? $clog2(NBYTES) : 1
) (
    // two consecutive beats
    input  logic [NBYTES*8-1:0] lo_i,
    input  logic [NBYTES*8-1:0] hi_i,
    // byte offset of the first output byte in lo_i
    input  logic [    SH_W-1:0] sh_i,
    // selected beat
    output logic [NBYTES*8-1:0] data_o
);

  if (NBYTES < 2 || (NBYTES & (NBYTES - 1)) != 0) begin : g_chk
    $fatal(1, "ogv_lsu_rot: NBYTES must be a power of two of at least 2");
  end

  logic [2*NBYTES*8-1:0] cat;

  assign cat    = {hi_i, lo_i};
  assign data_o = (NBYTES * 8)'(cat >> {sh_i, 3'b000});

endmodule
