// ogv_lsu_xpose: field distribution network of the load-store unit.
// Function : block buffer of two halves of MAX_NF beats (flops, datapath, no
//            reset). One beat per cycle is written into a row of a half; one
//            output beat is gathered bytewise from a half: byte b of output
//            row r is the block byte chosen by a constant table over (NF,
//            SEW, r, b), built at elaboration. STORE = 0 (load): the rows are
//            stream beats of a block, output row f is the block's beat of
//            field f. STORE = 1 (store): the rows are the field beats of a
//            block, output row r is its stream beat r.
// Latency  : gather_o is combinational from rh_i, rrow_i, nf_i and sew_i (the
//            caller registers it); a row written in cycle t is read from t+1.
// Handshake: none; the caller sequences the halves.
module ogv_lsu_xpose #(
    parameter int unsigned NBYTES = 32,   // bytes per beat
    parameter bit          STORE  = 1'b0
) (
    input  logic                              clk,
    // row write
    input  logic                              we_i,
    input  logic                              wh_i,     // half
    input  logic          [ogv_pkg::NF_W-1:0] wrow_i,
    input  logic          [     8*NBYTES-1:0] wdata_i,
    // gather
    input  logic                              rh_i,     // half
    input  logic          [ogv_pkg::NF_W-1:0] rrow_i,   // output row
    input  logic          [ogv_pkg::NF_W-1:0] nf_i,     // NF - 1
    input  ogv_pkg::sew_e                     sew_i,
    output logic          [     8*NBYTES-1:0] gather_o
);

  localparam int unsigned NROW = ogv_pkg::MAX_NF;
  localparam int unsigned IW = $clog2(NROW * NBYTES);  // byte index in a half
  localparam int unsigned KEY_W = 2 * ogv_pkg::NF_W + 2;  // {nf, sew, row}
  localparam int unsigned NKEY = 1 << KEY_W;

  if (NBYTES < 8 || (NBYTES & (NBYTES - 1)) != 0 || ogv_pkg::NF_W != 3) begin : g_chk
    $fatal(1, "ogv_lsu_xpose: the beat must be a power of two of at least 8 bytes");
  end

  typedef logic [NKEY-1:0][IW-1:0] tab_t;

  // Byte index in the half of byte b of every output row. Load: output row f
  // byte b is stream element s x n + f of the block (s = b / esz), which is
  // in row e / E at element e mod E (E = NBYTES / esz). Store: output row r
  // byte b is stream element e = r x E + b / esz of the block, field e mod n
  // of segment e / n, in row (field) e mod n at element e / n.
  function automatic tab_t mk_tab(int unsigned b);
    tab_t t;
    for (int unsigned key = 0; key < NKEY; key++) begin
      int unsigned n;
      int unsigned esz;
      int unsigned row;
      int unsigned ne;
      int unsigned e;
      n      = (key >> (ogv_pkg::NF_W + 2)) + 1;
      esz    = 1 << ((key >> ogv_pkg::NF_W) & 3);
      row    = key & (NROW - 1);
      ne     = NBYTES / esz;
      t[key] = '0;
      if (row < n) begin
        if (!STORE) begin
          e      = (b / esz) * n + row;
          t[key] = IW'((e / ne) * NBYTES + (e % ne) * esz + b % esz);
        end else begin
          e      = row * ne + b / esz;
          t[key] = IW'((e % n) * NBYTES + (e / n) * esz + b % esz);
        end
      end
    end
    return t;
  endfunction

  logic [      1:0][NROW*NBYTES-1:0][7:0] buf_q;
  logic [KEY_W-1:0]                       key;

  always_ff @(posedge clk) begin
    if (we_i) buf_q[wh_i][32'(wrow_i)*NBYTES+:NBYTES] <= wdata_i;
  end

  assign key = {nf_i, sew_i, rrow_i};

  for (genvar b = 0; b < NBYTES; b++) begin : g_byte
    localparam tab_t TAB = mk_tab(b);
    logic [IW-1:0] idx;
    assign idx              = TAB[key];
    assign gather_o[8*b+:8] = buf_q[rh_i][idx];
  end

endmodule
