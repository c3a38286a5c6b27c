// ogv_ram_1wnr_macro: one read port's copy of a 1W1R RAM in fakeregfile macros.
// Function : picks one fakeregfile shape (ogv_common_pkg::pick_shape) and
//            tiles it: ROWS macros in depth (write and read enables decoded
//            from the upper address bits), COLS in width (write mask all ones,
//            unused top bits tied to zero). Used only by ogv_ram_1wnr.
// Latency  : read data the cycle after re_i; the row of that read is
//            registered to select the output, so rdata_o holds between reads.
//            A read of the address written in the same cycle returns the old
//            word (macro behaviour).
// Handshake: none.
module ogv_ram_1wnr_macro #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // clock
    input  logic             clk,
    // write port
    input  logic             we_i,
    input  logic [   AW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    // read port
    input  logic             re_i,
    input  logic [   AW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned SHAPE = ogv_common_pkg::pick_shape(1'b1, WIDTH, DEPTH);
  localparam int unsigned MD = ogv_common_pkg::RF_DEPTH[SHAPE];
  localparam int unsigned MW = ogv_common_pkg::RF_WIDTH[SHAPE];
  localparam int unsigned MAW = $clog2(MD);
  localparam int unsigned ROWS = ogv_common_pkg::ceil_div(DEPTH, MD);
  localparam int unsigned COLS = ogv_common_pkg::ceil_div(WIDTH, MW);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MW;

  // A macro row is addressed by the low MAW address bits and the rows by the
  // bits above, so the tiling needs a power-of-two macro depth.
  if (WIDTH < 1 || DEPTH < 2) begin : g_chk_size
    $fatal(1, "ogv_ram_1wnr_macro: WIDTH must be at least 1 and DEPTH at least 2");
  end
  if (MD != (1 << MAW) || ROWS * MD < DEPTH || PAD_W < WIDTH) begin : g_chk_tiling
    $fatal(1, "ogv_ram_1wnr_macro: macro tiling does not cover WIDTH x DEPTH");
  end

  logic [PAD_W-1:0]            wdata_pad;
  logic [  MAW-1:0]            mwaddr;
  logic [  MAW-1:0]            mraddr;
  logic [ROW_W-1:0]            wrow;
  logic [ROW_W-1:0]            rrow;
  logic [ROW_W-1:0]            rd_row_q;
  logic [ ROWS-1:0][PAD_W-1:0] row_rdata;

  assign wdata_pad = PAD_W'(wdata_i);

  if (AW > MAW) begin : g_rows
    assign mwaddr = waddr_i[MAW-1:0];
    assign mraddr = raddr_i[MAW-1:0];
    assign wrow   = ROW_W'(waddr_i[AW-1:MAW]);
    assign rrow   = ROW_W'(raddr_i[AW-1:MAW]);
  end else begin : g_one_row
    assign mwaddr = MAW'(waddr_i);
    assign mraddr = MAW'(raddr_i);
    assign wrow   = '0;
    assign rrow   = '0;
  end

  // Output row select: datapath register loaded on every read.
  always_ff @(posedge clk) begin
    if (re_i) rd_row_q <= rrow;
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic wen;
    logic ren;
    assign wen = we_i && (wrow == ROW_W'(r));
    assign ren = re_i && (rrow == ROW_W'(r));
    for (genvar c = 0; c < COLS; c++) begin : g_col
      ogv_ram_1wnr_shape #(
          .SHAPE(SHAPE)
      ) u_shape (
          .clk    (clk),
          .we_i   (wen),
          .waddr_i(mwaddr),
          .wdata_i(wdata_pad[c*MW+:MW]),
          .re_i   (ren),
          .raddr_i(mraddr),
          .rdata_o(row_rdata[r][c*MW+:MW])
      );
    end
  end

  assign rdata_o = row_rdata[rd_row_q][WIDTH-1:0];

endmodule
