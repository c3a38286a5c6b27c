// ogv_cmd: command front end.
// Function : assembles s_cmd frames (ogv_cmd_frame) into a CFG.cmdq_depth
//            command queue, decodes the head (ogv_cmd_dec) one command per
//            cycle into a registered uop stage, executes configuration
//            commands in order on a speculative configuration (restored from
//            the committed copy on a flush), marks commands FLUSHED after a
//            flush until a CLRTRAP, and runs the command watchdog.
// Latency  : a one-beat frame accepted in cycle t is offered to issue in
//            cycle t+2 (queue write, decode into the uop stage).
// Handshake: s_cmd TREADY drops only while the command queue is full. uop_o is
//            valid/ready; one uop per cycle while issue accepts. In the cycle
//            of ctl.flush uop_o.valid is low, and a held uop is rewritten to
//            FLUSHED (a held CLRTRAP stays and ends the trapped state). A
//            CLRTRAP is offered only while the completion queue is empty.
module ogv_cmd #(
    parameter ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE
) (
    // clock and reset
    input  logic            clk,
    input  logic            rst_ni,
    // command stream (AXI4-Stream subordinate, 64-bit frames)
           ogv_axis_if.dst  s_cmd,
    // decoded micro-instructions to issue
           ogv_uop_if.src   uop_o,
    // commit broadcast: flush, trapped, committed configuration, progress
           ogv_ctl_if.unit  ctl,
    // VL of a fault-only-first load after its commit
           ogv_fof_if.cmd   fof,
    // register block: watchdog limit
           ogv_regs_if.cmd  regs,
    // watchdog
           ogv_fault_if.src wdog_fault,
    output logic            wdog_expired_o,
    // quiesce: stop the command port at the next boundary; idle (registered)
    input  logic            stop_i,
    output logic            idle_o
);

  import ogv_pkg::*;
  import ogv_cmd_pkg::*;

  localparam int unsigned FRAME_W = $bits(frame_t);

  if (CFG.cmdq_depth < 2) begin : g_chk_cfg
    $fatal(1, "ogv_cmd: the command queue needs at least two entries");
  end

  // ---------------------------------------------------------------------------
  // Frame assembly and command queue
  // ---------------------------------------------------------------------------
  logic   q_push;
  logic   q_pop;
  logic   q_full;
  logic   q_empty;
  frame_t q_wframe;
  frame_t q_head;
  logic   frame_bound;  // the frame assembler is at a command boundary

  ogv_cmd_frame u_frame (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .s_cmd   (s_cmd),
      .q_full_i(q_full),
      .push_o  (q_push),
      .frame_o (q_wframe),
      .stop_i  (stop_i),
      .bound_o (frame_bound)
  );

  // The queue is never flushed: commands in it at a flush are decoded as
  // FLUSHED, since each still owes a response.
  ogv_fifo #(
      .WIDTH(FRAME_W),
      .DEPTH(CFG.cmdq_depth)
  ) u_cmdq (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (q_push),
      .wdata_i(q_wframe),
      .full_o (q_full),
      .pop_i  (q_pop),
      .rdata_o(q_head),
      .empty_o(q_empty),
      .count_o()
  );

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  vcfg_t             vcfg_spec_q;  // configuration as of the last decoded command
  vcfg_t             vcfg_spec_d;
  vcfg_t             vcfg_cmt_q;  // configuration as of the last committed command
  vcfg_t             vcfg_cmt_now;  // committed copy including this cycle's update
  logic              flushing_q;
  logic              flushing_d;
  logic  [SEQ_W-1:0] seq_q;
  uop_t              dec_uop;
  vcfg_t             dec_vcfg;
  logic              dec_clrtrap;

  ogv_cmd_dec #(
      .CFG(CFG)
  ) u_dec (
      .frame_i   (q_head),
      .vcfg_i    (vcfg_spec_q),
      .flushing_i(flushing_q),
      .seq_i     (seq_q),
      .uop_o     (dec_uop),
      .vcfg_o    (dec_vcfg),
      .clrtrap_o (dec_clrtrap)
  );

  // ---------------------------------------------------------------------------
  // Fault-only-first hold: after a fault-only-first load is decoded, the
  // commands that depend on VL (vector classes and SETVL) are not decoded
  // until commit broadcasts the load's VL or a flush comes.
  // ---------------------------------------------------------------------------
  logic fof_hold_q;
  logic advance;  // a command is decoded into the output stage
  logic fof_stall;
  logic head_vl_dep;  // the command at the queue head depends on VL
  logic dec_fof;  // a fault-only-first load enters the output stage

  assign head_vl_dep = (q_head.word[CMD_CLASS_LSB+:CMD_CLASS_W] != CMD_CLASS_W'(CLS_CFG)) ||
      (q_head.word[CMD_FUNCT_LSB+:CMD_FUNCT_W] == CMD_FUNCT_W'(CFG_SETVL));
  assign fof_stall = fof_hold_q && head_vl_dep;
  assign dec_fof = advance && dec_uop.fof && (dec_uop.unit == UNIT_LOAD);

  always_ff @(posedge clk) begin
    if (!rst_ni || ctl.flush || fof.valid) fof_hold_q <= 1'b0;
    else if (dec_fof) fof_hold_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Output stage and queue pop
  // ---------------------------------------------------------------------------
  logic out_valid_q;
  logic out_valid_d;
  logic out_clrtrap_q;  // the held uop is a CLRTRAP that passes as one
  uop_t out_uop_q;
  logic xfer;  // issue takes the held uop
  logic wdog_fe_hit;  // watchdog expiry of a front-end stall
  logic wdog_mck;  // the held uop completes MCHECK WATCHDOG

  // A CLRTRAP is held until the completion queue is empty: no older command
  // can then still trap, so a trap never finds a CLRTRAP already issued
  // behind it, and "every command up to the next CLRTRAP completes FLUSHED"
  // holds for every command order and timing (the CLRTRAP is then still in
  // this stage or the command queue, where the flushing state applies).
  assign uop_o.valid = out_valid_q && !ctl.flush && !(out_clrtrap_q && ctl.cq_busy);
  assign uop_o.uop   = out_uop_q;
  assign xfer        = uop_o.valid && uop_o.ready;
  assign advance     = !ctl.flush && !q_empty && (!out_valid_q || xfer) && !fof_stall;
  assign q_pop       = advance;

  always_comb begin
    out_valid_d = out_valid_q;
    if (advance) out_valid_d = 1'b1;
    else if (xfer) out_valid_d = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= out_valid_d;
    end
  end

  // A watchdog expiry while the completion queue is empty names the held
  // uop (it has not issued): it completes MCHECK WATCHDOG without executing.
  // Not while flushing (it completes FLUSHED) and not a CLRTRAP.
  assign wdog_mck = wdog_fe_hit && out_valid_q && !out_clrtrap_q && !flushing_q && !ctl.flush;

  // A uop held at a flush is younger than the trap: it becomes FLUSHED,
  // except a CLRTRAP, which is the first CLRTRAP after the trap. It then
  // carries the committed configuration, because the configuration commands
  // decoded between the trap and it are flushed.
  always_ff @(posedge clk) begin
    if (advance) begin
      out_uop_q     <= dec_uop;
      out_clrtrap_q <= dec_clrtrap;
    end else if (ctl.flush && out_valid_q) begin
      if (out_clrtrap_q) begin
        out_uop_q.vl      <= vcfg_cmt_now.vl;
        out_uop_q.sew     <= vcfg_cmt_now.sew;
        out_uop_q.lmul    <= vcfg_cmt_now.lmul;
        out_uop_q.rm      <= vcfg_cmt_now.rm;
        out_uop_q.trap_en <= vcfg_cmt_now.trap_en;
      end else begin
        out_uop_q <= uop_flushed(out_uop_q);
      end
    end else if (wdog_mck) begin
      out_uop_q.unit       <= UNIT_NONE;
      out_uop_q.rd_vd      <= 1'b0;
      out_uop_q.rd_vs1     <= 1'b0;
      out_uop_q.rd_vs2     <= 1'b0;
      out_uop_q.wr_vd      <= 1'b0;
      out_uop_q.pre_status <= ST_MCHECK;
      out_uop_q.pre_cause  <= CAUSE_WATCHDOG;
      out_uop_q.pre_result <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration, trapped state and sequence number
  // ---------------------------------------------------------------------------
  // A fault-only-first load's VL replaces the committed and the speculative
  // VL: no command that sets VL is decoded between the load and its commit.
  always_comb begin
    vcfg_cmt_now = ctl.vcfg_valid ? ctl.vcfg : vcfg_cmt_q;
    if (fof.valid) vcfg_cmt_now.vl = fof.vl;
  end

  always_comb begin
    vcfg_spec_d = vcfg_spec_q;
    if (ctl.flush) vcfg_spec_d = vcfg_cmt_now;
    else if (advance) vcfg_spec_d = dec_vcfg;
    // a command decoded in the same cycle does not depend on VL (the hold)
    if (!ctl.flush && fof.valid) vcfg_spec_d.vl = fof.vl;
  end

  always_comb begin
    flushing_d = flushing_q;
    if (ctl.flush) flushing_d = !(out_valid_q && out_clrtrap_q);
    else if (advance && dec_clrtrap) flushing_d = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      vcfg_spec_q <= VCFG_RESET;
      vcfg_cmt_q  <= VCFG_RESET;
      flushing_q  <= 1'b0;
      seq_q       <= '0;
    end else begin
      vcfg_spec_q <= vcfg_spec_d;
      vcfg_cmt_q  <= vcfg_cmt_now;
      flushing_q  <= flushing_d;
      if (advance) seq_q <= seq_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog. While trapped the completion queue drains FLUSHED entries
  // without commit events; that is progress, not a stall.
  // ---------------------------------------------------------------------------
  ogv_cmd_wdog u_wdog (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .limit_i     (regs.cfg.wdog_limit),
      .fe_pending_i(out_valid_q || !q_empty),
      .fe_accept_i (xfer),
      .cq_busy_i   (ctl.cq_busy && !ctl.trapped),
      .commit_i    (ctl.commit_valid),
      .fault       (wdog_fault),
      .expired_o   (wdog_expired_o),
      .fe_hit_o    (wdog_fe_hit)
  );

  // Idle for the quiesce drain (registered): at a command boundary, queue and
  // output stage empty.
  logic idle_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) idle_q <= 1'b0;
    else idle_q <= frame_bound && q_empty && !out_valid_q;
  end

  assign idle_o = idle_q;

endmodule
