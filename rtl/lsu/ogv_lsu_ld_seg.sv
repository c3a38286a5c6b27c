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
    input  logic                                             clk,
    input  logic                                             rst_ni,
    input  logic                                             flush_i,
    // stream beats (queue head) and the descriptor of their load slot
    input  logic                                             in_valid_i,
    input  logic                   [                SIW-1:0] in_slot_i,
    input  logic                   [ogv_lsu_pkg::BCNT_W-1:0] in_j_i,
    input  logic                                             in_last_i,
    input  logic                                             in_fault_i,
    input  ogv_pkg::cause_e                                  in_cause_i,
    input  logic                   [ogv_pkg::ELEM_IDX_W-1:0] in_elem_i,    // trap element
    input  logic                   [ogv_pkg::ELEM_IDX_W-1:0] in_telem_i,   // trim element
    input  logic                   [                 BW-1:0] in_data_i,
    input  ogv_lsu_pkg::acc_desc_t                           in_desc_i,
    output logic                                             in_pop_o,
    // span beats to the write stage
    output logic                                             busy_o,
    output logic                                             out_valid_o,
    output logic                   [                SIW-1:0] out_slot_o,
    output logic                   [ogv_lsu_pkg::BCNT_W-1:0] out_j_o,      // span beat
    output logic                   [ ogv_lsu_pkg::LEN_W-1:0] out_jb_o,     // field byte
    output logic                   [ ogv_lsu_pkg::LEN_W-1:0] out_len_o,    // field length
    output logic                                             out_wr_o,
    output logic                                             out_last_o,
    output logic                                             out_fault_o,
    output ogv_pkg::cause_e                                  out_cause_o,
    output logic                   [ogv_pkg::ELEM_IDX_W-1:0] out_elem_o,
    output logic                   [      ogv_pkg::VL_W-1:0] out_res_o,    // VL after it
    output logic                   [                 BW-1:0] out_data_o,
    input  logic                                             out_pop_i
);

  import ogv_lsu_pkg::*;

  localparam int unsigned BB = ogv_pkg::axi_strb_w(CFG);
  localparam int unsigned OFF_W = $clog2(BB);
  localparam int unsigned BPR_LOG = $clog2(ogv_pkg::bpr(CFG));
  localparam int unsigned NFW = ogv_pkg::NF_W;

  // ---------------------------------------------------------------------------
  // Loads in the network: the one being filled (attributes fa_q, captured at
  // its first stream beat, its fault state updated as its beats arrive) and
  // the one being emitted. They are the same load until a second load starts
  // filling while the first is still emitted; its attributes, then final,
  // are copied to ea_q, which the emitter uses until that load is done.
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SIW-1:0]                 slot;
    logic [NFW-1:0]                 nf;
    ogv_pkg::sew_e                  sew;
    logic [BCNT_W-1:0]              g;       // beats per field group
    logic [2:0]                     glog;    // log2 of g
    logic [BCNT_W-1:0]              bf;      // field beats touched
    logic [ogv_pkg::VL_W-1:0]       vl;
    logic                           fof;
    logic                           flt;     // a fault was seen
    logic                           trap;    // ... and the load traps
    logic [ogv_pkg::VL_W-1:0]       trim;    // segment of the first faulting bus beat
    ogv_pkg::cause_e                lcause;  // the last stream beat's fault
    logic [ogv_pkg::ELEM_IDX_W-1:0] lelem;   // ... its segment
  } att_t;

  att_t                                fa_q;  // load being filled
  att_t                                ea_q;  // load being emitted, when another fills
  att_t                                ta;  // attributes the emitter uses
  logic                                e_own_q;  // the emitter uses ea_q
  logic                                fbusy_q;  // a load's stream beats are being taken
  logic      [                    1:0] nld_q;  // loads in the network
  logic                                done;  // the final span beat leaves the emitter

  acc_desc_t                           d;
  logic                                start;  // first stream beat of a load
  logic                                take;
  logic                                flt_now;  // the filling load has a fault
  logic      [                NFW-1:0] fnf;  // NF - 1 of the filling load
  logic      [ogv_pkg::ELEM_IDX_W-1:0] seg_t;  // trim segment of this beat
  logic      [ogv_pkg::ELEM_IDX_W-1:0] seg_e;  // trap segment of this beat

  // fill side
  logic                                hf_q;  // half being filled
  logic      [                NFW-1:0] r_q;  // row being filled
  logic      [                    1:0] full_q;  // half holds a whole block
  logic      [                    1:0] hlast_q;  // ... with the load's last stream beat
  logic                                blk_end;
  logic                                he_q;  // half being emitted
  logic                                emit_blk_end;  // a half's last field beat is emitted

  assign d = in_desc_i;
  // A new load starts filling when the previous one has all its stream
  // beats in and at most one load is in the network.
  assign start = in_valid_i && !fbusy_q;
  assign take = in_valid_i && !full_q[hf_q] && !flush_i &&
                (fbusy_q ? (in_slot_i == fa_q.slot) : (nld_q < 2'd2));
  assign in_pop_o = take;
  assign fnf = start ? d.nf : fa_q.nf;
  assign blk_end = take && (in_last_i || (r_q == fnf));
  assign seg_t = seg_of(in_telem_i, fnf);
  assign seg_e = seg_of(in_elem_i, fnf);
  assign flt_now = !start && fa_q.flt;
  assign ta = e_own_q ? ea_q : fa_q;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      fbusy_q <= 1'b0;
      nld_q   <= '0;
      e_own_q <= 1'b0;
      hf_q    <= 1'b0;
      r_q     <= '0;
      full_q  <= '0;
    end else begin
      if (take) begin
        fbusy_q <= !in_last_i;
        r_q     <= blk_end ? '0 : r_q + 1'b1;
        if (blk_end) hf_q <= !hf_q;
      end
      nld_q <= nld_q + 2'(take && start) - 2'(done);
      if (take && start && nld_q != '0 && !done) e_own_q <= 1'b1;
      else if (done) e_own_q <= 1'b0;
      for (int h = 0; h < 2; h++) begin
        if (blk_end && hf_q == 1'(h)) full_q[h] <= 1'b1;
        else if (emit_blk_end && he_q == 1'(h)) full_q[h] <= 1'b0;
      end
    end
  end

  // Attributes (datapath registers with enables): the filling load's, its
  // first fault's trim and its last beat's fault; the copy for the emitter.
  always_ff @(posedge clk) begin
    if (take && start) begin
      fa_q.slot <= in_slot_i;
      fa_q.nf   <= d.nf;
      fa_q.sew  <= d.sew;
      fa_q.g    <= BCNT_W'(1) << (32'(d.lmul) + BPR_LOG);
      fa_q.glog <= 3'(32'(d.lmul) + BPR_LOG);
      fa_q.bf   <= d.fbeats;
      fa_q.vl   <= d.vl;
      fa_q.fof  <= d.fof;
    end
    if (take) fa_q.flt <= flt_now || in_fault_i;
    if (take && in_fault_i && !flt_now) begin
      fa_q.trim <= ogv_pkg::VL_W'(seg_t);
      fa_q.trap <= !(start ? d.fof : fa_q.fof) || (seg_t == '0);
    end
    if (take && in_last_i) begin
      fa_q.lcause <= in_cause_i;
      fa_q.lelem  <= seg_e;
    end
    if (take && start) ea_q <= fa_q;
  end

  always_ff @(posedge clk) begin
    if (blk_end) hlast_q[hf_q] <= in_last_i;
  end

  // ---------------------------------------------------------------------------
  // Block buffer and gather
  // ---------------------------------------------------------------------------
  logic [    BW-1:0] gather;
  logic [   NFW-1:0] f_q;  // field of the next span beat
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
      .nf_i    (ta.nf),
      .sew_i   (ta.sew),
      .gather_o(gather)
  );

  // ---------------------------------------------------------------------------
  // Emitter: span positions (k, f) in order, k-major; fields 0 .. NF-1 while
  // k < bf, fields 0 .. NF-2 (filler beats) above. A position whose block
  // is in the buffer takes its data; after the half with the last stream
  // beat every position is emitted without data (its lanes lie above the
  // field length, or the load traps and writes nothing).
  // ---------------------------------------------------------------------------
  logic                     ov_q;
  logic                     o_free;
  logic                     emit;
  logic                     from_buf;  // the position's block is in the buffer
  logic                     sweep_q;  // the half with the last stream beat was emitted
  logic [          NFW-1:0] nfk;  // last field at this k
  logic [       BCNT_W-1:0] k_last;  // field beat of the last position
  logic                     pos_last;  // (k, f) is the last span position
  logic [ogv_pkg::VL_W-1:0] vl_eff;
  logic                     wr_now;

  assign o_free       = !ov_q || out_pop_i;
  assign from_buf     = !sweep_q && full_q[he_q];
  assign emit         = (nld_q != '0) && o_free && (from_buf || sweep_q) && !flush_i;
  assign nfk          = (k_q < ta.bf) ? ta.nf : ta.nf - 1'b1;
  // the last position: (bf - 1, 0) with one field, else (G - 1, NF - 2), or
  // (bf - 1, NF - 1) when every field beat is touched (no filler beat)
  assign k_last       = (ta.nf == '0 || ta.bf == ta.g) ? ta.bf - 1'b1 : ta.g - 1'b1;
  assign pos_last     = (f_q == nfk) && (k_q == k_last);
  assign emit_blk_end = emit && from_buf && (f_q == ta.nf);
  assign done         = emit && pos_last;
  // After a trimming fault the fields end at the trim segment; a trap writes
  // nothing from the fault on (the history buffer restores what was written
  // before it).
  assign vl_eff       = (ta.flt && !ta.trap) ? ta.trim : ta.vl;
  assign wr_now       = !(ta.flt && ta.trap);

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
  logic            [                SIW-1:0] o_slot_q;
  logic            [             BCNT_W-1:0] o_j_q;
  logic            [              LEN_W-1:0] o_jb_q;
  logic            [              LEN_W-1:0] o_len_q;
  logic                                      o_wr_q;
  logic                                      o_last_q;
  logic                                      o_fault_q;
  ogv_pkg::cause_e                           o_cause_q;
  logic            [ogv_pkg::ELEM_IDX_W-1:0] o_elem_q;
  logic            [      ogv_pkg::VL_W-1:0] o_res_q;
  logic            [                 BW-1:0] o_data_q;

  always_ff @(posedge clk) begin
    if (emit) begin
      o_slot_q  <= ta.slot;
      o_j_q     <= (BCNT_W'(f_q) << ta.glog) + k_q;
      o_jb_q    <= LEN_W'(k_q) << OFF_W;
      o_len_q   <= acc_len(vl_eff, ta.sew);
      o_wr_q    <= wr_now;
      o_last_q  <= pos_last;
      o_fault_q <= pos_last && ta.flt && ta.trap;
      o_cause_q <= ta.lcause;
      o_elem_q  <= ta.lelem;
      o_res_q   <= ta.fof ? vl_eff : '0;
      o_data_q  <= from_buf ? gather : '0;
    end
  end

  assign busy_o      = (nld_q != '0) || ov_q;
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
  assign unused_in = ^{in_j_i, d};

endmodule
