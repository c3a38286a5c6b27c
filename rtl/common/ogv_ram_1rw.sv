// ogv_ram_1rw: synchronous single-port RAM wrapper (technology boundary).
// Function : DEPTH words of WIDTH bits, one port that reads or writes. At most
//            4096 bits and FORCE_MACRO=0: a flop array; otherwise ASAP7 1RW
//            fakeram7 macros composed in width and depth (ogv_ram_1rw_macro).
// Latency  : read data appears at rdata_o the cycle after en_i & !we_i and is
//            held until the next read; a write is seen by later reads.
// Handshake: none; en_i & we_i writes wdata_i at addr_i. rdata_o after a
//            write cycle is unspecified until the next read.
module ogv_ram_1rw #(
    parameter  int unsigned WIDTH       = 32,
    parameter  int unsigned DEPTH       = 64,
    parameter  bit          FORCE_MACRO = 1'b0,
    localparam int unsigned AW          = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // clock
    input  logic             clk,
    // port
    input  logic             en_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam bit USE_MACRO = FORCE_MACRO || (WIDTH * DEPTH > ogv_common_pkg::FLOP_MAX_BITS);

  if (WIDTH < 1 || DEPTH < 2) begin : g_chk
    $fatal(1, "ogv_ram_1rw: WIDTH must be at least 1 and DEPTH at least 2");
  end

  if (USE_MACRO) begin : g_macro
    ogv_ram_1rw_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk    (clk),
        .en_i   (en_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flop
    logic [WIDTH-1:0] mem_q   [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en_i && we_i) mem_q[addr_i] <= wdata_i;
    end

    always_ff @(posedge clk) begin
      if (en_i && !we_i) rdata_q <= mem_q[addr_i];
    end

    assign rdata_o = rdata_q;
  end

endmodule
