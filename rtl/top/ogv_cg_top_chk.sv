// ogv_cg_top_chk: the clock-gating checks of ogv_top (ogv_cg_bind).
// Function : asserts that each present region's controller takes its unit's
//            terms (a wake term opens the clock, busy and force keep it
//            running from the next cycle, an injection request wakes the FMA
//            pipes, divide and misc) and that no valid input reaches a region
//            in a cycle with its enable low (clock gating chapter, Enable):
//            FMA step launch and injection request; divide and misc uop push
//            and injection request; load data path landing-buffer write,
//            write-queue head and auxiliary completion; store-buffer write
//            and read, element-address buffer write (its read port reads
//            every cycle; the AXI side uses the data only for a held entry,
//            with the clock running since the store's wake); history buffer
//            saves and restore reads. The rules of each region's enable are
//            asserted by ogv_cg_chk, bound into every ogv_cg_region.
// Latency  : none (observation only).
// Handshake: none.
module ogv_cg_top_chk #(
    parameter  ogv_pkg::cfg_t CFG  = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NFMA = CFG.nfma,
    localparam int unsigned   NB   = CFG.nbank,
    localparam int unsigned   NR   = ogv_pkg::NCGR
) (
    input logic            clk,
    input logic            rst_ni,
    // region controllers: enables and the terms from the units
    input logic [  NR-1:0] en,
    input logic [  NR-1:0] busy,
    input logic [  NR-1:0] wake,
    input logic            force_on,
    // valid inputs of the regions
    input logic [NFMA-1:0] fma_step,   // step launch per pipe
    input logic            inj,        // injection request
    input logic            div_push,   // divide uop push
    input logic            misc_push,  // misc uop push
    input logic [     2:0] ld_in,      // landing write, write-queue head, aux completion
    input logic [     2:0] st_in,      // store buffer write, read; address buffer write
    input logic [2*NB-1:0] hb_in       // per bank: save, restore read
);

  import ogv_pkg::*;

  // Present regions: every region but the second FMA pipe with one pipe.
  logic [NR-1:0] present;
  always_comb begin
    present = '1;
    if (NFMA < 2) present[CGR_FMA1] = 1'b0;
  end

  // The controllers take the units' terms: a wake term opens a present
  // region's clock in its own cycle, busy and force keep it running from the
  // next cycle; an injection request wakes the regions that take injections
  // (FMA pipes, divide, misc).
  for (genvar r = 0; r < NR; r++) begin : g_region
    a_busy_open :
    assert property (@(posedge clk) disable iff (!rst_ni) busy[r] && present[r] |=> en[r])
    else $error("ogv_cg_top_chk: region %0d gated after a busy cycle", r);
    a_wake_open :
    assert property (@(posedge clk) disable iff (!rst_ni) wake[r] && present[r] |-> en[r])
    else $error("ogv_cg_top_chk: region %0d gated with its wake term high", r);
  end

  a_force_open :
  assert property (@(posedge clk) disable iff (!rst_ni) force_on |=> ((en | ~present) == '1))
  else $error("ogv_cg_top_chk: a region gated after a cycle with gating disabled");

  a_inj_wake :
  assert property (@(posedge clk) disable iff (!rst_ni)
      inj |-> wake[CGR_FMA0] && wake[CGR_DIV] && wake[CGR_MISC] &&
      (wake[CGR_FMA1] || !present[CGR_FMA1]))
  else $error("ogv_cg_top_chk: injection request without the wake of its regions");

  for (genvar p = 0; p < NFMA; p++) begin : g_fma
    localparam int unsigned R = (p == 0) ? int'(CGR_FMA0) : int'(CGR_FMA1);
    a_no_input_gated :
    assert property (@(posedge clk) disable iff (!rst_ni) !en[R] |-> !fma_step[p] && !inj)
    else $error("ogv_cg_top_chk: valid input while FMA pipe %0d's clock is gated", p);
  end

  a_div_no_input_gated :
  assert property (@(posedge clk) disable iff (!rst_ni) !en[CGR_DIV] |-> !div_push && !inj)
  else $error("ogv_cg_top_chk: valid input while the divide unit's clock is gated");

  a_misc_no_input_gated :
  assert property (@(posedge clk) disable iff (!rst_ni) !en[CGR_MISC] |-> !misc_push && !inj)
  else $error("ogv_cg_top_chk: valid input while the misc pipe's clock is gated");

  a_ld_no_input_gated :
  assert property (@(posedge clk) disable iff (!rst_ni) !en[CGR_LD] |-> (ld_in == '0))
  else $error("ogv_cg_top_chk: valid input while the load data path's clock is gated");

  a_st_no_input_gated :
  assert property (@(posedge clk) disable iff (!rst_ni) !en[CGR_ST] |-> (st_in == '0))
  else $error("ogv_cg_top_chk: valid input while the store data path's clock is gated");

  a_hb_no_input_gated :
  assert property (@(posedge clk) disable iff (!rst_ni) !en[CGR_HB] |-> (hb_in == '0))
  else $error("ogv_cg_top_chk: valid input while the history buffer's clock is gated");

endmodule
