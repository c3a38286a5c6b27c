// ogv_fakeregfile_model: behavioural simulation model of an ASAP7 1R1W
// fakeregfile macro of WORDS words of BITS bits, the body that every named
// fakeregfile_* model instantiates. Simulation and elaboration only.
// Function : wen_in writes the bits of wdata_in selected by wmask_in at
//            waddr_in (wclk); ren_in reads raddr_in (rclk).
// Latency  : rdata_out is the word read, the cycle after the read, held until
//            the next read. A read of the address written in the same cycle
//            returns the old word.
// Handshake: none.
module ogv_fakeregfile_model #(
    parameter  int unsigned WORDS  = 32,
    parameter  int unsigned BITS   = 46,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    // write port
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in,
    // read port
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [  BITS-1:0] rdata_out
);

  if (WORDS < 2 || WORDS != (1 << ADDR_W) || BITS < 1) begin : g_chk
    $fatal(1, "ogv_fakeregfile_model: WORDS must be a power of two of at least 2, BITS >= 1");
  end

  logic [BITS-1:0] mem_q[WORDS];

  always_ff @(posedge wclk) begin
    if (wen_in) mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem_q[raddr_in];
  end

endmodule
