// ogv_cg_top_chk: the clock-gating checkers of ogv_top, one per region.
// Function : instantiates ogv_cg_chk for every present region with that
//            region's valid inputs: FMA step launch and injection request;
//            divide and misc uop push and injection request; load data path
//            landing-buffer write, write-queue head and auxiliary completion;
//            store-buffer write and read, element-address buffer write (its
//            read port reads every cycle; the AXI side uses the data only
//            for a held entry, with the clock running since the store's
//            wake); history
//            buffer saves and restore reads.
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
    // region controllers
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

  for (genvar p = 0; p < NFMA; p++) begin : g_fma
    localparam int unsigned R = (p == 0) ? int'(CGR_FMA0) : int'(CGR_FMA1);
    ogv_cg_chk #(
        .NIN(2)
    ) u_chk (
        .clk     (clk),
        .rst_ni  (rst_ni),
        .en      (en[R]),
        .busy    (busy[R]),
        .wake    (wake[R]),
        .force_on(force_on),
        .in_valid({fma_step[p], inj})
    );
  end

  ogv_cg_chk #(
      .NIN(2)
  ) u_div_chk (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .en      (en[CGR_DIV]),
      .busy    (busy[CGR_DIV]),
      .wake    (wake[CGR_DIV]),
      .force_on(force_on),
      .in_valid({div_push, inj})
  );

  ogv_cg_chk #(
      .NIN(2)
  ) u_misc_chk (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .en      (en[CGR_MISC]),
      .busy    (busy[CGR_MISC]),
      .wake    (wake[CGR_MISC]),
      .force_on(force_on),
      .in_valid({misc_push, inj})
  );

  ogv_cg_chk #(
      .NIN(3)
  ) u_ld_chk (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .en      (en[CGR_LD]),
      .busy    (busy[CGR_LD]),
      .wake    (wake[CGR_LD]),
      .force_on(force_on),
      .in_valid(ld_in)
  );

  ogv_cg_chk #(
      .NIN(3)
  ) u_st_chk (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .en      (en[CGR_ST]),
      .busy    (busy[CGR_ST]),
      .wake    (wake[CGR_ST]),
      .force_on(force_on),
      .in_valid(st_in)
  );

  ogv_cg_chk #(
      .NIN(2 * NB)
  ) u_hb_chk (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .en      (en[CGR_HB]),
      .busy    (busy[CGR_HB]),
      .wake    (wake[CGR_HB]),
      .force_on(force_on),
      .in_valid(hb_in)
  );

endmodule
