// ogv_issue_tb: unit-test harness of ogv_issue and the FMA pipes.
// Function : ogv_issue and CFG.nfma ogv_fma_pipe instances with a behavioural
//            register file (synchronous reads, per-lane writes, write events in
//            the write cycle, a back door for loading and reading registers),
//            a completion-queue allocator that counts tags, and flat ports for
//            the test: uop fields in, completions, VRF writes and launch
//            events out.
// Latency  : VRF read data the cycle after the request; writes visible to
//            reads of the next cycle.
// Handshake: uop_valid_i/uop_ready_o; the test holds the uop until ready.
module ogv_issue_tb #(
    parameter  int unsigned   CONFIG = ogv_pkg::CONFIG_EDGE,
    localparam ogv_pkg::cfg_t CFG    = ogv_pkg::cfg_select(CONFIG),
    localparam int unsigned   NFMA   = CFG.nfma,
    localparam int unsigned   BW     = ogv_pkg::beat_w(CFG),
    localparam int unsigned   NL     = CFG.nlanes
) (
    // clock and reset
    input  logic                                   clk,
    input  logic                                   rst_ni,
    // uop fields
    input  logic                                   uop_valid_i,
    output logic                                   uop_ready_o,
    input  logic [                    2:0]         uop_unit_i,
    input  logic [                    5:0]         uop_funct_i,
    input  logic [                    1:0]         uop_fmt_i,
    input  logic                                   uop_widen_i,
    input  logic                                   uop_vscalar_i,
    input  logic [                    2:0]         uop_rm_i,
    input  logic [                    4:0]         uop_trap_en_i,
    input  logic [                    4:0]         uop_vd_i,
    input  logic [                    4:0]         uop_vs1_i,
    input  logic [                    4:0]         uop_vs2_i,
    input  logic                                   uop_rd_vd_i,
    input  logic                                   uop_rd_vs1_i,
    input  logic                                   uop_rd_vs2_i,
    input  logic                                   uop_wr_vd_i,
    input  logic [                   63:0]         uop_scalar_i,
    input  logic [                   11:0]         uop_vl_i,
    input  logic [ogv_pkg::GRP_BEAT_W-1:0]         uop_src_beats_i,
    input  logic [ogv_pkg::GRP_BEAT_W-1:0]         uop_dst_beats_i,
    // allocation and flush control
    input  logic                                   alloc_ready_i,
    input  logic                                   flush_i,
    input  logic                                   init_busy_i,
    // register file back door (use while no write is in flight)
    input  logic                                   bd_we_i,
    input  logic [                    5:0]         bd_slot_i,
    input  logic [                 BW-1:0]         bd_wdata_i,
    output logic [                 BW-1:0]         bd_rdata_o,
    // completions per pipe
    output logic [               NFMA-1:0]         cpl_valid_o,
    output logic [               NFMA-1:0][   4:0] cpl_tag_o,
    output logic [               NFMA-1:0][   4:0] cpl_flags_o,
    output logic [               NFMA-1:0]         cpl_trap_o,
    output logic [               NFMA-1:0]         cpl_mcheck_o,
    output logic [               NFMA-1:0][  15:0] cpl_elem_o,
    // VRF writes per pipe (the write checker of the test)
    output logic [               NFMA-1:0]         wr_valid_o,
    output logic [               NFMA-1:0][   6:0] wr_slot_o,
    output logic [               NFMA-1:0][BW-1:0] wr_data_o,
    output logic [               NFMA-1:0][NL-1:0] wr_we_o,
    // launch events per pipe (a beat with a write started), issue stalls
    output logic [               NFMA-1:0]         beat_o,
    output logic [               NFMA-1:0][   6:0] beat_slot_o,
    output logic                                   stall_o,
    output logic                                   alloc_o
);

  import ogv_pkg::*;

  localparam int unsigned NS = ogv_pkg::nslot(CFG);
  localparam int unsigned NBANK = CFG.nbank;

  ogv_uop_if uop_dec ();
  ogv_alloc_if alloc ();
  ogv_ctl_if ctl ();
  ogv_uop_if ld_uop ();
  ogv_uop_if st_uop ();
  ogv_uop_if div_uop ();
  ogv_uop_if misc_uop ();
  ogv_fma_beat_if #(.CFG(CFG)) fma_beat[NFMA] ();
  ogv_sb_if #(.CFG(CFG)) sb_ld ();
  ogv_sb_if #(.CFG(CFG)) sb_st ();
  ogv_sb_if #(.CFG(CFG)) sb_div ();
  ogv_sb_if #(.CFG(CFG)) sb_misc ();
  ogv_wr_evt_if wr_evt[NBANK] ();
  ogv_vrf_rd_if #(.CFG(CFG)) fma_rd[NFMA*3] ();
  ogv_vrf_wr_if #(.CFG(CFG)) fma_wr[NFMA] ();
  ogv_fwd_if #(.CFG(CFG)) fwd_early[NFMA] ();
  ogv_fwd_if #(.CFG(CFG)) fwd_final[NFMA] ();
  ogv_fwd_if #(
      .CFG  (CFG),
      .PAR_W(GEN_W)
  ) fwd_misc ();
  ogv_cpl_if cpl_b[NFMA] ();

  // uop assembly
  always_comb begin
    uop_dec.uop           = '0;
    uop_dec.valid         = uop_valid_i;
    uop_dec.uop.unit      = unit_e'(uop_unit_i);
    uop_dec.uop.cls       = CLS_FMA;
    uop_dec.uop.funct     = uop_funct_i;
    uop_dec.uop.fmt       = fp_fmt_e'(uop_fmt_i);
    uop_dec.uop.widen     = uop_widen_i;
    uop_dec.uop.vscalar   = uop_vscalar_i;
    uop_dec.uop.rm        = rm_e'(uop_rm_i);
    uop_dec.uop.trap_en   = uop_trap_en_i;
    uop_dec.uop.vd        = uop_vd_i;
    uop_dec.uop.vs1       = uop_vs1_i;
    uop_dec.uop.vs2       = uop_vs2_i;
    uop_dec.uop.rd_vd     = uop_rd_vd_i;
    uop_dec.uop.rd_vs1    = uop_rd_vs1_i;
    uop_dec.uop.rd_vs2    = uop_rd_vs2_i;
    uop_dec.uop.wr_vd     = uop_wr_vd_i;
    uop_dec.uop.scalar    = uop_scalar_i;
    uop_dec.uop.vl        = uop_vl_i;
    uop_dec.uop.src_beats = uop_src_beats_i;
    uop_dec.uop.dst_beats = uop_dst_beats_i;
  end
  assign uop_ready_o = uop_dec.ready;

  // allocator: tags in order
  tag_t tag_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) tag_q <= '0;
    else if (alloc.valid && alloc.ready) tag_q <= tag_q + 1'b1;
  end
  assign alloc.ready = alloc_ready_i;
  assign alloc.tag   = tag_q;
  assign alloc_o     = alloc.valid && alloc.ready;

  // commit broadcast
  always_comb begin
    ctl.commit_valid = 1'b0;
    ctl.commit_tag   = '0;
    ctl.flush        = flush_i;
    ctl.trapped      = 1'b0;
    ctl.vcfg_valid   = 1'b0;
    ctl.vcfg         = '0;
    ctl.cq_busy      = 1'b0;
    ctl.lsu_wr_idle  = 1'b1;
  end

  // LSU side: queues always ready, no read events
  assign ld_uop.ready      = 1'b1;
  assign st_uop.ready      = 1'b1;
  assign sb_ld.evt_valid   = 1'b0;
  assign sb_ld.evt_slot    = '0;
  assign sb_ld.evt_par     = '0;
  assign sb_st.evt_valid   = 1'b0;
  assign sb_st.evt_slot    = '0;
  assign sb_st.evt_par     = '0;

  // Divide unit: queue always ready, no read events (the bench drives no DIV
  // uops).
  assign div_uop.ready     = 1'b1;
  assign sb_div.evt_valid  = 1'b0;
  assign sb_div.evt_slot   = '0;
  assign sb_div.evt_par    = '0;

  // The misc pipe is not part of this bench (the stimulus has no MISC uops).
  assign misc_uop.ready    = 1'b1;
  assign sb_misc.evt_valid = 1'b0;
  assign sb_misc.evt_slot  = '0;
  assign sb_misc.evt_par   = '0;
  assign fwd_misc.valid    = 1'b0;
  assign fwd_misc.slot     = '0;
  assign fwd_misc.par      = '0;
  assign fwd_misc.data     = '0;
  assign fwd_misc.lane_we  = '0;

  ogv_issue #(
      .CFG(CFG)
  ) u_issue (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .uop_i           (uop_dec),
      .alloc           (alloc),
      .ctl             (ctl),
      .flush_gate_i    (flush_i),
      .ld_uop          (ld_uop),
      .st_uop          (st_uop),
      .div_uop         (div_uop),
      .misc_uop        (misc_uop),
      .fma_beat        (fma_beat),
      .fma_rd          (fma_rd),
      .sb_ld           (sb_ld),
      .sb_st           (sb_st),
      .sb_div          (sb_div),
      .sb_misc         (sb_misc),
      .wr_evt          (wr_evt),
      .vrf_init_busy_i (init_busy_i),
      .misc_pend_i     (1'b0),
      .misc_pend_slot_i('0),
      .misc_pend_par_i ('0),
      .perf_stall_o    (stall_o),
      .lc_armed_i      (1'b0),
      .lc_take_o       (),
      .lc_diag_o       (),
      .cg_wake_o       (),
      .cg_fma_busy_o   (),
      .idle_o          ()
  );

  logic  [NFMA-1:0]         w_req;
  slot_t [NFMA-1:0]         w_slot;
  logic  [NFMA-1:0]         w_par;
  tag_t  [NFMA-1:0]         w_tag;
  logic  [NFMA-1:0][BW-1:0] w_data;
  logic  [NFMA-1:0][NL-1:0] w_we;

  for (genvar p = 0; p < NFMA; p++) begin : g_fma
    // Residue checker reports: not observed by this bench (no injection).
    ogv_fault_if res_fault[NL*ogv_pkg::FMA_NCHK_LANE] ();
    // Lane-compare diagnostic: not armed in this bench (top-level tests).
    ogv_fault_if lc_fault ();

    ogv_fma_pipe #(
        .CFG (CFG),
        .PIPE(p)
    ) u_fma_pipe (
        .clk         (clk),
        .rst_ni      (rst_ni),
        .beat        (fma_beat[p]),
        .rd          (fma_rd[3*p+:3]),
        .wr          (fma_wr[p]),
        .fwd_early   (fwd_early[p]),
        .fwd_final   (fwd_final[p]),
        .fwd_in_early(fwd_early),
        .fwd_in_final(fwd_final),
        .fwd_in_misc (fwd_misc),
        .cpl         (cpl_b[p]),
        .ctl         (ctl),
        .res_fault   (res_fault),
        .inject_i    ('0),
        .lc_fault    (lc_fault),
        .lc_end_o    (),
        .lc_res_o    (),
        .perf_beat_o (beat_o[p])
    );
    // perf_beat_o counts a beat in its C1 cycle: the slot of the launch of
    // the cycle before.
    always_ff @(posedge clk) begin
      if (fma_beat[p].valid) beat_slot_o[p] <= 7'(fma_beat[p].wr_slot);
    end
    assign cpl_valid_o[p]  = cpl_b[p].valid;
    assign cpl_tag_o[p]    = cpl_b[p].cpl.tag;
    assign cpl_flags_o[p]  = cpl_b[p].cpl.flags;
    assign cpl_trap_o[p]   = cpl_b[p].cpl.trap;
    assign cpl_mcheck_o[p] = cpl_b[p].cpl.mcheck;
    assign cpl_elem_o[p]   = cpl_b[p].cpl.elem;
    // The writeback network's rule: nothing granted or written in a flush
    // cycle (the pipe's request may be up then).
    assign fma_wr[p].gnt   = fma_wr[p].req && !flush_i;
    assign w_req[p]        = fma_wr[p].req && !flush_i;
    assign w_slot[p]       = fma_wr[p].slot;
    assign w_par[p]        = fma_wr[p].par;
    assign w_tag[p]        = fma_wr[p].tag;
    assign w_data[p]       = fma_wr[p].wdata;
    assign w_we[p]         = fma_wr[p].lane_we;
    assign wr_valid_o[p]   = fma_wr[p].req && !flush_i;
    assign wr_slot_o[p]    = 7'(fma_wr[p].slot);
    assign wr_data_o[p]    = fma_wr[p].wdata;
    assign wr_we_o[p]      = fma_wr[p].lane_we;
  end

  // behavioural register file
  logic [BW-1:0] mem_q[NS];

  for (genvar r = 0; r < NFMA * 3; r++) begin : g_rd
    logic [BW-1:0] rdata_q;
    always_ff @(posedge clk) begin
      if (fma_rd[r].req) rdata_q <= mem_q[fma_rd[r].slot[5:0]];
    end
    assign fma_rd[r].gnt   = fma_rd[r].req;
    assign fma_rd[r].rdata = rdata_q;
    assign fma_rd[r].ce    = '0;
    assign fma_rd[r].ue    = '0;
  end

  always_ff @(posedge clk) begin
    if (bd_we_i) mem_q[bd_slot_i] <= bd_wdata_i;
    for (int p = 0; p < NFMA; p++) begin
      if (w_req[p]) begin
        for (int l = 0; l < NL; l++) begin
          if (w_we[p][l]) mem_q[w_slot[p][5:0]][64*l+:64] <= w_data[p][64*l+:64];
        end
      end
    end
  end
  assign bd_rdata_o = mem_q[bd_slot_i];

  // write events in the write cycle, per bank
  for (genvar b = 0; b < NBANK; b++) begin : g_evt
    always_comb begin
      wr_evt[b].valid = 1'b0;
      wr_evt[b].slot  = '0;
      wr_evt[b].par   = 1'b0;
      wr_evt[b].tag   = '0;
      wr_evt[b].hold  = 1'b0;
      for (int p = 0; p < NFMA; p++) begin
        if (w_req[p] && (w_slot[p][0] == 1'(b))) begin
          wr_evt[b].valid = 1'b1;
          wr_evt[b].slot  = w_slot[p];
          wr_evt[b].par   = w_par[p];
          wr_evt[b].tag   = w_tag[p];
        end
      end
    end
  end

endmodule
