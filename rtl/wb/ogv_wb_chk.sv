// ogv_wb_chk: bound assertion checker of ogv_wb (bound by ogv_wb_bind).
// Function : per bank at most one writer granted (one-hot grant), grant only
//            to a requester, never two FMA writers on one bank, FMA writers
//            never refused (and never present during the VRF clear), nothing
//            granted during the clear, a refused variable-latency writer (load,
//            divide) holds req and payload (unless a flush withdraws it), slots
//            in range, nothing granted in a flush cycle (a writer's request
//            may still be up: it drives req from its own flops), no request
//            for a bank while a history restore writes it; a restore write
//            (bank_wr.rst) is a valid write of every lane and saves nothing,
//            and no push follows it (old_rep then returns its marks); a push
//            carries the lane enables of its save's write.
// Latency  : none (checker only).
// Handshake: observes the writer req/gnt handshakes.
module ogv_wb_chk #(
    parameter  ogv_pkg::cfg_t CFG     = ogv_pkg::CFG_EDGE,
    parameter  int unsigned   NWR     = 3,
    parameter  int unsigned   WR_FMA0 = 0,
    parameter  int unsigned   WR_VAR0 = 2,
    parameter  int unsigned   NVAR    = 1,
    localparam int unsigned   NBANK   = CFG.nbank,
    localparam int unsigned   NL      = CFG.nlanes,
    localparam int unsigned   BW      = ogv_pkg::beat_w(CFG)
) (
    // clock and reset
    input logic                                clk,
    input logic                                rst_ni,
    // writers (flat views inside ogv_wb)
    input logic           [  NWR-1:0]          wr_req,
    input logic           [  NWR-1:0]          wr_gnt,
    input ogv_pkg::slot_t [  NWR-1:0]          wr_slot,
    input logic           [  NWR-1:0]          wr_bank,
    input logic           [  NWR-1:0]          wr_par,
    input ogv_pkg::tag_t  [  NWR-1:0]          wr_tag,
    input logic           [  NWR-1:0][ BW-1:0] wr_data,
    input logic           [  NWR-1:0][ NL-1:0] wr_lane_we,
    // per-bank grants
    input logic           [NBANK-1:0][NWR-1:0] bank_gnt,
    // clear after reset
    input logic                                init_busy,
    input logic                                flush,
    input logic           [NBANK-1:0]          rst_valid,
    // bank writes and history pushes (flat views inside ogv_wb)
    input logic           [NBANK-1:0]          bank_valid,
    input logic           [NBANK-1:0][ NL-1:0] bank_we,
    input logic           [NBANK-1:0]          bank_rst,
    input logic           [NBANK-1:0]          save_now,
    input logic           [NBANK-1:0]          push_valid,
    input logic           [NBANK-1:0][ NL-1:0] push_we
);

  localparam int unsigned NFMA = CFG.nfma;
  localparam int unsigned NSLOT = ogv_pkg::nslot(CFG);

  // Checks start with the first reset: before it, state and inputs are unknown
  // (random initial values in simulation). Checker-only state.
  logic rst_seen_q;
  logic chk_off;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  assign chk_off = !rst_ni || !rst_seen_q;

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    logic [NFMA-1:0] fma_in_bank;
    for (genvar p = 0; p < NFMA; p++) begin : g_pipe
      assign fma_in_bank[p] = wr_req[WR_FMA0+p] && (wr_bank[WR_FMA0+p] == 1'(b));
    end

    a_gnt_onehot :
    assert property (@(posedge clk) disable iff (chk_off) $onehot0(bank_gnt[b]))
    else $error("ogv_wb: two writers granted on bank %0d", b);

    a_fma_no_collision :
    assert property (@(posedge clk) disable iff (chk_off) $onehot0(fma_in_bank))
    else $error("ogv_wb: two FMA writers on bank %0d", b);
  end

  for (genvar i = 0; i < NWR; i++) begin : g_wr
    a_gnt_to_req :
    assert property (@(posedge clk) disable iff (chk_off) wr_gnt[i] |-> wr_req[i])
    else $error("ogv_wb: writer %0d granted without a request", i);

    a_slot_range :
    assert property (@(posedge clk) disable iff (chk_off) wr_req[i] |-> (32'(wr_slot[i]) < NSLOT))
    else $error("ogv_wb: writer %0d slot out of range", i);
  end

  for (genvar p = 0; p < NFMA; p++) begin : g_fma
    a_fma_granted :
    assert property (@(posedge clk) disable iff (chk_off)
        wr_req[WR_FMA0+p] && !flush |-> wr_gnt[WR_FMA0+p])
    else $error("ogv_wb: FMA writer %0d refused", p);
  end

  a_no_gnt_in_clear :
  assert property (@(posedge clk) disable iff (chk_off) init_busy |-> (wr_gnt == '0))
  else $error("ogv_wb: writer granted during the VRF clear");

  // Writers drive req from flops and do not gate it with the flush; the
  // network withholds every grant and bank write in the flush cycle.
  a_no_gnt_in_flush :
  assert property (@(posedge clk) disable iff (chk_off) flush |-> (wr_gnt == '0) &&
      (bank_gnt == '0))
  else $error("ogv_wb: writer granted in a flush cycle");

  for (genvar b = 0; b < NBANK; b++) begin : g_rst
    logic [NWR-1:0] in_bank;
    for (genvar i = 0; i < NWR; i++) begin : g_w
      assign in_bank[i] = wr_req[i] && (wr_bank[i] == 1'(b));
    end

    a_no_req_in_restore :
    assert property (@(posedge clk) disable iff (chk_off) rst_valid[b] |-> (in_bank == '0))
    else $error("ogv_wb: writer request on bank %0d during a history restore write", b);

    a_rst_full :
    assert property (@(posedge clk) disable iff (chk_off)
        bank_rst[b] |-> bank_valid[b] && (bank_we[b] == '1) && !save_now[b])
    else $error("ogv_wb: bank %0d restore write not of every lane, or with a save", b);

    // old_rep of the cycle after a restore write is the restore's, not a push's.
    a_rst_no_push :
    assert property (@(posedge clk) disable iff (chk_off) bank_rst[b] |=> !push_valid[b])
    else $error("ogv_wb: bank %0d history push in the cycle after a restore write", b);

    a_push_we :
    assert property (@(posedge clk) disable iff (chk_off)
        save_now[b] |=> push_valid[b] && (push_we[b] == $past(
        bank_we[b]
    )))
    else $error("ogv_wb: bank %0d push without the lane enables of its save's write", b);
  end

  for (genvar v = 0; v < NVAR; v++) begin : g_var
    localparam int unsigned I = WR_VAR0 + v;
    a_var_hold :
    assert property (@(posedge clk) disable iff (chk_off)
        wr_req[I] && !wr_gnt[I] && !flush ##1 !flush |-> wr_req[I] && $stable(
        wr_slot[I]
    ) && $stable(
        wr_par[I]
    ) && $stable(
        wr_tag[I]
    ) && $stable(
        wr_data[I]
    ) && $stable(
        wr_lane_we[I]
    ))
    else $error("ogv_wb: variable writer %0d dropped or changed a waiting request", I);
  end

endmodule
