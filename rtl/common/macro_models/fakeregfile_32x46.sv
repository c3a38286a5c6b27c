// fakeregfile_32x46: behavioural simulation model of the ASAP7 1R1W macro of the
// same name (32 words of 46 bits). Simulation and elaboration only; synthesis
// uses the macro's LEF and Liberty views.
// Function : wen_in writes the bits of wdata_in selected by wmask_in at
//            waddr_in (wclk); ren_in reads raddr_in (rclk).
// Latency  : rdata_out is the word read, the cycle after the read, held until
//            the next read. A read of the address written in the same cycle
//            returns the old word.
// Handshake: none.
module fakeregfile_32x46 (
    // write port
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    // read port
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);

  logic [45:0] mem_q[32];

  always_ff @(posedge wclk) begin
    if (wen_in) mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem_q[raddr_in];
  end

endmodule
