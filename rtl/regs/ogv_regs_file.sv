// ogv_regs_file: core-domain registers of the register block (clk).
// Function : performs the register accesses that arrive from the pclk front
//            end (one at a time): control, interrupt enable and status (W1C),
//            the shadow set (watchdog limit, AXI timeout, AXI attributes, MPU
//            regions) and its atomic apply into the core at a safe point,
//            read-only identification, status and performance counters, and
//            the safety-manager and lane-compare registers, and the VRF
//            scrubber's registers (shadowed enable and interval, status).
//            Drives the interrupt outputs.
// Latency  : an access is performed in the cycle req_valid_i is high; its
//            reply (read data, or zero for a write) is offered the next cycle.
//            The shadow set is applied in the first cycle with a pending apply
//            and the core idle. irq_*_o follow the status one cycle later.
// Handshake: req_valid_i is a one-cycle pulse with req_i; the reply is held
//            on rsp_valid_o/rsp_rdata_o until rsp_ready_i.
module ogv_regs_file #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
) (
    // clock and reset (clk domain)
    input  logic                                              clk,
    input  logic                                              rst_ni,
    // register access from the pclk front end (through the crossing)
    input  logic                                              req_valid_i,
    input  ogv_regs_pkg::req_t                                req_i,
    // reply to the front end (into the crossing)
    output logic                                              rsp_valid_o,
    input  logic                                              rsp_ready_i,
    output logic                   [ogv_pkg::AXIL_DATA_W-1:0] rsp_rdata_o,
    // core side
           ogv_regs_if.regs                                   core,
    // safety manager
           ogv_safety_regs_if.regs                            saf,
    // VRF scrubber
           ogv_scrub_if.regs                                  scrub,
    // interrupts (registered)
    output logic                                              irq_done_o,
    output logic                                              irq_fault_o
);

  import ogv_pkg::*;
  import ogv_regs_pkg::*;

  localparam int unsigned NMPU = CFG.nmpu;
  localparam int unsigned WA = WORD_ADDR_W;
  localparam int unsigned DW = DATA_W;
  localparam int unsigned NIRQ = 2;
  localparam int unsigned MPU_W0 = 32'(REG_MPU_BASE0) >> 2;  // word address of region 0
  localparam int unsigned CNT_W0 = 32'(REG_SAF_CNT0) >> 2;
  localparam int unsigned RCNT_W0 = 32'(REG_SAF_RCNT0) >> 2;
  localparam logic [31:0] CFG0_VAL = {
    8'(CFG.nmpu), 8'(CFG.vlen / 64), 8'(CFG.nfma), 8'(CFG.nlanes)
  };
  localparam logic [31:0] CFG1_VAL = {
    8'(CFG.nwr_out), 8'(CFG.nrd_out), 8'(CFG.cq_depth), 8'(CFG.cmdq_depth)
  };

  if (!cfg_legal(CFG)) begin : g_chk
    $fatal(1, "ogv_regs_file: illegal configuration");
  end

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  logic                   wr;
  logic [         WA-1:0] addr;
  logic [AXIL_ADDR_W-1:0] baddr;  // byte address of the register
  logic [         DW-1:0] wmask;  // byte strobes expanded to bits
  logic [            7:0] wbits0;  // written bits of byte 0 (W1C, W1S fields)
  logic                   mpu_hit;
  logic [            3:0] mpu_idx;
  logic [            1:0] mpu_ofs;
  logic                   cnt_hit;
  logic [            2:0] cnt_idx;
  logic                   rcnt_hit;
  logic [            3:0] rcnt_idx;

  assign wr    = req_valid_i && req_i.we;
  assign addr  = req_i.addr;
  assign baddr = {req_i.addr, 2'b00};

  always_comb begin
    for (int unsigned b = 0; b < STRB_W; b++) wmask[8*b+:8] = {8{req_i.wstrb[b]}};
  end
  assign wbits0   = req_i.wdata[7:0] & {8{req_i.wstrb[0]}};

  assign mpu_hit  = (32'(addr) >= MPU_W0) && (32'(addr) < MPU_W0 + 4 * NMPU);
  assign mpu_idx  = 4'((32'(addr) - MPU_W0) >> 2);
  assign mpu_ofs  = addr[1:0];
  assign cnt_hit  = (32'(addr) >= CNT_W0) && (32'(addr) < CNT_W0 + NFSRC);
  assign cnt_idx  = 3'(32'(addr) - CNT_W0);
  assign rcnt_hit = (32'(addr) >= RCNT_W0) && (32'(addr) < RCNT_W0 + NRBLK);
  assign rcnt_idx = 4'(32'(addr) - RCNT_W0);

  function automatic logic [DW-1:0] merge(logic [DW-1:0] old, logic [DW-1:0] data,
                                          logic [DW-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // ---------------------------------------------------------------------------
  // Shadow set (written by software) and applied set (seen by the core)
  // ---------------------------------------------------------------------------
  core_cfg_t              shadow_cfg_q;
  core_cfg_t              applied_cfg_q;
  mpu_region_t [NMPU-1:0] shadow_mpu_q;
  mpu_region_t [NMPU-1:0] applied_mpu_q;
  logic                   apply_pend_q;
  logic                   apply_now;
  logic        [  DW-1:0] attr_word;

  assign apply_now = apply_pend_q && core.status.idle;

  always_comb begin
    attr_word                      = '0;
    attr_word[ATTR_ARCACHE_LSB+:4] = shadow_cfg_q.arcache;
    attr_word[ATTR_AWCACHE_LSB+:4] = shadow_cfg_q.awcache;
    attr_word[ATTR_ARPROT_LSB+:3]  = shadow_cfg_q.arprot;
    attr_word[ATTR_AWPROT_LSB+:3]  = shadow_cfg_q.awprot;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      shadow_cfg_q          <= '0;
      shadow_cfg_q.arcache  <= CACHE_RESET;
      shadow_cfg_q.awcache  <= CACHE_RESET;
      applied_cfg_q         <= '0;
      applied_cfg_q.arcache <= CACHE_RESET;
      applied_cfg_q.awcache <= CACHE_RESET;
      shadow_mpu_q          <= '0;
      applied_mpu_q         <= '0;
      apply_pend_q          <= 1'b0;
    end else begin
      if (wr && baddr == REG_WDOG_LIMIT) begin
        shadow_cfg_q.wdog_limit <= merge(shadow_cfg_q.wdog_limit, req_i.wdata, wmask);
      end
      if (wr && baddr == REG_AXI_TIMEOUT) begin
        shadow_cfg_q.axi_timeout <= merge(shadow_cfg_q.axi_timeout, req_i.wdata, wmask);
      end
      if (wr && baddr == REG_AXI_ATTR) begin
        // cache fields in byte 0, protection fields in byte 1
        if (req_i.wstrb[0]) begin
          shadow_cfg_q.arcache <= req_i.wdata[ATTR_ARCACHE_LSB+:4];
          shadow_cfg_q.awcache <= req_i.wdata[ATTR_AWCACHE_LSB+:4];
        end
        if (req_i.wstrb[1]) begin
          shadow_cfg_q.arprot <= req_i.wdata[ATTR_ARPROT_LSB+:3];
          shadow_cfg_q.awprot <= req_i.wdata[ATTR_AWPROT_LSB+:3];
        end
      end
      if (wr && mpu_hit) begin
        case (mpu_ofs)
          2'd0: shadow_mpu_q[mpu_idx].base <= merge(shadow_mpu_q[mpu_idx].base, req_i.wdata, wmask);
          2'd1:
          shadow_mpu_q[mpu_idx].limit <= merge(shadow_mpu_q[mpu_idx].limit, req_i.wdata, wmask);
          2'd2: begin
            if (req_i.wstrb[0]) begin
              shadow_mpu_q[mpu_idx].en <= req_i.wdata[MPU_EN];
              shadow_mpu_q[mpu_idx].rd <= req_i.wdata[MPU_RD];
              shadow_mpu_q[mpu_idx].wr <= req_i.wdata[MPU_WR];
            end
          end
          default: ;
        endcase
      end
      // Apply: the whole set at once, only while the core is idle. A write of
      // SHADOW_APPLY in the same cycle keeps (or sets) the request.
      if (apply_now) begin
        applied_cfg_q <= shadow_cfg_q;
        applied_mpu_q <= shadow_mpu_q;
        apply_pend_q  <= 1'b0;
      end
      if (wr && baddr == REG_CTRL && wbits0[CTRL_SHADOW_APPLY]) apply_pend_q <= 1'b1;
    end
  end

  assign core.cfg = applied_cfg_q;
  assign core.mpu = applied_mpu_q;

  // ---------------------------------------------------------------------------
  // Clock gating: CG_CTRL (RW, not shadowed), registered into the core
  // ---------------------------------------------------------------------------
  logic cg_dis_q;
  logic cg_dis_out_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      cg_dis_q     <= 1'b0;
      cg_dis_out_q <= 1'b0;
    end else begin
      if (wr && baddr == REG_CG_CTRL && req_i.wstrb[0]) cg_dis_q <= req_i.wdata[CG_CTRL_DIS];
      cg_dis_out_q <= cg_dis_q;
    end
  end

  assign core.cg_dis = cg_dis_out_q;

  // Gated-cycle counters: PERF_GATED(r) at REG_PERF_GATED0 + 4 r.
  localparam int unsigned GATED_W0 = 32'(REG_PERF_GATED0) >> 2;
  logic                    gated_hit;
  logic [$clog2(NCGR)-1:0] gated_idx;

  assign gated_hit = (32'(addr) >= GATED_W0) && (32'(addr) < GATED_W0 + NCGR);
  assign gated_idx = ($clog2(NCGR))'(32'(addr) - GATED_W0);

  // ---------------------------------------------------------------------------
  // VRF scrubber: shadowed enable and interval, applied with the shadow set
  // ---------------------------------------------------------------------------
  scrub_cfg_t          scrub_shadow_q;
  scrub_cfg_t          scrub_applied_q;
  logic       [DW-1:0] scrub_ctrl_word;
  logic       [DW-1:0] scrub_ivl_word;
  logic       [DW-1:0] scrub_status_word;
  logic       [DW-1:0] scrub_ue_slot_word;
  logic                scrub_hit;
  logic       [DW-1:0] scrub_rdata;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      scrub_shadow_q           <= '0;
      scrub_shadow_q.interval  <= SCRUB_IVL_RESET;
      scrub_applied_q          <= '0;
      scrub_applied_q.interval <= SCRUB_IVL_RESET;
    end else begin
      if (wr && baddr == REG_SCRUB_CTRL && req_i.wstrb[0]) begin
        scrub_shadow_q.en <= req_i.wdata[SCRUB_CTRL_EN];
      end
      if (wr && baddr == REG_SCRUB_INTERVAL) begin
        scrub_shadow_q.interval <=
            SCRUB_IVL_W'(merge(DW'(scrub_shadow_q.interval), req_i.wdata, wmask));
      end
      if (apply_now) scrub_applied_q <= scrub_shadow_q;
    end
  end

  assign scrub.cfg = scrub_applied_q;

  always_comb begin
    scrub_ctrl_word                                 = '0;
    scrub_ctrl_word[SCRUB_CTRL_EN]                  = scrub_shadow_q.en;
    scrub_ivl_word                                  = DW'(scrub_shadow_q.interval);
    scrub_status_word                               = '0;
    scrub_status_word[SCRUB_POS_W-1:0]              = scrub.status.pos;
    scrub_status_word[SCRUB_PASS_LSB+:SCRUB_PASS_W] = scrub.status.passes;
    scrub_ue_slot_word                              = '0;
    scrub_ue_slot_word[SCRUB_POS_W-1:0]             = scrub.status.ue_slot;
    scrub_ue_slot_word[SCRUB_UE_VALID]              = scrub.status.ue_valid;
  end

  // Read data of the scrubber's registers (scrub_hit: one of them addressed).
  always_comb begin
    scrub_hit   = 1'b1;
    scrub_rdata = '0;
    case (baddr)
      REG_SCRUB_CTRL:     scrub_rdata = scrub_ctrl_word;
      REG_SCRUB_INTERVAL: scrub_rdata = scrub_ivl_word;
      REG_SCRUB_STATUS:   scrub_rdata = scrub_status_word;
      REG_SCRUB_CE:       scrub_rdata = DW'(scrub.status.ce_cnt);
      REG_SCRUB_UE:       scrub_rdata = DW'(scrub.status.ue_cnt);
      REG_SCRUB_UE_SLOT:  scrub_rdata = scrub_ue_slot_word;
      default:            scrub_hit = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Interrupts: enable (RW), status (W1C; an event wins over a clear)
  // ---------------------------------------------------------------------------
  logic [NIRQ-1:0] irq_en_q;
  logic [NIRQ-1:0] irq_status_q;
  logic [NIRQ-1:0] irq_set;
  logic [NIRQ-1:0] irq_clr;
  logic            irq_done_q;
  logic            irq_fault_q;

  always_comb begin
    irq_set            = '0;
    irq_set[IRQ_DONE]  = core.done_evt;
    irq_set[IRQ_FAULT] = saf.irq_req;
    irq_clr            = '0;
    if (wr && baddr == REG_IRQ_STATUS) irq_clr = wbits0[NIRQ-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      irq_en_q     <= '0;
      irq_status_q <= '0;
      irq_done_q   <= 1'b0;
      irq_fault_q  <= 1'b0;
    end else begin
      if (wr && baddr == REG_IRQ_EN && req_i.wstrb[0]) irq_en_q <= req_i.wdata[NIRQ-1:0];
      irq_status_q <= (irq_status_q & ~irq_clr) | irq_set;
      irq_done_q   <= irq_status_q[IRQ_DONE] && irq_en_q[IRQ_DONE];
      irq_fault_q  <= irq_status_q[IRQ_FAULT] && irq_en_q[IRQ_FAULT];
    end
  end

  assign irq_done_o  = irq_done_q;
  assign irq_fault_o = irq_fault_q;

  // ---------------------------------------------------------------------------
  // Safety manager controls: pulses decoded from writes
  // ---------------------------------------------------------------------------
  // Injection fields as last written: TARGET and PIPE in byte 0, LANE and
  // BLOCK in byte 1, SUB in byte 2 (ARM is not stored: it reads 0).
  ogv_safety_pkg::inj_target_e          inj_target_q;
  logic                        [   1:0] inj_pipe_q;
  logic                        [   2:0] inj_lane_q;
  res_block_e                           inj_block_q;
  logic                                 inj_sub_q;
  ogv_safety_pkg::inject_t              inj_new;  // fields after this write
  logic                        [DW-1:0] inject_word;

  always_comb begin
    inj_new        = '0;
    inj_new.target = inj_target_q;
    inj_new.pipe   = inj_pipe_q;
    inj_new.lane   = inj_lane_q;
    inj_new.block  = inj_block_q;
    inj_new.sub    = inj_sub_q;
    if (req_i.wstrb[0]) begin
      inj_new.target = ogv_safety_pkg::inj_target_e'(
          req_i.wdata[ogv_safety_pkg::INJ_TARGET_LSB+:2]);
      inj_new.pipe = req_i.wdata[ogv_safety_pkg::INJ_PIPE_LSB+:2];
    end
    if (req_i.wstrb[1]) begin
      inj_new.lane  = req_i.wdata[ogv_safety_pkg::INJ_LANE_LSB+:3];
      inj_new.block = res_block_e'(req_i.wdata[ogv_safety_pkg::INJ_BLOCK_LSB+:4]);
    end
    if (req_i.wstrb[2]) inj_new.sub = req_i.wdata[ogv_safety_pkg::INJ_SUB];
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      inj_target_q <= ogv_safety_pkg::INJ_RESIDUE;
      inj_pipe_q   <= '0;
      inj_lane_q   <= '0;
      inj_block_q  <= BLK_FORMAT;
      inj_sub_q    <= 1'b0;
    end else if (wr && baddr == REG_SAF_INJECT) begin
      inj_target_q <= inj_new.target;
      inj_pipe_q   <= inj_new.pipe;
      inj_lane_q   <= inj_new.lane;
      inj_block_q  <= inj_new.block;
      inj_sub_q    <= inj_new.sub;
    end
  end

  always_comb begin
    inject_word                                    = '0;
    inject_word[ogv_safety_pkg::INJ_TARGET_LSB+:2] = inj_target_q;
    inject_word[ogv_safety_pkg::INJ_PIPE_LSB+:2]   = inj_pipe_q;
    inject_word[ogv_safety_pkg::INJ_LANE_LSB+:3]   = inj_lane_q;
    inject_word[ogv_safety_pkg::INJ_BLOCK_LSB+:4]  = inj_block_q;
    inject_word[ogv_safety_pkg::INJ_SUB]           = inj_sub_q;
  end

  assign saf.inj           = inj_new;
  assign saf.inj_wr        = wr && baddr == REG_SAF_INJECT && wbits0[ogv_safety_pkg::INJ_ARM];
  assign saf.synd_clr      = wr && baddr == REG_SAF_SYND;
  assign saf.synd_clr_mask = wbits0[NFSRC-1:0];
  assign saf.cnt_clr       = wr && cnt_hit;
  assign saf.cnt_clr_idx   = cnt_idx;
  assign saf.rcnt_clr      = wr && rcnt_hit;
  assign saf.rcnt_clr_idx  = rcnt_idx;
  assign saf.lc_arm        = wr && baddr == REG_LC_CTRL && wbits0[ogv_safety_pkg::LC_ARM];
  assign saf.lc_cnt_clr    = wr && baddr == REG_LC_PASSCNT;

  // ---------------------------------------------------------------------------
  // Read multiplexer
  // ---------------------------------------------------------------------------
  logic [DW-1:0] rdata;
  logic [DW-1:0] status_word;
  logic [DW-1:0] first_word;
  logic [DW-1:0] lc_result_word;

  always_comb begin
    status_word                   = '0;
    status_word[STAT_IDLE]        = core.status.idle;
    status_word[STAT_TRAPPED]     = core.status.trapped;
    status_word[STAT_SHADOW_PEND] = apply_pend_q;
    // The watchdog status is the safety manager's watchdog syndrome bit: held
    // until software clears the source in SAF_SYND.
    status_word[STAT_WATCHDOG]    = saf.synd[ogv_pkg::FSRC_WATCHDOG];
    status_word[STAT_AXI_TIMEOUT] = core.status.axi_timeout;
    status_word[STAT_ECC_CE]      = core.status.ecc_ce;
    status_word[STAT_ECC_UE]      = core.status.ecc_ue;
    status_word[STAT_QUIESCED]    = core.status.quiesced;
  end

  always_comb begin
    first_word                                     = '0;
    first_word[ogv_safety_pkg::FIRST_SRC_LSB+:3]   = saf.first.info.src;
    first_word[ogv_safety_pkg::FIRST_PIPE_LSB+:2]  = saf.first.info.pipe;
    first_word[ogv_safety_pkg::FIRST_LANE_LSB+:3]  = saf.first.info.lane;
    first_word[ogv_safety_pkg::FIRST_BLOCK_LSB+:4] = saf.first.info.block;
    first_word[ogv_safety_pkg::FIRST_SUB]          = saf.first.info.sub;
    first_word[ogv_safety_pkg::FIRST_VALID]        = saf.first.valid;
  end

  always_comb begin
    lc_result_word                                    = '0;
    lc_result_word[ogv_safety_pkg::LCR_PASSES_LSB+:8] = saf.lc_last.res.passes;
    lc_result_word[ogv_safety_pkg::LCR_BEAT_LSB+:4]   = saf.lc_last.res.beat;
    lc_result_word[ogv_safety_pkg::LCR_PAIR_LSB+:3]   = saf.lc_last.res.pair;
    lc_result_word[ogv_safety_pkg::LCR_PASS_LSB+:2]   = saf.lc_last.res.pass;
    lc_result_word[ogv_safety_pkg::LCR_RES]           = saf.lc_last.res.res_mis;
    lc_result_word[ogv_safety_pkg::LCR_FLAGS]         = saf.lc_last.res.flg_mis;
    lc_result_word[ogv_safety_pkg::LCR_PPB_LSB+:3]    = saf.lc_last.res.ppb;
    lc_result_word[ogv_safety_pkg::LCR_VALID]         = saf.lc_last.valid;
  end

  always_comb begin
    rdata = '0;
    if (mpu_hit) begin
      case (mpu_ofs)
        2'd0:    rdata = shadow_mpu_q[mpu_idx].base;
        2'd1:    rdata = shadow_mpu_q[mpu_idx].limit;
        2'd2: begin
          rdata[MPU_EN] = shadow_mpu_q[mpu_idx].en;
          rdata[MPU_RD] = shadow_mpu_q[mpu_idx].rd;
          rdata[MPU_WR] = shadow_mpu_q[mpu_idx].wr;
        end
        default: rdata = '0;
      endcase
    end else if (cnt_hit) begin
      rdata = 32'(saf.cnt[cnt_idx]);
    end else if (rcnt_hit) begin
      rdata = 32'(saf.rcnt[rcnt_idx]);
    end else if (gated_hit) begin
      rdata = core.status.perf_gated[gated_idx];
    end else if (scrub_hit) begin
      rdata = scrub_rdata;
    end else begin
      case (baddr)
        REG_ID:          rdata = OGV_ID;
        REG_VERSION:     rdata = OGV_VERSION;
        REG_CFG0:        rdata = CFG0_VAL;
        REG_CFG1:        rdata = CFG1_VAL;
        REG_CTRL:        rdata = '0;
        REG_STATUS:      rdata = status_word;
        REG_IRQ_EN:      rdata = 32'(irq_en_q);
        REG_IRQ_STATUS:  rdata = 32'(irq_status_q);
        REG_WDOG_LIMIT:  rdata = shadow_cfg_q.wdog_limit;
        REG_AXI_TIMEOUT: rdata = shadow_cfg_q.axi_timeout;
        REG_AXI_ATTR:    rdata = attr_word;
        REG_CG_CTRL:     rdata = 32'(cg_dis_q);
        REG_PERF_CYCLES: rdata = core.status.perf_cycles;
        REG_PERF_CMDS:   rdata = core.status.perf_cmds;
        REG_PERF_FMA:    rdata = core.status.perf_fma_beats;
        REG_PERF_RBEATS: rdata = core.status.perf_rbeats;
        REG_PERF_STALL:  rdata = core.status.perf_stall;
        REG_SAF_SYND:    rdata = 32'(saf.synd);
        REG_SAF_FIRST:   rdata = first_word;
        REG_SAF_LEVEL:   rdata = 32'(saf.level);
        REG_SAF_INJECT:  rdata = inject_word;
        REG_LC_CTRL:     rdata = '0;
        REG_LC_STATUS:   rdata = 32'(saf.lc_status);
        REG_LC_PASSCNT:  rdata = 32'(saf.lc_passcnt);
        REG_LC_RESULT:   rdata = lc_result_word;
        default:         rdata = '0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Reply: held until the crossing takes it
  // ---------------------------------------------------------------------------
  logic          rsp_pend_q;
  logic [DW-1:0] rsp_rdata_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      rsp_pend_q <= 1'b0;
    end else if (req_valid_i) begin
      rsp_pend_q <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid_i) rsp_rdata_q <= req_i.we ? '0 : rdata;
  end

  assign rsp_valid_o = rsp_pend_q;
  assign rsp_rdata_o = rsp_rdata_q;

endmodule
