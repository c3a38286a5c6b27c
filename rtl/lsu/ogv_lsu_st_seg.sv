// ogv_lsu_st_seg: store gather of segmented stores in the load-store unit.
// Function : takes the field beats of a segmented store block by block (beat
//            k of fields 0 .. NF-1, in the cycle their data arrive from the
//            VRF or a result bus) into one half of ogv_lsu_xpose, and emits
//            each full block's stream beats (as many as were reserved in the
//            store buffer for it) one per cycle, registered, for the store
//            buffer, while the next block fills the other half. Blocks of
//            consecutive segmented stores follow each other in order.
// Latency  : the first stream beat of a block is on sb_we_o two cycles after
//            its last field beat arrives; one stream beat per cycle. A half
//            takes its next block's first field beat in the cycle its last
//            stream beat is read, so blocks of two fields stream too.
// Handshake: in_valid_i is a field beat arriving (the reader took it when
//            half_free_o allowed, see ogv_lsu_st_ctl); sb_we_o writes the
//            store buffer at its write pointer. busy_o: a block is held or a
//            stream beat is on its way (a store that does not pass the network
//            waits for it to drain, so the buffer keeps program order).
module ogv_lsu_st_seg #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NST = ogv_lsu_pkg::nst_entries(CFG),
    localparam int unsigned   NTW = $clog2(NST),
    localparam int unsigned   BW  = ogv_pkg::axi_data_w(CFG)
) (
    input  logic                              clk,
    input  logic                              rst_ni,
    input  logic                              flush_i,
    // field beats (data of the reader's takes)
    input  logic                              in_valid_i,
    input  logic          [ogv_pkg::NF_W-1:0] in_row_i,      // field
    input  logic                              in_res_i,      // a stream beat was reserved
    input  logic                              in_blk_end_i,  // last field of the block
    input  logic                              in_last_i,     // ... and the store's last block
    input  logic          [          NTW-1:0] in_entry_i,
    input  logic          [ogv_pkg::NF_W-1:0] in_nf_i,
    input  ogv_pkg::sew_e                     in_sew_i,
    input  logic          [           BW-1:0] in_data_i,
    // fill half of the reader's next take; a half the reader may take a
    // field beat into (free, or emitting at most its last two stream beats,
    // which are read before the beat's data lands at the end of the next
    // cycle)
    output logic                              fill_half_o,
    output logic          [              1:0] half_full_o,
    output logic          [              1:0] half_ok_o,
    // stream beats to the store buffer
    output logic                              busy_o,
    output logic                              sb_we_o,
    output logic          [           BW-1:0] sb_wdata_o,
    output logic                              sb_last_o,     // the store's last stream beat
    output logic          [          NTW-1:0] sb_entry_o
);

  localparam int unsigned BB = ogv_pkg::axi_strb_w(CFG);
  localparam int unsigned NFW = ogv_pkg::NF_W;
  localparam int unsigned CW = NFW + 1;  // stream beats of a block: 1 .. MAX_NF

  // ---------------------------------------------------------------------------
  // Fill side: a half per block, with the block's attributes
  // ---------------------------------------------------------------------------
  logic                            hf_q;  // half being filled
  logic          [CW-1:0]          cnt_q;  // stream beats reserved in the filling block
  logic          [   1:0]          full_q;
  logic          [   1:0][ CW-1:0] nout_q;  // stream beats to emit
  logic          [   1:0]          hlast_q;
  logic          [   1:0][NTW-1:0] hent_q;
  logic          [   1:0][NFW-1:0] hnf_q;
  ogv_pkg::sew_e [   1:0]          hsew_q;
  logic                            blk_end;
  logic          [CW-1:0]          cnt_now;

  assign blk_end = in_valid_i && in_blk_end_i && !flush_i;
  assign cnt_now = cnt_q + CW'(in_res_i);

  // ---------------------------------------------------------------------------
  // Emitter
  // ---------------------------------------------------------------------------
  logic           he_q;  // half being emitted
  logic [NFW-1:0] er_q;  // stream beat of the block
  logic           emit;
  logic           emit_end;  // the block's last stream beat
  logic [ BW-1:0] gather;
  logic           ov_q;
  logic [ BW-1:0] od_q;
  logic           olast_q;
  logic [NTW-1:0] oent_q;

  assign emit     = full_q[he_q] && !flush_i;
  assign emit_end = emit && (CW'(er_q) + 1'b1 == nout_q[he_q]);

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      hf_q   <= 1'b0;
      cnt_q  <= '0;
      full_q <= '0;
      he_q   <= 1'b0;
      er_q   <= '0;
      ov_q   <= 1'b0;
    end else begin
      if (in_valid_i) cnt_q <= blk_end ? '0 : cnt_now;
      if (blk_end) hf_q <= !hf_q;
      for (int h = 0; h < 2; h++) begin
        if (blk_end && hf_q == 1'(h)) full_q[h] <= 1'b1;
        else if (emit_end && he_q == 1'(h)) full_q[h] <= 1'b0;
      end
      ov_q <= emit;
      if (emit) begin
        er_q <= emit_end ? '0 : er_q + 1'b1;
        if (emit_end) he_q <= !he_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (blk_end) begin
      nout_q[hf_q]  <= cnt_now;
      hlast_q[hf_q] <= in_last_i;
      hent_q[hf_q]  <= in_entry_i;
      hnf_q[hf_q]   <= in_nf_i;
      hsew_q[hf_q]  <= in_sew_i;
    end
  end

  ogv_lsu_xpose #(
      .NBYTES(BB),
      .STORE (1'b1)
  ) u_xpose (
      .clk     (clk),
      .we_i    (in_valid_i && !flush_i),
      .wh_i    (hf_q),
      .wrow_i  (in_row_i),
      .wdata_i (in_data_i),
      .rh_i    (he_q),
      .rrow_i  (er_q),
      .nf_i    (hnf_q[he_q]),
      .sew_i   (hsew_q[he_q]),
      .gather_o(gather)
  );

  always_ff @(posedge clk) begin
    if (emit) begin
      od_q    <= gather;
      olast_q <= emit_end && hlast_q[he_q];
      oent_q  <= hent_q[he_q];
    end
  end

  assign fill_half_o = hf_q;
  assign half_full_o = full_q;
  for (genvar h = 0; h < 2; h++) begin : g_ok
    assign half_ok_o[h] = !full_q[h] || ((he_q == 1'(h)) && ((nout_q[h] - CW'(er_q)) <= CW'(2)));
  end
  assign busy_o     = (full_q != '0) || ov_q || (cnt_q != '0);
  assign sb_we_o    = ov_q;
  assign sb_wdata_o = od_q;
  assign sb_last_o  = olast_q;
  assign sb_entry_o = oent_q;

endmodule
