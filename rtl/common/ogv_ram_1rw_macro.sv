// ogv_ram_1rw_macro: single-port RAM built from ASAP7 fakeram7 macros.
// Function : picks one fakeram7 shape (ogv_common_pkg::pick_shape) and tiles
//            it: ROWS macros in depth (selected by the upper address bits),
//            COLS in width (unused top bits tied to zero). Used only by
//            ogv_ram_1rw.
// Latency  : read data the cycle after en_i & !we_i; the row of that read is
//            registered to select the output, so rdata_o holds between reads.
// Handshake: none.
module ogv_ram_1rw_macro #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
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

  localparam int unsigned SHAPE = ogv_common_pkg::pick_shape(1'b0, WIDTH, DEPTH);
  localparam int unsigned MD = ogv_common_pkg::SP_DEPTH[SHAPE];
  localparam int unsigned MW = ogv_common_pkg::SP_WIDTH[SHAPE];
  localparam int unsigned MAW = $clog2(MD);
  localparam int unsigned ROWS = ogv_common_pkg::ceil_div(DEPTH, MD);
  localparam int unsigned COLS = ogv_common_pkg::ceil_div(WIDTH, MW);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MW;

  // A macro row is addressed by the low MAW address bits and the rows by the
  // bits above, so the tiling needs a power-of-two macro depth.
  if (WIDTH < 1 || DEPTH < 2) begin : g_chk_size
    $fatal(1, "ogv_ram_1rw_macro: WIDTH must be at least 1 and DEPTH at least 2");
  end
  if (MD != (1 << MAW) || ROWS * MD < DEPTH || PAD_W < WIDTH) begin : g_chk_tiling
    $fatal(1, "ogv_ram_1rw_macro: macro tiling does not cover WIDTH x DEPTH");
  end

  logic [PAD_W-1:0]            wdata_pad;
  logic [  MAW-1:0]            maddr;
  logic [ROW_W-1:0]            row;
  logic [ROW_W-1:0]            rd_row_q;
  logic [ ROWS-1:0][PAD_W-1:0] row_rdata;

  assign wdata_pad = PAD_W'(wdata_i);

  if (AW > MAW) begin : g_rows
    assign maddr = addr_i[MAW-1:0];
    assign row   = ROW_W'(addr_i[AW-1:MAW]);
  end else begin : g_one_row
    assign maddr = MAW'(addr_i);
    assign row   = '0;
  end

  // Output row select: datapath register loaded on every read.
  always_ff @(posedge clk) begin
    if (en_i && !we_i) rd_row_q <= row;
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic ce;
    assign ce = en_i && (row == ROW_W'(r));
    for (genvar c = 0; c < COLS; c++) begin : g_col
      ogv_ram_1rw_shape #(
          .SHAPE(SHAPE)
      ) u_shape (
          .clk    (clk),
          .ce_i   (ce),
          .we_i   (we_i),
          .addr_i (maddr),
          .wdata_i(wdata_pad[c*MW+:MW]),
          .rdata_o(row_rdata[r][c*MW+:MW])
      );
    end
  end

  assign rdata_o = row_rdata[rd_row_q][WIDTH-1:0];

endmodule
