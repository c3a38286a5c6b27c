// ogv_issue_cg: the issue unit's clock-gating wake and idle terms.
// Function : every cycle registers which gated regions the uop of the issue
//            register (and the uops the unit push buffer holds) is going
//            to: both FMA pipes for an FMA uop, the divide, misc, load data
//            or store data region for a uop of that class, the
//            history-buffer storage for a uop that may save (FMA, DIV, MISC,
//            LOAD). Also registers each FMA queue's occupancy (busy term of
//            the pipe) and the issue unit's idle state for the quiesce drain.
// Latency  : the wake of a uop in the issue register in cycle t is high in
//            t + 1, the earliest cycle in which it reaches a unit queue, and
//            one cycle before its first FMA step can launch.
// Handshake: none (levels into flops; outputs from flops).
module ogv_issue_cg #(
    parameter int unsigned NFMA = 2
) (
    input  logic                               clk,
    input  logic                               rst_ni,
    input  logic                               flush_i,      // commit flush
    // issue register
    input  logic                               dec_valid_i,  // holds a uop
    input  ogv_pkg::unit_e                     dec_unit_i,   // its unit class
    // unit push buffer, head and skid entry: valid and one-hot target (load,
    // store, div, misc)
    input  logic                               xv_i,
    input  logic           [              3:0] xsel_i,
    input  logic                               sv_i,
    input  logic           [              3:0] ssel_i,
    // FMA push register (two pipes) and queues
    input  logic                               pv_i,
    input  logic           [         NFMA-1:0] q_empty_i,
    // outputs (flops)
    output logic           [ogv_pkg::NCGR-1:0] wake_o,       // per region
    output logic           [         NFMA-1:0] fma_busy_o,   // pipe queue holds a uop
    output logic                               idle_o        // nothing held for any unit
);

  import ogv_pkg::*;

  localparam int unsigned XS_LD = 0;
  localparam int unsigned XS_ST = 1;
  localparam int unsigned XS_DIV = 2;
  localparam int unsigned XS_MISC = 3;

  if (NFMA < 1 || NFMA > 2) begin : g_chk
    $fatal(1, "ogv_issue_cg: NFMA must be 1 or 2");
  end

  logic [NCGR-1:0] wake_d;
  logic            is_fma;
  logic            is_div;
  logic            is_misc;
  logic            is_ld;
  logic            is_st;

  assign is_fma  = dec_valid_i && (dec_unit_i == UNIT_FMA);
  assign is_div  = dec_valid_i && (dec_unit_i == UNIT_DIV);
  assign is_misc = dec_valid_i && (dec_unit_i == UNIT_MISC);
  assign is_ld   = dec_valid_i && (dec_unit_i == UNIT_LOAD);
  assign is_st   = dec_valid_i && (dec_unit_i == UNIT_STORE);

  always_comb begin
    wake_d           = '0;
    wake_d[CGR_FMA0] = is_fma;
    wake_d[CGR_FMA1] = is_fma && (NFMA > 1);
    wake_d[CGR_DIV]  = is_div || (xv_i && xsel_i[XS_DIV]) || (sv_i && ssel_i[XS_DIV]);
    wake_d[CGR_MISC] = is_misc || (xv_i && xsel_i[XS_MISC]) || (sv_i && ssel_i[XS_MISC]);
    wake_d[CGR_LD]   = is_ld || (xv_i && xsel_i[XS_LD]) || (sv_i && ssel_i[XS_LD]);
    wake_d[CGR_ST]   = is_st || (xv_i && xsel_i[XS_ST]) || (sv_i && ssel_i[XS_ST]);
    wake_d[CGR_HB]   = is_fma || is_div || is_misc || is_ld;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      wake_o <= '0;
    end else begin
      wake_o <= wake_d;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      fma_busy_o <= '0;
      idle_o     <= 1'b0;
    end else begin
      fma_busy_o <= ~q_empty_i;
      idle_o     <= !dec_valid_i && !xv_i && !sv_i && !pv_i && (&q_empty_i);
    end
  end

endmodule
