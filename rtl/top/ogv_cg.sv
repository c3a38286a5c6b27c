// ogv_cg: clock gating of the datapath regions and the quiesce handshake.
// Function : one ogv_cg_region per gated region (ogv_pkg::cg_region_e: FMA
//            pipes, divide, misc and convert, LSU load and store data paths,
//            history-buffer storage) with its registered busy and wake terms,
//            the gated clocks, the gated flags for the counters, and the
//            quiesce sequencer (ogv_quiesce) with the scrubber pause. The
//            gating disable is overridden while a quiesce request is applied.
// Latency  : see ogv_cg_region and ogv_quiesce.
// Handshake: quiesce_req_i / quiesce_ack_o four-phase (clock gating chapter).
module ogv_cg #(
    parameter  ogv_pkg::cfg_t CFG  = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NFMA = CFG.nfma,
    localparam int unsigned   NR   = ogv_pkg::NCGR
) (
    input  logic            clk,
    input  logic            rst_ni,
    input  logic            test_en_i,      // top-level test mode: every gate open
    input  logic            cg_dis_i,       // CG_CTRL.DIS
    // busy terms (flops of the owning units)
    input  logic [NFMA-1:0] fma_qbusy_i,    // issue: pipe queue holds a uop
    input  logic [NFMA-1:0] fma_flt_i,      // pipe: a stage holds a step
    input  logic            div_idle_i,     // divide unit idle
    input  logic            misc_idle_i,    // misc pipe idle
    input  logic            ld_busy_i,      // LSU load path busy
    input  logic            st_busy_i,      // LSU store table not empty
    input  logic            hb_busy_i,      // history buffer holds or reserves
    // wake terms (flops)
    input  logic [  NR-1:0] iss_wake_i,     // issue unit, per region
    input  logic            inj_i,          // safety manager injection request
    // gated clocks and flags
    output logic [NFMA-1:0] clk_fma_o,
    output logic            clk_div_o,
    output logic            clk_misc_o,
    output logic            clk_ld_o,
    output logic            clk_st_o,
    output logic            clk_hb_o,
    output logic [  NR-1:0] en_o,           // functional enables
    output logic [  NR-1:0] gated_o,        // gated flags (counters)
    // quiesce
    input  logic            quiesce_req_i,
    output logic            quiesce_ack_o,
    input  logic            fe_idle_i,
    input  logic            iss_idle_i,
    input  logic            commit_idle_i,
    input  logic            rsp_empty_i,
    input  logic            buserr_idle_i,
    input  logic            init_done_i,
    input  logic            scrub_idle_i,
    input  logic            tmo_seen_i,     // AXI-timeout syndrome bit set
    output logic            stop_o,         // command port stop at a boundary
    output logic            scrub_pause_o
);

  import ogv_pkg::*;

  if (NFMA < 1 || NFMA > 2) begin : g_chk
    $fatal(1, "ogv_cg: NFMA must be 1 or 2");
  end

  logic          q_req;  // quiesce request applied
  logic          force_on;
  logic [NR-1:0] busy;
  logic [NR-1:0] wake;
  logic [NR-1:0] clk_g;
  logic [NR-1:0] present;

  assign force_on = cg_dis_i && !q_req;

  always_comb begin
    busy           = '0;
    busy[CGR_FMA0] = fma_qbusy_i[0] || fma_flt_i[0];
    busy[CGR_DIV]  = !div_idle_i;
    busy[CGR_MISC] = !misc_idle_i;
    busy[CGR_LD]   = ld_busy_i;
    busy[CGR_ST]   = st_busy_i;
    busy[CGR_HB]   = hb_busy_i;
    wake           = iss_wake_i;
    wake[CGR_FMA0] = iss_wake_i[CGR_FMA0] || inj_i;
    wake[CGR_DIV]  = iss_wake_i[CGR_DIV] || inj_i;
    wake[CGR_MISC] = iss_wake_i[CGR_MISC] || inj_i;
    present        = '1;
    if (NFMA > 1) begin
      busy[CGR_FMA1] = fma_qbusy_i[NFMA-1] || fma_flt_i[NFMA-1];
      wake[CGR_FMA1] = iss_wake_i[CGR_FMA1] || inj_i;
    end else begin
      present[CGR_FMA1] = 1'b0;
    end
  end

  for (genvar r = 0; r < NR; r++) begin : g_region
    if ((r != int'(CGR_FMA1)) || (NFMA > 1)) begin : g_on
      ogv_cg_region u_region (
          .clk_i    (clk),
          .rst_ni   (rst_ni),
          .test_en_i(test_en_i),
          .force_i  (force_on),
          .busy_i   (busy[r]),
          .wake_i   (wake[r]),
          .clk_o    (clk_g[r]),
          .en_o     (en_o[r]),
          .gated_o  (gated_o[r])
      );
    end else begin : g_off
      // Absent region (one FMA pipe): no gate, never counted as gated.
      assign clk_g[r]   = 1'b0;
      assign en_o[r]    = 1'b0;
      assign gated_o[r] = 1'b0;
    end
  end

  assign clk_fma_o[0] = clk_g[CGR_FMA0];
  if (NFMA > 1) begin : g_fma1
    assign clk_fma_o[NFMA-1] = clk_g[CGR_FMA1];
  end else begin : g_no_fma1
    logic unused_clk;  // the absent pipe's constant clock
    assign unused_clk = clk_g[CGR_FMA1];
  end
  assign clk_div_o  = clk_g[CGR_DIV];
  assign clk_misc_o = clk_g[CGR_MISC];
  assign clk_ld_o   = clk_g[CGR_LD];
  assign clk_st_o   = clk_g[CGR_ST];
  assign clk_hb_o   = clk_g[CGR_HB];

  // Quiesce: every present region gated. A transaction that timed out keeps
  // its load slot or store entry until reset (load-store unit chapter), so
  // with the AXI-timeout syndrome bit set the drain does not wait for the
  // LSU data paths to gate.
  logic [NR-1:0] drain_mask;
  logic          all_gated;

  always_comb begin
    drain_mask = present;
    if (tmo_seen_i) begin
      drain_mask[CGR_LD] = 1'b0;
      drain_mask[CGR_ST] = 1'b0;
    end
  end

  assign all_gated = &(gated_o | ~drain_mask);

  ogv_quiesce u_quiesce (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .req_i        (quiesce_req_i),
      .ack_o        (quiesce_ack_o),
      .fe_idle_i    (fe_idle_i),
      .iss_idle_i   (iss_idle_i),
      .commit_idle_i(commit_idle_i),
      .rsp_empty_i  (rsp_empty_i),
      .buserr_idle_i(buserr_idle_i),
      .init_done_i  (init_done_i),
      .scrub_idle_i (scrub_idle_i),
      .all_gated_i  (all_gated),
      .req_o        (q_req),
      .scrub_pause_o(scrub_pause_o)
  );

  assign stop_o = q_req;

endmodule
