// fakeram7_64x25: behavioural simulation model of the ASAP7 1RW macro of the
// same name (64 words of 25 bits): the macro's module and pin names around
// ogv_fakeram7_model of this size (ports connected by name, .*).
// Simulation and elaboration only; synthesis uses the macro's LEF and Liberty
// views.
// Function : ce_in & we_in writes wd_in at addr_in; ce_in & !we_in reads.
// Latency  : rd_out is the word read, the cycle after the read; it holds its
//            value until the next read (unspecified after a write cycle).
// Handshake: none.
module fakeram7_64x25 (
    // clock
    input  logic        clk,
    // port
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);

  ogv_fakeram7_model #(
      .WORDS(64),
      .BITS (25)
  ) u_model (
      .*
  );

endmodule
