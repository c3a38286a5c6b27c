// ogv_vrf_bank: one VRF bank across all lanes, with SECDED decode per read port.
// Function : per lane one ogv_ram_1wnr of DEPTH 72-bit code words (data in the
//            low 64 bits, check bits above) with NREAD read ports, written
//            together per lane by we_i; every read port's lane word goes through
//            an ogv_secded_dec, giving corrected data and the ce/ue status.
//            One more RAM read port, the history port (hre_i/hraddr_i), returns
//            the raw stored word with no decode (history-buffer saves).
// Latency  : read data, ce and ue of port p are valid the cycle after re_i[p]
//            and hold until the port's next read (decode is combinational on
//            the RAM output). A read of the word written in the same cycle
//            returns the old word (on every port, the history port included).
// Handshake: none (the caller routes and arbitrates the ports).
module ogv_vrf_bank #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    parameter  int unsigned   NREAD = 4,
    localparam int unsigned   NL    = CFG.nlanes,
    localparam int unsigned   DEPTH = ogv_pkg::bank_depth(CFG),
    localparam int unsigned   AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned   DW    = ogv_pkg::LANE_W
) (
    // clock
    input  logic                                           clk,
    // write port (per-lane write enables, already qualified by the bank write)
    input  logic               [   NL-1:0]                 we_i,
    input  logic               [   AW-1:0]                 waddr_i,
    input  ogv_vrf_pkg::word_t [   NL-1:0]                 wdata_i,
    // read ports
    input  logic               [NREAD-1:0]                 re_i,
    input  logic               [NREAD-1:0][AW-1:0]         raddr_i,
    // decoded read data and status per port and lane
    output logic               [NREAD-1:0][NL-1:0][DW-1:0] rdata_o,
    output logic               [NREAD-1:0][NL-1:0]         ce_o,
    output logic               [NREAD-1:0][NL-1:0]         ue_o,
    // history read port (raw stored words)
    input  logic                                           hre_i,
    input  logic               [   AW-1:0]                 hraddr_i,
    output ogv_vrf_pkg::word_t [   NL-1:0]                 hraw_o
);

  localparam int unsigned WW = ogv_vrf_pkg::WORD_W;
  localparam int unsigned CHECK_LSB = ogv_vrf_pkg::CHECK_LSB;
  localparam int unsigned CW = ogv_pkg::ECC_W;

  if (NREAD < 1 || DEPTH < 2) begin : g_chk
    $fatal(1, "ogv_vrf_bank: NREAD must be at least 1 and the bank at least 2 words deep");
  end

  localparam int unsigned HPORT = NREAD;  // RAM read port of the history port

  for (genvar l = 0; l < NL; l++) begin : g_lane
    logic [NREAD:0][WW-1:0] ram_rdata;

    ogv_ram_1wnr #(
        .WIDTH      (WW),
        .DEPTH      (DEPTH),
        .NREAD      (NREAD + 1),
        .FORCE_MACRO(CFG.force_macro != 0)
    ) u_ram (
        .clk    (clk),
        .we_i   (we_i[l]),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i[l]),
        .re_i   ({hre_i, re_i}),
        .raddr_i({hraddr_i, raddr_i}),
        .rdata_o(ram_rdata)
    );

    assign hraw_o[l] = ram_rdata[HPORT];

    for (genvar p = 0; p < NREAD; p++) begin : g_port
      logic [CW-1:0] syndrome;

      ogv_secded_dec u_dec (
          .data_i    (ram_rdata[p][DW-1:0]),
          .check_i   (ram_rdata[p][CHECK_LSB+:CW]),
          .data_o    (rdata_o[p][l]),
          .ce_o      (ce_o[p][l]),
          .ue_o      (ue_o[p][l]),
          .syndrome_o(syndrome)
      );
    end
  end

endmodule
