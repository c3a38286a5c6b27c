// fakeram7_64x25: behavioural simulation model of the ASAP7 1RW macro of the
// same name (64 words of 25 bits). Simulation and elaboration only; synthesis
// uses the macro's LEF and Liberty views.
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

  logic [24:0] mem_q[64];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem_q[addr_in] <= wd_in;
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= mem_q[addr_in];
  end

endmodule
