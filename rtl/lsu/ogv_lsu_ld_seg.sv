// ogv_lsu_ld_seg: load field distribution of the load-store unit.
// Function : takes the realigned stream beats of a segmented or
//            fault-only-first load (one load at a time, in order), fills
//            blocks of NF beats into one half of ogv_lsu_xpose while the
//            other half is emitted, and emits every span beat of the load in
//            block order (beat k of fields 0 .. NF-1 for each k < bf, then
//            the filler beats), each with its span beat, field beat offset,
//            field length and write flag; the last one carries the load's
//            completion: trap at the segment of the lowest faulting element,
//            or, for a fault-only-first load, the VL after it (trimmed at the
//            segment of its first faulting bus beat when that is above 0).
// Latency  : a block's first field beat is in the output register the cycle
//            after its last stream beat was taken; one beat per cycle.
// Handshake: in_valid_i/in_pop_o (the realigned-beat queue head, popped when
//            taken); out_valid_o/out_pop_i (the write stage takes the output
//            register). busy_o: a load is in the network (the write stage
//            takes its beats only from here, so writes keep program order).
module ogv_lsu_ld_seg #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NLS = ogv_lsu_pkg::nld_slots(CFG),
    localparam int unsigned   SIW = (NLS > 1) ? $clog2(NLS) : 1,
    localparam int unsigned   BW  = ogv_pkg::axi_data_w(CFG)
) (
    input  logic                                                clk,
    input  logic                                                rst_ni,
    input  logic                                                flush_i,
    // stream beats (queue head) and the descriptor of their load slot
    input  logic                                                in_valid_i,
    input  logic                     [                 SIW-1:0] in_slot_i,
    input  logic                     [ogv_lsu_pkg::BCNT_W-1:0]  in_j_i,
    input  logic                                                in_last_i,
    input  logic                                                in_fault_i,
    input  ogv_pkg::cause_e                                     in_cause_i,
    input  logic                     [ ogv_pkg::ELEM_IDX_W-1:0] in_elem_i,   // trap element
    input  logic                     [ ogv_pkg::ELEM_IDX_W-1:0] in_telem_i,  // trim element
    input  logic                     [                  BW-1:0] in_data_i,
    input  ogv_lsu_pkg::acc_desc_t                              in_desc_i,
    output logic                                                in_pop_o,
    // span beats to the write stage
    output logic                                                busy_o,
    output logic                                                out_valid_o,
    output logic                     [                 SIW-1:0] out_slot_o,
    output logic                     [ogv_lsu_pkg::BCNT_W-1:0]  out_j_o,     // span beat
    output logic                     [ogv_lsu_pkg::LEN_W-1:0]   out_jb_o,    // field byte
    output logic                     [ogv_lsu_pkg::LEN_W-1:0]   out_len_o,   // field length
    output logic                                                out_wr_o,
    output logic                                                out_last_o,
    output logic                                                out_fault_o,
    output ogv_pkg::cause_e                                     out_cause_o,
    output logic                     [ ogv_pkg::ELEM_IDX_W-1:0] out_elem_o,
    output logic                     [       ogv_pkg::VL_W-1:0] out_res_o,   // VL after it
    output logic                     [                  BW-1:0] out_data_o,
    input  logic                                                out_pop_i
);

  import ogv_lsu_pkg::*;

  localparam int unsigned BB = ogv_pkg::axi_strb_w(CFG);
  localparam int unsigned OFF_W = $clog2(BB);
  localparam int unsigned BPR_LOG = $clog2(ogv_pkg::bpr(CFG));
  localparam int unsigned NFW = ogv_pkg::NF_W;

  // ---------------------------------------------------------------------------
  // The load in the network (captured at its first stream beat)
  // ---------------------------------------------------------------------------
  logic                                 busy_q;
  logic            [           SIW-1:0] slot_q;
  logic            [           NFW-1:0] nf_q;
  ogv_pkg::sew_e                        sew_q;
  logic            [    BCNT_W-1:0]     g_q;  // beats per field group
  logic            [               2:0] glog_q;  // log2 of g_q
  logic            [    BCNT_W-1:0]     bf_q;  // field beats touched
  logic            [ogv_pkg::VL_W-1:0]  vl_q;
  logic                                 fof_q;
  logic                                 in_end_q;  // its last stream beat was taken
  logic                                 flt_q;  // a fault was seen
  logic                                 trap_q;  // ... and the load traps
  logic            [ogv_pkg::VL_W-1:0]  trim_q;  // segment of the first faulting bus beat
  ogv_pkg::cause_e                      lcause_q;  // the last stream beat's fault
  logic            [ogv_pkg::ELEM_IDX_W-1:0] lelem_q;  // ... its segment
  logic                                 lflt_q;
  logic                                 done;  // the final span beat leaves the emitter

  acc_desc_t                            d;
  logic                                 start;  // first stream beat of a load
  logic                                 take;
  logic            [ogv_pkg::ELEM_IDX_W-1:0] seg_t;  // trim segment of this beat
  logic            [ogv_pkg::ELEM_IDX_W-1:0] seg_e;  // trap segment of this beat

  // fill side
  logic                                 hf_q;  // half being filled
  logic            [           NFW-1:0] r_q;  // row being filled
  logic            [1:0]                full_q;  // half holds a whole block
  logic            [1:0]                hlast_q;  // ... with the load's last stream beat
  logic                                 blk_end;
  logic                                 he_q;  // half being emitted
  logic                                 emit_blk_end;  // a half's last field beat is emitted

  assign d = in_desc_i;
  assign start = !busy_q && in_valid_i;
  // One load at a time: the next load's beats wait until the emitter is done.
  assign take = in_valid_i && !full_q[hf_q] && !flush_i &&
                (!busy_q || (!in_end_q && (in_slot_i == slot_q)));
  assign in_pop_o = take;
  assign blk_end = take && (in_last_i || (r_q == (start ? d.nf : nf_q)));
  assign seg_t = seg_of(in_telem_i, start ? d.nf : nf_q);
  assign seg_e = seg_of(in_elem_i, start ? d.nf : nf_q);

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      busy_q   <= 1'b0;
      in_end_q <= 1'b0;
      flt_q    <= 1'b0;
      hf_q     <= 1'b0;
      r_q      <= '0;
      full_q   <= '0;
    end else begin
      if (take) begin
        busy_q <= 1'b1;
        if (in_last_i) in_end_q <= 1'b1;
        if (in_fault_i) flt_q <= 1'b1;
        r_q <= blk_end ? '0 : r_q + 1'b1;
        if (blk_end) hf_q <= !hf_q;
      end
      for (int h = 0; h < 2; h++) begin
        if (blk_end && hf_q == 1'(h)) full_q[h] <= 1'b1;
        else if (emit_blk_end && he_q == 1'(h)) full_q[h] <= 1'b0;
      end
      if (done) begin
        busy_q   <= 1'b0;
        in_end_q <= 1'b0;
        flt_q    <= 1'b0;
      end
    end
  end

  // Load attributes, the first fault's trim and the final beat's fault
  // (datapath registers with enables).
  always_ff @(posedge clk) begin
    if (start && take) begin
      slot_q <= in_slot_i;
      nf_q   <= d.nf;
      sew_q  <= d.sew;
      g_q    <= BCNT_W'(1) << (32'(d.lmul) + BPR_LOG);
      glog_q <= 3'(32'(d.lmul) + BPR_LOG);
      bf_q   <= d.fbeats;
      vl_q   <= d.vl;
      fof_q  <= d.fof;
    end
    if (take && in_fault_i && !flt_q) begin
      trim_q <= ogv_pkg::VL_W'(seg_t);
      trap_q <= !(start ? d.fof : fof_q) || (seg_t == '0);
    end
    if (take && in_last_i) begin
      lflt_q   <= in_fault_i;
      lcause_q <= in_cause_i;
      lelem_q  <= seg_e;
    end
  end

  always_ff @(posedge clk) begin
    if (blk_end) hlast_q[hf_q] <= in_last_i;
  end

  // ---------------------------------------------------------------------------
  // Block buffer and gather
  // ---------------------------------------------------------------------------
  logic [BW-1:0] gather;
  logic [NFW-1:0] f_q;  // field of the next span beat
  logic [BCNT_W-1:0] k_q;  // field beat of the next span beat

  ogv_lsu_xpose #(
      .NBYTES(BB),
      .STORE (1'b0)
  ) u_xpose (
      .clk     (clk),
      .we_i    (take),
      .wh_i    (hf_q),
      .wrow_i  (r_q),
      .wdata_i (in_data_i),
      .rh_i    (he_q),
      .rrow_i  (f_q),
      .nf_i    (nf_q),
      .sew_i   (sew_q),
      .gather_o(gather)
  );

  // ---------------------------------------------------------------------------
  // Emitter: span positions (k, f) in order, k-major; fields 0 .. NF-1 while
  // k < bf, fields 0 .. NF-2 (filler beats) above. A position whose block
  // is in the buffer takes its data; after the half with the last stream
  // beat every position is emitted without data (its lanes lie above the
  // field length, or the load traps and writes nothing).
  // ---------------------------------------------------------------------------
  logic              ov_q;
  logic              o_free;
  logic              emit;
  logic              from_buf;  // the position's block is in the buffer
  logic              sweep_q;  // the half with the last stream beat was emitted
  logic [NFW-1:0]    nfk;  // last field at this k
  logic              pos_last;  // (k, f) is the last span position
  logic [ogv_pkg::VL_W-1:0] vl_eff;
  logic              wr_now;

  assign o_free = !ov_q || out_pop_i;
  assign from_buf = !sweep_q && full_q[he_q];
  assign emit = busy_q && o_free && (from_buf || sweep_q) && !flush_i;
  assign nfk = (k_q < bf_q) ? nf_q : nf_q - 1'b1;
  assign pos_last = (f_q == nfk) && ((nf_q == '0) ? (k_q == bf_q - 1'b1) :
                                     (k_q == g_q - 1'b1 || (bf_q == g_q && k_q == bf_q - 1'b1)));
  assign emit_blk_end = emit && from_buf && (f_q == nf_q);
  assign done = emit && pos_last;
  // After a trimming fault the fields end at the trim segment; a trap writes
  // nothing from the fault on (the history buffer restores what was written
  // before it).
  assign vl_eff = (flt_q && !trap_q) ? trim_q : vl_q;
  assign wr_now = !(flt_q && trap_q);

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      he_q    <= 1'b0;
      f_q     <= '0;
      k_q     <= '0;
      sweep_q <= 1'b0;
      ov_q    <= 1'b0;
    end else begin
      if (o_free) ov_q <= emit;
      if (emit) begin
        if (f_q == nfk) begin
          f_q <= '0;
          k_q <= k_q + 1'b1;
        end else begin
          f_q <= f_q + 1'b1;
        end
        if (emit_blk_end) begin
          he_q <= !he_q;
          if (hlast_q[he_q]) sweep_q <= 1'b1;
        end
      end
      if (done) begin
        f_q     <= '0;
        k_q     <= '0;
        sweep_q <= 1'b0;
      end
    end
  end

  // Output register: one span beat; the final one carries the completion.
  logic [SIW-1:0]                 o_slot_q;
  logic [BCNT_W-1:0]              o_j_q;
  logic [LEN_W-1:0]               o_jb_q;
  logic [LEN_W-1:0]               o_len_q;
  logic                           o_wr_q;
  logic                           o_last_q;
  logic                           o_fault_q;
  ogv_pkg::cause_e                o_cause_q;
  logic [ogv_pkg::ELEM_IDX_W-1:0] o_elem_q;
  logic [ogv_pkg::VL_W-1:0]       o_res_q;
  logic [BW-1:0]                  o_data_q;

  always_ff @(posedge clk) begin
    if (emit) begin
      o_slot_q  <= slot_q;
      o_j_q     <= (BCNT_W'(f_q) << glog_q) + k_q;
      o_jb_q    <= LEN_W'(k_q) << OFF_W;
      o_len_q   <= acc_len(vl_eff, sew_q);
      o_wr_q    <= wr_now;
      o_last_q  <= pos_last;
      o_fault_q <= pos_last && flt_q && trap_q;
      o_cause_q <= lcause_q;
      o_elem_q  <= lelem_q;
      o_res_q   <= fof_q ? vl_eff : '0;
      o_data_q  <= from_buf ? gather : '0;
    end
  end

  assign busy_o      = busy_q || ov_q;
  assign out_valid_o = ov_q;
  assign out_slot_o  = o_slot_q;
  assign out_j_o     = o_j_q;
  assign out_jb_o    = o_jb_q;
  assign out_len_o   = o_len_q;
  assign out_wr_o    = o_wr_q;
  assign out_last_o  = o_last_q;
  assign out_fault_o = o_fault_q;
  assign out_cause_o = o_cause_q;
  assign out_elem_o  = o_elem_q;
  assign out_res_o   = o_res_q;
  assign out_data_o  = o_data_q;

  // The stream beat index is checked by the bound checker only; the
  // descriptor fields read are the load's attributes.
  logic unused_in;
  assign unused_in = ^{lflt_q, in_j_i, d};

endmodule
