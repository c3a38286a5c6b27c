// ogv_ram_1wnr: synchronous RAM wrapper with one write and NREAD read ports.
// Function : DEPTH words of WIDTH bits. At most 4096 bits and FORCE_MACRO=0:
//            a flop array with NREAD read multiplexers; otherwise NREAD copies
//            of ASAP7 1R1W fakeregfile macros, written together
//            (ogv_ram_1wnr_macro).
// Latency  : read port p returns the word at raddr_i[p] the cycle after
//            re_i[p] and holds it until its next read. A read of the address
//            written in the same cycle returns the old word.
// Handshake: none; we_i writes wdata_i at waddr_i.
module ogv_ram_1wnr #(
    parameter  int unsigned WIDTH       = 32,
    parameter  int unsigned DEPTH       = 32,
    parameter  int unsigned NREAD       = 1,
    parameter  bit          FORCE_MACRO = 1'b0,
    localparam int unsigned AW          = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // clock
    input  logic                        clk,
    // write port
    input  logic                        we_i,
    input  logic [   AW-1:0]            waddr_i,
    input  logic [WIDTH-1:0]            wdata_i,
    // read ports
    input  logic [NREAD-1:0]            re_i,
    input  logic [NREAD-1:0][   AW-1:0] raddr_i,
    output logic [NREAD-1:0][WIDTH-1:0] rdata_o
);

  localparam bit USE_MACRO = FORCE_MACRO || (WIDTH * DEPTH > ogv_common_pkg::FLOP_MAX_BITS);

  if (WIDTH < 1 || DEPTH < 2 || NREAD < 1) begin : g_chk
    $fatal(1, "ogv_ram_1wnr: WIDTH, NREAD must be at least 1 and DEPTH at least 2");
  end

  if (USE_MACRO) begin : g_macro
    for (genvar p = 0; p < NREAD; p++) begin : g_copy
      ogv_ram_1wnr_macro #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_macro (
          .clk    (clk),
          .we_i   (we_i),
          .waddr_i(waddr_i),
          .wdata_i(wdata_i),
          .re_i   (re_i[p]),
          .raddr_i(raddr_i[p]),
          .rdata_o(rdata_o[p])
      );
    end
  end else begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
    end

    for (genvar p = 0; p < NREAD; p++) begin : g_rd
      logic [WIDTH-1:0] rdata_q;
      always_ff @(posedge clk) begin
        if (re_i[p]) rdata_q <= mem_q[raddr_i[p]];
      end
      assign rdata_o[p] = rdata_q;
    end
  end

endmodule
