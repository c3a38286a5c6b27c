// ogv_wb_scrub_chk: bound assertion checker of the scrubber's write-back in
// ogv_wb (bound by ogv_wb_bind).
// Function : the scrubber is granted a bank only when it requests that bank,
//            no listed writer is granted it, and no clear, restore or flush is
//            under way; at most one scrubber grant per cycle; its write makes
//            no write event and no history save.
// Latency  : none (checker only).
// Handshake: observes scrub_wr.req and the per-bank scrubber grant.
module ogv_wb_scrub_chk #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    parameter  int unsigned   NWR   = 3,
    localparam int unsigned   NBANK = CFG.nbank
) (
    // clock and reset
    input logic                                clk,
    input logic                                rst_ni,
    // scrubber write-back request and its grant per bank
    input logic                                sc_req,
    input ogv_pkg::slot_t                      sc_slot,
    input logic           [NBANK-1:0]          sc_gnt,
    // listed writers' grants, write events and saves per bank
    input logic           [NBANK-1:0][NWR-1:0] bank_gnt,
    input logic           [NBANK-1:0]          evt_valid,
    input logic           [NBANK-1:0]          save_now,
    // clear, flush, restore
    input logic                                init_busy,
    input logic                                flush,
    input logic           [NBANK-1:0]          rst_valid
);

  // Checks are off while rst_ni is low and in the cycle after its release.
  logic rst_past_q;
  logic chk_off;
  always_ff @(posedge clk) begin
    rst_past_q <= rst_ni;
  end
  assign chk_off = !rst_ni || !rst_past_q;

  a_sc_gnt_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(sc_gnt))
  else $error("ogv_wb: scrubber granted on two banks");

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    a_sc_gnt_req :
    assert property (@(posedge clk) disable iff (chk_off)
        sc_gnt[b] |-> sc_req && (sc_slot[ogv_vrf_pkg::BANK_BIT] == 1'(b)))
    else $error("ogv_wb: scrubber granted bank %0d without a request for it", b);

    a_sc_lowest :
    assert property (@(posedge clk) disable iff (chk_off)
        sc_gnt[b] |-> bank_gnt[b] == '0 && !init_busy && !flush && !rst_valid[b])
    else $error("ogv_wb: scrubber granted bank %0d over another writer", b);

    a_sc_no_event :
    assert property (@(posedge clk) disable iff (chk_off)
        sc_gnt[b] |-> !evt_valid[b] && !save_now[b])
    else $error("ogv_wb: scrubber write on bank %0d with a write event or a save", b);
  end

endmodule
