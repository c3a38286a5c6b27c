// ogv_ram_1wnr_shape: one ASAP7 fakeregfile macro selected by shape index.
// Function : instantiates the fakeregfile macro of ogv_common_pkg shape SHAPE
//            with its pin names; both clocks tied to clk, write mask all ones.
// Latency  : read data the cycle after re_i (macro behaviour).
// Handshake: none.
module ogv_ram_1wnr_shape #(
    parameter  int unsigned SHAPE = 0,
    localparam int unsigned MD    = ogv_common_pkg::RF_DEPTH[SHAPE],
    localparam int unsigned MW    = ogv_common_pkg::RF_WIDTH[SHAPE],
    localparam int unsigned MAW   = $clog2(MD)
) (
    // clock
    input  logic           clk,
    // write port
    input  logic           we_i,
    input  logic [MAW-1:0] waddr_i,
    input  logic [ MW-1:0] wdata_i,
    // read port
    input  logic           re_i,
    input  logic [MAW-1:0] raddr_i,
    output logic [ MW-1:0] rdata_o
);

  localparam logic [MW-1:0] MASK_ALL = '1;

  if (SHAPE >= ogv_common_pkg::N_RF_SHAPES) begin : g_chk
    $fatal(1, "ogv_ram_1wnr_shape: unknown shape");
  end

  case (SHAPE)
    0: begin : g_32x46
      fakeregfile_32x46 u_rf (
          .wclk     (clk),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (MASK_ALL),
          .rclk     (clk),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o)
      );
    end
    1: begin : g_64x64
      fakeregfile_64x64 u_rf (
          .wclk     (clk),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (MASK_ALL),
          .rclk     (clk),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o)
      );
    end
    default:
    begin : g_128x64
      fakeregfile_128x64 u_rf (
          .wclk     (clk),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (MASK_ALL),
          .rclk     (clk),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o)
      );
    end
  endcase

endmodule
