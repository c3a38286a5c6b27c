// ogv_ram_1rw_shape: one ASAP7 fakeram7 macro selected by shape index.
// Function : instantiates the fakeram7 macro of ogv_common_pkg shape SHAPE
//            with its pin names (clk, ce_in, we_in, addr_in, wd_in, rd_out).
// Latency  : read data the cycle after ce_i & !we_i (macro behaviour).
// Handshake: none.
module ogv_ram_1rw_shape #(
    parameter  int unsigned SHAPE = 0,
    localparam int unsigned MD    = ogv_common_pkg::SP_DEPTH[SHAPE],
    localparam int unsigned MW    = ogv_common_pkg::SP_WIDTH[SHAPE],
    localparam int unsigned MAW   = $clog2(MD)
) (
    // clock
    input  logic           clk,
    // port
    input  logic           ce_i,
    input  logic           we_i,
    input  logic [MAW-1:0] addr_i,
    input  logic [ MW-1:0] wdata_i,
    output logic [ MW-1:0] rdata_o
);

  if (SHAPE >= ogv_common_pkg::N_SP_SHAPES) begin : g_chk
    $fatal(1, "ogv_ram_1rw_shape: unknown shape");
  end

  case (SHAPE)
    0: begin : g_64x21
      fakeram7_64x21 u_ram (
          .clk    (clk),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    1: begin : g_64x25
      fakeram7_64x25 u_ram (
          .clk    (clk),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    2: begin : g_64x28
      fakeram7_64x28 u_ram (
          .clk    (clk),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    3: begin : g_64x256
      fakeram7_64x256 u_ram (
          .clk    (clk),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    4: begin : g_128x64
      fakeram7_128x64 u_ram (
          .clk    (clk),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    5: begin : g_256x32
      fakeram7_256x32 u_ram (
          .clk    (clk),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    6: begin : g_256x34
      fakeram7_256x34 u_ram (
          .clk    (clk),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    7: begin : g_256x256
      fakeram7_256x256 u_ram (
          .clk    (clk),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    default:
    begin : g_2048x39
      fakeram7_2048x39 u_ram (
          .clk    (clk),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
  endcase

endmodule
