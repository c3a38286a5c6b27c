// ogv_misc_seq: read sequencer of the misc and convert pipe.
// Function : walks the head uop destination beat by destination beat through
//            its steps (old destination for the tail merge, VS1 beat, one VS2
//            read per pass, or a step without a read; misc chapter). A step
//            is decided a cycle ahead into the step register (a read once its
//            generation is written; a pass launch with result-queue room and,
//            for a short operation, an idle converter), in a cycle the
//            register is empty or empties, so reads stream one per cycle.
//            req, slot and tag come from the step register, held until gnt;
//            a counted read's event comes from a register the cycle after its
//            grant (a beat read more than once: on its last read). The uop is
//            popped when its last step is decided. A request waiting at a
//            flush stays until granted, its data dropped, with orphan set
//            from the next cycle on; other steps clear.
// Latency  : one step per cycle at most; decide_o the decision cycle, fire_o
//            the grant (or, without a read, the cycle after the decision),
//            evt_valid_o the cycle after fire_o.
// Handshake: head_valid_i/pop_o; rd_req_o/rd_gnt_i (from registers, held
//            until gnt); flush_i clears the state in the cycle it is seen.
module ogv_misc_seq #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NS  = ogv_pkg::nslot(CFG)
) (
    // clock and reset
    input logic clk,
    input logic rst_ni,
    input logic flush_i,
    // head of the instruction queue
    input logic head_valid_i,
    input ogv_pkg::uop_t head_i,
    output logic pop_o,
    // scoreboard written flags
    input logic [NS-1:0][ogv_pkg::NGEN-1:0] written_i,
    // launch conditions from the pipe
    input logic credit_ok_i,  // result-queue room for a beat
    input logic cvt_idle_i,  // no convert pass in flight
    input logic old_free_i,  // merge register free
    // shared read port
    output logic rd_req_o,
    output ogv_pkg::slot_t rd_slot_o,
    output ogv_pkg::tag_t rd_tag_o,  // the reading instruction
    output logic rd_orphan_o,  // held across a flush: its errors are not reported
    input logic rd_gnt_i,
    // scoreboard read event
    output logic evt_valid_o,
    output ogv_pkg::slot_t evt_slot_o,
    output ogv_pkg::gen_t evt_par_o,
    // step decided (reserves its result-queue room and converter), step taken
    output logic decide_o,
    output logic dec_rsv_o,  // the decided step's pass pushes a result-queue entry
    output logic dec_cvt_o,  // the decided step launches a convert pass
    output logic dec_old_o,  // the decided step reads the old destination
    output logic fire_o,
    output ogv_misc_pkg::step_e kind_o,
    output logic launch_o,  // the step launches a pass
    output ogv_misc_pkg::pass_t pass_o,
    output logic use_scalar_o,  // operand a is the scalar
    output logic [63:0] scalar_o  // replicated per element
);

  import ogv_pkg::*;
  import ogv_misc_pkg::*;

  localparam int unsigned BPR = ogv_pkg::bpr(CFG);
  localparam int unsigned NL = CFG.nlanes;
  localparam int unsigned BW = ogv_pkg::beat_w(CFG);
  localparam int unsigned BWL = $clog2(BW);
  localparam int unsigned NBY = BW / 8;  // bytes of a beat (tail merge granularity)
  localparam int unsigned JW = GRP_BEAT_W;
  localparam int unsigned IW = ELEM_IDX_W;
  localparam int unsigned JI = $clog2(MAX_GRP_BEATS);  // beat index in a group

  if (!ogv_pkg::cfg_legal(CFG) || NL > MAX_LANES || BW != (1 << BWL)) begin : g_chk
    $fatal(1, "ogv_misc_seq: illegal configuration");
  end

  // ---------------------------------------------------------------------------
  // Head uop: widths, ratio, operand use
  // ---------------------------------------------------------------------------
  uop_t            h;
  logic            is_cvt;
  logic            mvfs;
  logic [     2:0] swl;  // log2 source element width
  logic [     2:0] dwl;  // log2 destination element width
  logic            widen;
  logic            narrow;
  logic            h16;
  logic            b8;  // FP8 with a 16-bit type: two passes per 16-bit beat
  logic [     1:0] rl;
  logic [     1:0] rmask;
  logic            nowrite;
  logic            pass_cvt;
  logic            rd_a;
  logic            rd_b;
  logic [  JW-1:0] last_j;
  logic            tail_part;
  logic [VL_W+6:0] vl_bits;

  assign h         = head_i;
  assign is_cvt    = (h.funct == CMD_FUNCT_W'(MISC_CVT));
  assign mvfs      = (h.funct == CMD_FUNCT_W'(MISC_MVFS));
  assign swl       = is_cvt ? side_wlog(h.stype, h.f8cvt) : 3'(h.sew) + 3'd3;
  assign dwl       = is_cvt ? side_wlog(h.dtype, h.f8cvt) : swl;
  assign widen     = (dwl > swl);
  assign narrow    = (swl > dwl);
  assign rl        = 2'(widen ? dwl - swl : swl - dwl);
  assign rmask     = 2'((3'd1 << rl) - 3'd1);
  assign h16       = is_cvt && (swl == 3'd4) && (dwl == 3'd4);
  assign b8        = is_cvt && (swl + dwl == 3'd7) && (swl[2] != dwl[2]);
  assign nowrite   = !h.wr_vd || (h.dst_beats == '0);
  assign pass_cvt  = is_cvt && !nowrite;
  assign rd_a      = h.rd_vs1 && !nowrite;
  assign rd_b      = h.rd_vs2 && (!nowrite || mvfs);
  assign last_j    = h.dst_beats - JW'(1);
  assign vl_bits   = (VL_W + 7)'(h.vl) << dwl;
  assign tail_part = (vl_bits[BWL-1:0] != '0);

  function automatic step_e first_ph(logic [JW-1:0] jj);
    if (!nowrite && (jj == last_j) && tail_part) return STEP_OLD;
    if (rd_a) return STEP_A;
    return STEP_B;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer state (control, reset)
  // ---------------------------------------------------------------------------
  logic           started_q;
  step_e          ph_q;
  logic  [JW-1:0] j_q;
  logic  [   1:0] k_q;
  step_e          ph;
  logic  [JW-1:0] j;
  logic  [   1:0] k;

  assign ph = started_q ? ph_q : first_ph('0);
  assign j  = started_q ? j_q : '0;
  assign k  = started_q ? k_q : '0;

  // Passes of the current beat and the source beat of pass k. A 16-bit beat
  // with an FP8 side holds four elements per lane word, the converter two:
  // 8 to 16 bits runs two passes per destination beat (elements 2k, 2k + 1
  // of every lane word), 16 to 8 bits two passes per source beat (source
  // beat nbase + k / 2, elements 2 (k mod 2), 2 (k mod 2) + 1).
  logic [   2:0] npass;
  logic [JW+1:0] nbase;  // first source beat of a narrowing beat
  logic [JW+1:0] rem;
  logic [JW+1:0] sbeat;
  logic          last_k;
  logic          last_beat;

  always_comb begin
    nbase = (JW + 2)'(j) << rl;
    rem   = (JW + 2)'(h.src_beats) - nbase;
    npass = 3'd1;
    if (h16 || (b8 && widen)) npass = 3'd2;
    else if (narrow) npass = (rem < (JW + 2)'(1 << rl)) ? 3'(rem) : 3'(3'd1 << rl);
    if (b8 && narrow) npass = npass << 1;
    if (nowrite || !is_cvt) npass = 3'd1;
    if (mvfs || nowrite) sbeat = '0;
    else if (!is_cvt || h16 || (!widen && !narrow)) sbeat = (JW + 2)'(j);
    else if (widen) sbeat = (JW + 2)'(j >> rl);
    else if (b8) sbeat = nbase + (JW + 2)'(k >> 1);
    else sbeat = nbase + (JW + 2)'(k);
    last_k    = (3'(k) == npass - 3'd1);
    last_beat = nowrite || (j == last_j);
  end

  // ---------------------------------------------------------------------------
  // Current step: read, scoreboard check, launch condition
  // ---------------------------------------------------------------------------
  logic           reads;
  logic           counted;
  slot_t          slot;
  gen_t           par;
  logic           beat_done;
  logic           instr_done;
  logic           cond;
  logic           raw_ok;
  logic           evt_b;
  logic  [JW-1:0] sb_idx;

  assign sb_idx = JW'(sbeat);

  // A widened source beat is read by r destination beats; its event goes with
  // the last of them (or the group's last beat), and with its last pass when
  // a beat takes two.
  always_comb begin
    evt_b = 1'b1;
    if (h16 || (b8 && narrow)) evt_b = k[0];
    else if (is_cvt && widen) begin
      evt_b = ((2'(j) & rmask) == rmask) || (j == last_j);
      if (b8) evt_b = evt_b && k[0];
    end
  end

  always_comb begin
    reads   = 1'b0;
    counted = 1'b0;
    slot    = '0;
    par     = '0;
    case (ph)
      STEP_OLD: begin
        reads = 1'b1;
        slot  = slot_t'(h.vd) * slot_t'(BPR) + slot_t'(j);
        par   = h.par_vd[j[JI-1:0]];
      end
      STEP_A: begin
        reads   = 1'b1;
        counted = 1'b1;
        slot    = slot_t'(h.vs1) * slot_t'(BPR) + slot_t'(j);
        par     = h.par_vs1[j[JI-1:0]];
      end
      default: begin
        reads   = rd_b;
        counted = rd_b && evt_b;
        slot    = slot_t'(h.vs2) * slot_t'(BPR) + slot_t'(sb_idx);
        par     = h.par_vs2[sb_idx[JI-1:0]];
      end
    endcase
  end

  assign beat_done  = (ph == STEP_B) && !nowrite && last_k;
  assign instr_done = (ph == STEP_B) && last_k && last_beat;
  assign raw_ok     = written_i[32'(slot)&(NS-1)][par];

  always_comb begin
    case (ph)
      STEP_OLD: cond = old_free_i;
      STEP_A:   cond = 1'b1;
      default:  cond = (!(beat_done || instr_done) || credit_ok_i) && (pass_cvt || cvt_idle_i);
    endcase
  end

  // ---------------------------------------------------------------------------
  // Step register: the shared-port request comes from it and is held until
  // granted; a request waiting at a flush is orphaned (kept until its grant,
  // which takes nothing), any other step is cleared by the flush.
  // ---------------------------------------------------------------------------
  logic         stv_q;  // the step register holds a step
  logic         st_reads_q;
  logic         st_counted_q;
  slot_t        st_slot_q;
  gen_t         st_par_q;
  step_e        st_kind_q;
  logic         st_launch_q;
  pass_t        st_pass_q;
  logic         st_usc_q;
  logic  [63:0] st_scalar_q;
  logic         orphan_q;
  logic         go;  // the step leaves the register
  logic         free;  // the register can take a decision
  logic         want;
  logic         dec;
  logic         evt_v_q;
  slot_t        evt_slot_q;
  gen_t         evt_par_q;
  pass_t        step_pass;
  logic  [63:0] scalar;

  assign go          = stv_q && (!st_reads_q || rd_gnt_i);
  assign free        = !stv_q || go;
  assign want        = head_valid_i && !flush_i && cond && (!reads || raw_ok);
  assign dec         = want && free;
  assign rd_req_o    = stv_q && st_reads_q;
  assign rd_slot_o   = st_slot_q;
  assign rd_tag_o    = st_pass_q.tag;
  // 1 from the cycle after the flush that found the request waiting until its
  // grant; 0 for a request granted in the flush cycle.
  assign rd_orphan_o = orphan_q;
  assign fire_o      = go && !orphan_q && !flush_i;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      stv_q    <= 1'b0;
      orphan_q <= 1'b0;
    end else begin
      if (flush_i) stv_q <= rd_req_o && !rd_gnt_i;
      else stv_q <= dec || (stv_q && !go);
      orphan_q <= rd_req_o && !rd_gnt_i && (orphan_q || flush_i);
    end
  end

  always_ff @(posedge clk) begin
    if (dec) begin
      st_reads_q   <= reads;
      st_counted_q <= counted;
      st_slot_q    <= slot;
      st_par_q     <= par;
      st_kind_q    <= ph;
      st_launch_q  <= (ph == STEP_B);
      st_pass_q    <= step_pass;
      st_usc_q     <= h.vscalar || (h.funct == CMD_FUNCT_W'(MISC_MVVF));
      st_scalar_q  <= scalar;
    end
  end

  // Read event of a counted read, from a register, the cycle after its grant.
  always_ff @(posedge clk) begin
    if (!rst_ni) evt_v_q <= 1'b0;
    else evt_v_q <= fire_o && st_reads_q && st_counted_q;
  end

  always_ff @(posedge clk) begin
    if (fire_o) begin
      evt_slot_q <= st_slot_q;
      evt_par_q  <= st_par_q;
    end
  end

  assign evt_valid_o = evt_v_q;
  assign evt_slot_o  = evt_slot_q;
  assign evt_par_o   = evt_par_q;

  assign decide_o    = dec;
  assign dec_rsv_o   = (ph == STEP_B) && (step_pass.beat_done || step_pass.instr_done);
  assign dec_cvt_o   = (ph == STEP_B) && step_pass.cvt;
  assign dec_old_o   = reads && (ph == STEP_OLD);

  // ---------------------------------------------------------------------------
  // State update: the sequencer advances when it decides a step
  // ---------------------------------------------------------------------------
  assign pop_o       = dec && instr_done;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      started_q <= 1'b0;
      ph_q      <= STEP_B;
      j_q       <= '0;
      k_q       <= '0;
    end else if (dec) begin
      started_q <= !instr_done;
      case (ph)
        STEP_OLD: begin
          ph_q <= rd_a ? STEP_A : STEP_B;
          j_q  <= j;
          k_q  <= '0;
        end
        STEP_A: begin
          ph_q <= STEP_B;
          j_q  <= j;
          k_q  <= '0;
        end
        default: begin
          if (!last_k) begin
            ph_q <= STEP_B;
            j_q  <= j;
            k_q  <= k + 2'd1;
          end else begin
            ph_q <= first_ph(j + JW'(1));
            j_q  <= j + JW'(1);
            k_q  <= '0;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Pass record of the step
  // ---------------------------------------------------------------------------
  logic [IW-1:0] base;
  logic [   2:0] stride_log;
  logic [   2:0] epl;  // elements per lane in the pass

  always_comb begin
    if (h16 || (b8 && widen)) begin
      base       = (IW'(j) << (BWL - 4)) + IW'({k, 1'b0});
      stride_log = 3'd2;
      epl        = 3'd2;
    end else if (b8) begin
      base       = (IW'(sbeat) << (BWL - 4)) + IW'({k[0], 1'b0});
      stride_log = 3'd2;
      epl        = 3'd2;
    end else if (is_cvt && widen) begin
      base       = IW'(j) << (3'(BWL) - dwl);
      stride_log = 3'd6 - dwl;
      epl        = 3'(4'd1 << (3'd6 - dwl));
    end else begin
      base       = IW'(sbeat) << (3'(BWL) - swl);
      stride_log = 3'd6 - swl;
      epl        = 3'(4'd1 << (3'd6 - swl));
    end
  end

  always_comb begin
    step_pass            = '0;
    step_pass.tag        = h.tag;
    step_pass.cvt        = pass_cvt;
    step_pass.funct      = h.funct;
    step_pass.fmt        = h.fmt;
    step_pass.sew        = h.sew;
    step_pass.stype      = h.stype;
    step_pass.dtype      = h.dtype;
    step_pass.rm         = h.rm;
    step_pass.trap_en    = h.trap_en;
    step_pass.f8         = '{en: is_cvt && h.f8cvt, fmt: h.f8a, sat: h.sat};
    step_pass.widen      = is_cvt && widen;
    step_pass.narrow     = is_cvt && narrow;
    step_pass.h16        = h16;
    step_pass.b8         = b8;
    step_pass.rl         = rl;
    step_pass.k          = k;
    step_pass.jm         = 2'(j) & rmask;
    step_pass.has_a      = rd_a;
    step_pass.first      = (j == '0) && (k == '0);
    step_pass.beat_done  = beat_done;
    step_pass.instr_done = instr_done;
    step_pass.write      = !nowrite;
    step_pass.need_old   = !nowrite && (j == last_j) && tail_part;
    step_pass.mvfs       = mvfs;
    step_pass.slot       = slot_t'(h.vd) * slot_t'(BPR) + slot_t'(j);
    step_pass.par        = h.par_vd[j[JI-1:0]] + 1'b1;
    step_pass.base       = base;
    step_pass.stride_log = stride_log;
    for (int c = 0; c < NBY; c++) begin
      step_pass.keep[c] = ((VL_W + 7)'(j) << (BWL - 3)) + (VL_W + 7)'(c) < (vl_bits >> 3);
    end
    for (int l = 0; l < NL; l++) begin
      for (int e = 0; e < 4; e++) begin
        logic [IW:0] idx;
        idx                 = (IW + 1)'(base) + ((IW + 1)'(l) << stride_log) + (IW + 1)'(e);
        step_pass.act[l][e] = !nowrite && (3'(e) < epl) && (idx < (IW + 1)'(h.vl));
      end
    end
  end

  always_comb begin
    case (h.sew)
      SEW_16:  scalar = {4{h.scalar[15:0]}};
      SEW_32:  scalar = {2{h.scalar[31:0]}};
      default: scalar = h.scalar;
    endcase
  end

  // The step taken, from the step register.
  assign kind_o       = st_reads_q ? st_kind_q : STEP_NONE;
  assign launch_o     = st_launch_q;
  assign pass_o       = st_pass_q;
  assign use_scalar_o = st_usc_q;
  assign scalar_o     = st_scalar_q;

endmodule
