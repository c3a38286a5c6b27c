// fakeregfile_32x46: behavioural simulation model of the ASAP7 1R1W macro of the
// same name (32 words of 46 bits): the macro's module and pin names around
// ogv_fakeregfile_model of this size (ports connected by name, .*).
// Simulation and elaboration only; synthesis uses the macro's LEF and Liberty
// views.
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

  ogv_fakeregfile_model #(
      .WORDS(32),
      .BITS (46)
  ) u_model (
      .*
  );

endmodule
