// ogv_fakeram7_model: behavioural simulation model of an ASAP7 1RW fakeram7
// macro of WORDS words of BITS bits, the body that every named fakeram7_*
// model instantiates. Simulation and elaboration only.
// Function : ce_in & we_in writes wd_in at addr_in; ce_in & !we_in reads.
// Latency  : rd_out is the word read, the cycle after the read; it holds its
//            value until the next read (unspecified after a write cycle).
// Handshake: none.
module ogv_fakeram7_model #(
    parameter  int unsigned WORDS  = 64,
    parameter  int unsigned BITS   = 21,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    // clock
    input  logic              clk,
    // port
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  if (WORDS < 2 || WORDS != (1 << ADDR_W) || BITS < 1) begin : g_chk
    $fatal(1, "ogv_fakeram7_model: WORDS must be a power of two of at least 2, BITS >= 1");
  end

  logic [BITS-1:0] mem_q[WORDS];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem_q[addr_in] <= wd_in;
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= mem_q[addr_in];
  end

endmodule
