// ogv_fma_red_seq: reduction step program of an FMA sequencer.
// Function : for a reduction at the head of the pipe's queue (VL > 0) offers
//            one step at a time, in program order: the tree order's source
//            reads and level-1 adds (pairs of beats b, b + n/2 through the
//            source hold; widening: the FP16/BF16 halves converted in the
//            add), the higher beat levels, the lane levels and the levels
//            inside the lane word (the swap network), then the seed and the
//            write of vd beat 0; or, for the ordered sum, one add per element
//            with the read of the next source beat in between. Keeps per
//            partial-hold entry the cycles until the producing step's result
//            is in the hold, and takes a partial from this pipe's early or
//            final bus at distance 6 or 7 (FP64: 7 only), from the hold
//            later. The step fields are registered: the offered step's reads,
//            slots and generations leave from flops.
// Latency  : the first step is offered the cycle after the head appears.
// Handshake: ready_o (partials present) joins the sequencer's launch checks;
//            launch_i takes the offered step; flush_i drops the program.
module ogv_fma_red_seq #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NRD = ogv_issue_pkg::NRD,
    localparam int unsigned   NU  = 4 * CFG.nlanes
) (
    input logic clk,
    input logic rst_ni,
    input logic flush_i,
    // head of the pipe's queue
    input logic head_valid_i,
    input ogv_issue_pkg::fma_uop_t head_i,
    input logic lc_i,  // the head is diagnosed
    // the offered step was launched
    input logic launch_i,
    // offered step
    output logic active_o,  // a reduction step is offered
    output logic wait_o,  // the head is a reduction not yet offered
    output logic ready_o,
    output logic pfree_o,  // no VRF read or write: any bank phase
    output logic bank_o,
    output ogv_pkg::slot_t [NRD-1:0] slot_o,
    output ogv_pkg::gen_t [NRD-1:0] par_o,
    output logic [NRD-1:0] rd_en_o,
    output logic [NRD-1:0] cnt_en_o,
    output logic has_dst_o,
    output logic last_o,
    output logic [2:0] np_o,
    output logic lc_o,
    output ogv_pkg::fp_fmt_e fmt_o,
    output logic widen_o,
    output logic [ogv_pkg::CMD_FUNCT_W-1:0] funct_o,
    output logic half_o,
    output logic [NU-1:0] act16_o,
    output ogv_fma_red_pkg::red_step_t red_o,
    // queue cost of the reductions started, counted down by the sequencer
    input logic ldec_i,
    output logic debt_o
);

  import ogv_pkg::*;
  import ogv_issue_pkg::*;

  localparam int unsigned NL = CFG.nlanes;
  localparam int unsigned BPR = ogv_pkg::bpr(CFG);
  localparam int unsigned BW = ogv_pkg::beat_w(CFG);
  localparam int unsigned LOG_NL = $clog2(NL);
  localparam int unsigned LOG_BW16 = $clog2(BW / 16);  // log2 of 16-bit units per beat
  localparam int unsigned NPH = MAX_LMUL * BPR / 2;
  localparam int unsigned PIDX_W = $clog2(MAX_GRP_BEATS);
  localparam int unsigned BT_W = PIDX_W + 1;  // beat index of the add layout (widened: x2)

  if (NL > ogv_fma_red_pkg::RED_MAX_NL || NPH > (1 << ogv_fma_red_pkg::RED_PH_W)) begin : g_chk
    $fatal(1, "ogv_fma_red_seq: unsupported configuration");
  end

  // Program phases.
  typedef enum logic [2:0] {
    PH_L1  = 3'd0,  // source reads and level-1 adds (groups)
    PH_LV  = 3'd1,  // higher beat levels
    PH_B   = 3'd2,  // lanes
    PH_C   = 3'd3,  // inside the lane word
    PH_D   = 3'd4,  // seed and write
    PH_ORD = 3'd5   // ordered: element adds and reads
  } phase_e;

  // Level-1 shapes (FMA pipe chapter, Reductions).
  typedef enum logic [2:0] {
    M_NONE  = 3'd0,  // one beat: read it, no add
    M_SPLIT = 3'd1,  // two beats: read each, one add
    M_PAIR  = 3'd2,  // pairs of reads (both ports), two adds per group
    W_ONE   = 3'd3,  // widening, one widened beat: read, convert
    W_HALF  = 3'd4,  // widening, two: read, add the halves
    W_SPLIT = 3'd5,  // widening, four: read two beats, two adds
    W_PAIR  = 3'd6   // widening, eight or more: pairs of reads, four adds per group
  } l1_e;

  typedef struct packed {
    phase_e          ph;
    logic [4:0]      g;      // level-1 group
    logic [2:0]      k;      // step in the group
    logic [3:0]      lh;     // log2 of the level's distance (beats, lanes, units)
    logic [4:0]      b;      // index in the level
    logic [VL_W-1:0] i;      // ordered: element
    logic            ordrd;  // ordered: the step is the read of source beat rb
    logic [BT_W-1:0] rb;
    logic            pin_h;  // the running total is the source hold (one beat, no add yet)
  } st_t;

  fma_uop_t u;
  assign u = head_i;

  // ---------------------------------------------------------------------------
  // Geometry of the head (stable while it is the head)
  // ---------------------------------------------------------------------------
  logic               is_red;
  logic               ordered;
  logic               wd;  // widening
  fp_fmt_e            afmt;  // format of the adds after level 1 (widening: FP32)
  logic    [     1:0] ashift;  // log2(add element width / 16)
  logic    [     1:0] sshift;  // log2(source element width / 16)
  logic    [     3:0] le;  // log2 of add elements per beat
  logic    [     3:0] lp;  // log2 of add elements per lane word
  logic    [     3:0] les;  // log2 of source elements per beat
  logic    [     3:0] lps;  // log2 of source elements per lane word
  logic    [BT_W-1:0] nba;  // beats touched, add layout
  logic    [     3:0] ln;  // log2 of the smallest power of two >= nba
  l1_e                mode;
  logic    [     4:0] ngrp;  // level-1 groups
  logic    [     2:0] grp_r;  // reads per group
  logic    [     2:0] grp_a;  // adds per group
  logic    [     2:0] np_add;  // passes of an add step
  logic               early_ok;  // partials are on the early bus

  assign is_red  = (u.funct >= CMD_FUNCT_W'(FMA_REDUSUM)) && (u.funct <= CMD_FUNCT_W'(FMA_REDMIN));
  assign ordered = (u.funct == CMD_FUNCT_W'(FMA_REDOSUM));
  assign wd      = u.widen;
  assign afmt    = wd ? FMT_FP32 : u.fmt;

  always_comb begin
    case (afmt)
      FMT_FP64: ashift = 2'd2;
      FMT_FP32: ashift = 2'd1;
      default:  ashift = 2'd0;
    endcase
    sshift = wd ? 2'd0 : ashift;
    le     = 4'(LOG_BW16) - 4'(ashift);
    lp     = 4'd2 - 4'(ashift);
    les    = 4'(LOG_BW16) - 4'(sshift);
    lps    = 4'd2 - 4'(sshift);
  end

  always_comb begin
    logic [VL_W+1:0] e;
    e   = (VL_W + 2)'(u.vl) + ((VL_W + 2)'(1) << le) - 1'b1;
    nba = BT_W'(e >> le);
    ln  = '0;
    for (int k = 1; k <= BT_W; k++) begin
      if ((BT_W + 1)'(nba) > ((BT_W + 1)'(1) << (k - 1))) ln = 4'(k);
    end
  end

  always_comb begin
    if (!wd) begin
      mode = (ln == 0) ? M_NONE : ((ln == 1) ? M_SPLIT : M_PAIR);
    end else begin
      mode = (ln == 0) ? W_ONE : ((ln == 1) ? W_HALF : ((ln == 2) ? W_SPLIT : W_PAIR));
    end
    case (mode)
      M_NONE: begin
        grp_r = 3'd1;
        grp_a = 3'd0;
        ngrp  = 5'd1;
      end
      M_SPLIT: begin
        grp_r = 3'd2;
        grp_a = 3'd1;
        ngrp  = 5'd1;
      end
      M_PAIR: begin
        grp_r = 3'd2;
        grp_a = 3'd2;
        ngrp  = 5'(1 << (ln - 2));
      end
      W_ONE: begin
        grp_r = 3'd1;
        grp_a = 3'd1;
        ngrp  = 5'd1;
      end
      W_HALF: begin
        grp_r = 3'd1;
        grp_a = 3'd1;
        ngrp  = 5'd1;
      end
      W_SPLIT: begin
        grp_r = 3'd2;
        grp_a = 3'd2;
        ngrp  = 5'd1;
      end
      default: begin
        grp_r = 3'd2;
        grp_a = 3'd4;
        ngrp  = 5'(1 << (ln - 3));
      end
    endcase
  end

  assign np_add   = npass(wd ? u.fmt : afmt, wd, lc_i);
  assign early_ok = (afmt != FMT_FP64);

  // ---------------------------------------------------------------------------
  // Program: first step, successor
  // ---------------------------------------------------------------------------
  function automatic st_t st_first();
    st_t s;
    s       = '0;
    s.ph    = ordered ? PH_ORD : PH_L1;
    s.ordrd = 1'b0;
    s.pin_h = !ordered && (mode == M_NONE);
    return s;
  endfunction

  // Phase after the level-1 groups / after a level: the first non-empty one.
  function automatic st_t st_after_l1(st_t c);
    st_t s;
    s   = c;
    s.b = '0;
    s.g = '0;
    s.k = '0;
    if (ln >= 2) begin
      s.ph = PH_LV;
      s.lh = ln - 4'd2;
    end else if (NL > 1) begin
      s.ph = PH_B;
      s.lh = 4'(LOG_NL) - 4'd1;
    end else if (lp != 0) begin
      s.ph = PH_C;
      s.lh = lp - 4'd1;
    end else begin
      s.ph = PH_D;
    end
    return s;
  endfunction

  function automatic st_t st_next(st_t c);
    st_t s;
    s = c;
    case (c.ph)
      PH_L1: begin
        if (32'(c.k) + 1 < 32'(grp_r) + 32'(grp_a)) begin
          s.k = c.k + 1'b1;
        end else if (32'(c.g) + 1 < 32'(ngrp)) begin
          s.k = '0;
          s.g = c.g + 1'b1;
        end else begin
          s = st_after_l1(c);
        end
      end
      PH_LV: begin
        if ((32'(c.b) + 1) < (32'(1) << c.lh)) begin
          s.b = c.b + 1'b1;
        end else if (c.lh != 0) begin
          s.b  = '0;
          s.lh = c.lh - 1'b1;
        end else if (NL > 1) begin
          s.b  = '0;
          s.ph = PH_B;
          s.lh = 4'(LOG_NL) - 4'd1;
        end else if (lp != 0) begin
          s.b  = '0;
          s.ph = PH_C;
          s.lh = lp - 4'd1;
        end else begin
          s.ph = PH_D;
        end
      end
      PH_B: begin
        s.pin_h = 1'b0;
        if (c.lh != 0) s.lh = c.lh - 1'b1;
        else if (lp != 0) begin
          s.ph = PH_C;
          s.lh = lp - 4'd1;
        end else s.ph = PH_D;
      end
      PH_C: begin
        s.pin_h = 1'b0;
        if (c.lh != 0) s.lh = c.lh - 1'b1;
        else s.ph = PH_D;
      end
      PH_ORD: begin
        // The first add reads beat 0; the read of beat b + 1 follows the add
        // of the first element of beat b; an element add follows a read.
        if (c.ordrd) begin
          s.ordrd = 1'b0;
        end else begin
          logic [VL_W-1:0] bt;
          bt  = c.i >> les;
          s.i = c.i + 1'b1;
          if (((c.i & ((VL_W'(1) << les) - 1'b1)) == '0) &&
              ((32'(bt) + 1) < 32'(u.src_beats))) begin
            s.ordrd = 1'b1;
            s.rb    = BT_W'(bt) + 1'b1;
          end
        end
      end
      default: ;
    endcase
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Step fields of a program state
  // ---------------------------------------------------------------------------
  typedef struct packed {
    slot_t [NRD-1:0]            slot;
    gen_t [NRD-1:0]             par;
    logic [NRD-1:0]             rd_en;
    logic [NRD-1:0]             cnt_en;
    logic                       has_dst;
    logic                       last;
    logic [2:0]                 np;
    logic                       lc;
    fp_fmt_e                    fmt;
    logic                       widen;
    logic [CMD_FUNCT_W-1:0]     funct;
    logic                       half;
    logic [NU-1:0]              act16;
    logic                       pfree;
    logic                       bank;
    logic                       xph;      // x is a partial (source chosen at launch)
    logic                       yph;
    ogv_fma_red_pkg::red_step_t red;
  } desc_t;

  // Active units: unit n is active when base + (n >> sh) < VL.
  function automatic logic [NU-1:0] act_of(logic [VL_W+1:0] base, logic [1:0] sh);
    logic [NU-1:0] a;
    for (int n = 0; n < NU; n++) a[n] = (base + (VL_W + 2)'(n >> sh)) < (VL_W + 2)'(u.vl);
    return a;
  endfunction

  // Widening source units (16-bit) of the spread half: position n mod 2 NL.
  function automatic logic [NU-1:0] act16_src(logic [VL_W+1:0] base);
    logic [NU-1:0] a;
    for (int n = 0; n < NU; n++) a[n] = (base + (VL_W + 2)'(n % (2 * NL))) < (VL_W + 2)'(u.vl);
    return a;
  endfunction

  // Units of element 0 (the result of the last add).
  function automatic logic [NU-1:0] elem0(logic [1:0] sh);
    logic [NU-1:0] a;
    for (int n = 0; n < NU; n++) a[n] = (n >> sh) == 0;
    return a;
  endfunction

  function automatic slot_t grp_slot(logic [VREG_W-1:0] r, logic [BT_W-1:0] b);
    return slot_t'(r * BPR) + slot_t'(b);
  endfunction

  function automatic desc_t desc_of(st_t s);
    desc_t            d;
    logic  [BT_W-1:0] xb;  // source beats read
    logic  [BT_W-1:0] yb;
    logic             yrd;
    logic  [BT_W-1:0] w;  // add-layout beat of an add
    logic  [BT_W-1:0] h1;
    logic  [VL_W+1:0] ybase;
    logic  [     2:0] a;
    d              = '0;
    d.red.red      = 1'b1;
    d.np           = np_add;
    d.lc           = lc_i;
    d.fmt          = afmt;
    d.widen        = 1'b0;
    d.funct        = CMD_FUNCT_W'(FMA_ADD);
    d.pfree        = 1'b1;
    d.red.yact     = '1;
    d.red.xsrc     = ogv_fma_red_pkg::RSRC_PH;
    d.red.ysrc     = ogv_fma_red_pkg::RSRC_PH;
    d.red.mm       = (u.funct == FMA_REDMAX) || (u.funct == FMA_REDMIN);
    d.red.mx       = (u.funct == FMA_REDMAX);
    d.slot[RD_VS1] = grp_slot(u.vs2, '0);
    d.slot[RD_VS2] = grp_slot(u.vs2, '0);
    d.slot[RD_VD]  = grp_slot(u.vd, '0);
    d.par[RD_VD]   = u.par_vd[0];
    h1             = (ln == 0) ? '0 : BT_W'(1) << (ln - 1'b1);
    xb             = '0;
    yb             = '0;
    yrd            = 1'b0;
    w              = '0;
    a              = '0;
    case (s.ph)
      PH_L1: begin
        if (32'(s.k) < 32'(grp_r)) begin
          // Source read into the source hold.
          d.red.rd = 1'b1;
          d.np     = 3'd1;
          d.lc     = 1'b0;
          d.fmt    = FMT_FP32;
          d.pfree  = 1'b0;
          case (mode)
            M_SPLIT, W_SPLIT: begin
              d.red.he = 1'b0;
              if (s.k == 0) begin
                xb              = '0;
                d.rd_en[RD_VS1] = 1'b1;
              end else begin
                yb              = BT_W'(1);
                d.rd_en[RD_VS2] = 1'b1;
              end
            end
            M_PAIR, W_PAIR: begin
              d.red.he = s.k[0];
              if (mode == M_PAIR) begin
                xb  = BT_W'({s.g, 1'b0}) + BT_W'(s.k[0]);
                yb  = xb + h1;
                yrd = yb < nba;
              end else begin
                xb  = BT_W'({s.g, 1'b0}) + BT_W'(s.k[0]);
                yb  = xb + (h1 >> 1);
                yrd = (BT_W'({yb, 1'b0})) < nba;
              end
              d.rd_en[RD_VS1] = 1'b1;
              d.rd_en[RD_VS2] = yrd;
            end
            default: begin  // one source beat
              d.red.he        = 1'b0;
              xb              = '0;
              d.rd_en[RD_VS1] = 1'b1;
            end
          endcase
          d.slot[RD_VS1] = grp_slot(u.vs2, xb);
          d.slot[RD_VS2] = grp_slot(u.vs2, yb);
          d.par[RD_VS1]  = u.par_vs2[xb[PIDX_W-1:0]];
          d.par[RD_VS2]  = u.par_vs2[yb[PIDX_W-1:0]];
          d.bank         = d.rd_en[RD_VS1] ? xb[0] : yb[0];
          d.cnt_en       = d.rd_en;
        end else begin
          // Level-1 add of add-layout beat w and w + h1 from the source hold.
          a          = 3'(32'(s.k) - 32'(grp_r));
          d.red.xsrc = ogv_fma_red_pkg::RSRC_HX;
          d.red.ysrc = ogv_fma_red_pkg::RSRC_HY;
          d.red.pw   = 1'b1;
          case (mode)
            M_PAIR: begin
              w        = BT_W'({s.g, 1'b0}) + BT_W'(a[0]);
              d.red.he = a[0];
            end
            W_PAIR: begin
              w        = BT_W'({s.g, 2'b00}) + BT_W'(a[1:0]);
              d.red.he = a[1];
              d.half   = a[0];
            end
            W_SPLIT: begin
              w      = BT_W'(a[0]);
              d.half = a[0];
            end
            W_HALF: begin
              // The second widened beat is the upper half of the same source
              // beat: the swap moves it into the lower half.
              d.red.ysrc = ogv_fma_red_pkg::RSRC_HX;
              if (NL > 1) d.red.dl = ogv_fma_red_pkg::RED_DL_W'(NL / 2);
              else d.red.um = 2'b10;
            end
            default: ;  // M_SPLIT, W_ONE: w = 0
          endcase
          d.red.wi = ogv_fma_red_pkg::RED_PH_W'(w);
          ybase    = (VL_W + 2)'(w + h1) << le;
          if (wd) begin
            d.fmt      = u.fmt;
            d.widen    = 1'b1;
            d.np       = np_add;
            d.red.yact = (mode == W_ONE) ? '0 : ogv_fma_red_pkg::RED_MAX_NU'(act16_src(ybase));
          end else begin
            d.red.yact = ogv_fma_red_pkg::RED_MAX_NU'(act_of(ybase, ashift));
          end
          d.act16 = act_of((VL_W + 2)'(w) << le, ashift);
          // No active y element: y is the identity whatever it holds; take it
          // from the entry's x beat, which was read (a y beat past the
          // group was not, and its error bit is stale).
          if (d.red.yact == '0) d.red.ysrc = ogv_fma_red_pkg::RSRC_HX;
        end
      end
      PH_LV: begin
        d.red.xi = ogv_fma_red_pkg::RED_PH_W'(s.b);
        d.red.yi = ogv_fma_red_pkg::RED_PH_W'(32'(s.b) + (32'(1) << s.lh));
        d.red.wi = ogv_fma_red_pkg::RED_PH_W'(s.b);
        d.red.pw = 1'b1;
        d.red.yact = ogv_fma_red_pkg::RED_MAX_NU
            '(act_of((VL_W + 2)'(32'(s.b) + (32'(1) << s.lh)) << le, ashift));
        d.act16 = act_of((VL_W + 2)'(s.b) << le, ashift);
      end
      PH_B, PH_C: begin
        if (s.pin_h) begin
          d.red.xsrc = ogv_fma_red_pkg::RSRC_HX;
          d.red.ysrc = ogv_fma_red_pkg::RSRC_HX;
        end
        d.red.pw = 1'b1;
        if (s.ph == PH_B) begin
          d.red.dl = ogv_fma_red_pkg::RED_DL_W'(32'(1) << s.lh);
          d.red.yact =
              ogv_fma_red_pkg::RED_MAX_NU'(act_of((VL_W + 2)'(32'(1) << s.lh) << lp, ashift));
        end else begin
          d.red.um   = 2'((32'(1) << s.lh) << ashift);
          d.red.yact = ogv_fma_red_pkg::RED_MAX_NU'(act_of((VL_W + 2)'(32'(1) << s.lh), ashift));
        end
        // Every unit of an element below VL computes, but only lanes l < d
        // (stage B) or positions p < d of lane 0 (stage C) perform a combine
        // of the order; the other units' results are never used and their
        // flags do not count.
        d.act16    = act_of('0, ashift);
        d.red.flim = 1'b1;
        d.red.flog = (s.ph == PH_B) ? 3'(s.lh) + 3'd2 : 3'(s.lh) + 3'(ashift);
      end
      PH_D: begin
        if (s.pin_h) d.red.ysrc = ogv_fma_red_pkg::RSRC_HX;
        d.red.xsrc       = ogv_fma_red_pkg::RSRC_VRF;
        d.slot[RD_VS1]   = grp_slot(u.vs1, '0);
        d.par[RD_VS1]    = u.par_vs1[0];
        d.rd_en[RD_VS1]  = 1'b1;
        d.cnt_en[RD_VS1] = 1'b1;
        d.rd_en[RD_VD]   = 1'b1;
        d.has_dst        = 1'b1;
        d.last           = 1'b1;
        d.pfree          = 1'b0;
        d.bank           = 1'b0;
        d.act16          = elem0(ashift);
      end
      default: begin  // PH_ORD
        logic [VL_W-1:0] bt;
        logic [VL_W-1:0] q;
        bt = s.i >> les;
        q  = s.i & ((VL_W'(1) << les) - 1'b1);
        if (s.ordrd) begin
          // Read of the next source beat into the source hold.
          xb              = s.rb;
          d.red.rd        = 1'b1;
          d.red.he        = xb[0];
          d.np            = 3'd1;
          d.lc            = 1'b0;
          d.fmt           = FMT_FP32;
          d.pfree         = 1'b0;
          d.slot[RD_VS2]  = grp_slot(u.vs2, xb);
          d.par[RD_VS2]   = u.par_vs2[xb[PIDX_W-1:0]];
          d.rd_en[RD_VS2] = 1'b1;
          d.cnt_en        = d.rd_en;
          d.bank          = xb[0];
        end else begin
          d.red.ysrc = ogv_fma_red_pkg::RSRC_HY;
          d.red.he   = bt[0];
          d.red.dl   = ogv_fma_red_pkg::RED_DL_W'(q >> lps);
          d.red.um   = 2'((q & ((VL_W'(1) << lps) - 1'b1)) << sshift);
          d.red.pw   = 1'b1;
          d.act16    = elem0(ashift);
          if (wd) begin
            d.fmt     = u.fmt;
            d.widen   = 1'b1;
            d.funct   = CMD_FUNCT_W'(FMA_MACC);
            d.red.mac = 1'b1;
          end
          if (s.i == '0) begin
            // The first add reads the seed and source beat 0 (element 0 in
            // place, the beat kept in the source hold for the next elements).
            d.red.xsrc       = ogv_fma_red_pkg::RSRC_VRF;
            d.red.ysrc       = ogv_fma_red_pkg::RSRC_VRF;
            d.red.rd         = 1'b1;
            d.slot[RD_VS1]   = grp_slot(u.vs1, '0);
            d.par[RD_VS1]    = u.par_vs1[0];
            d.rd_en[RD_VS1]  = 1'b1;
            d.cnt_en[RD_VS1] = 1'b1;
            d.slot[RD_VS2]   = grp_slot(u.vs2, '0);
            d.par[RD_VS2]    = u.par_vs2[0];
            d.rd_en[RD_VS2]  = 1'b1;
            d.cnt_en[RD_VS2] = 1'b1;
            d.pfree          = 1'b0;
            d.bank           = 1'b0;
          end
          if (32'(s.i) + 1 == 32'(u.vl)) begin
            d.rd_en[RD_VD] = 1'b1;
            d.has_dst      = 1'b1;
            d.last         = 1'b1;
            d.pfree        = 1'b0;
            d.bank         = 1'b0;
          end
        end
      end
    endcase
    // A read step has no partial operand (its x and y are unused).
    d.xph = (d.red.xsrc == ogv_fma_red_pkg::RSRC_PH) && !d.red.rd;
    d.yph = (d.red.ysrc == ogv_fma_red_pkg::RSRC_PH) && !d.red.rd;
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // State: program position and the registered fields of the offered step
  // ---------------------------------------------------------------------------
  logic                        act_q;
  st_t                         st_q;
  st_t                         st_n;
  desc_t                       d_q;
  logic  [NPH-1:0][DIST_W-1:0] rem_q;  // cycles until the partial is in the hold
  logic                        start;
  logic                        adv;

  assign start = head_valid_i && is_red && (u.vl != '0) && !act_q && !flush_i;
  assign adv   = act_q && launch_i;
  assign st_n  = act_q ? st_next(st_q) : st_first();

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) act_q <= 1'b0;
    else if (start) act_q <= 1'b1;
    else if (adv && d_q.last) act_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (start || adv) begin
      st_q <= st_n;
      d_q  <= desc_of(st_n);
    end
  end

  // A step with a partial-hold write sets its entry's distance: the hold is
  // written at the end of the last pass's C8, step_wlat(np) cycles after the
  // launch; a step launched rem cycles later reads the final bus (rem 1), the
  // early bus (rem 2, not FP64) or the hold (rem 0).
  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      rem_q <= '0;
    end else begin
      for (int e = 0; e < NPH; e++) begin
        if (adv && d_q.red.pw && (32'(d_q.red.wi) == e)) begin
          rem_q[e] <= DIST_W'(step_wlat(d_q.np) - 1);
        end else if (rem_q[e] != '0) begin
          rem_q[e] <= rem_q[e] - 1'b1;
        end
      end
    end
  end

  // Queue cost still to count down (ogv_issue_pkg::red_cost at the start).
  logic [LOAD_W:0] debt_q;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) debt_q <= '0;
    else
      debt_q <= debt_q - (LOAD_W + 1)'(ldec_i) + (start ? (LOAD_W + 1)'(red_cost(
          u.funct, u.vl, u.src_beats, NL
      )) : '0);
  end

  assign debt_o = (debt_q != '0);

  function automatic logic rdy(logic [DIST_W-1:0] r);
    return (r == '0) || (r == DIST_W'(1)) || ((r == DIST_W'(2)) && early_ok);
  endfunction

  function automatic ogv_fma_red_pkg::red_src_e src_of(logic [DIST_W-1:0] r);
    if (r == DIST_W'(1)) return ogv_fma_red_pkg::RSRC_FINAL;
    if (r == DIST_W'(2)) return ogv_fma_red_pkg::RSRC_EARLY;
    return ogv_fma_red_pkg::RSRC_PH;
  endfunction

  logic [DIST_W-1:0] xrem;
  logic [DIST_W-1:0] yrem;

  assign xrem = rem_q[d_q.red.xi[$clog2(NPH)-1:0]];
  assign yrem = rem_q[d_q.red.yi[$clog2(NPH)-1:0]];

  always_comb begin
    red_o = d_q.red;
    if (d_q.xph) red_o.xsrc = src_of(xrem);
    if (d_q.yph) red_o.ysrc = src_of(yrem);
    red_o.yact         = '0;
    red_o.yact[NU-1:0] = d_q.red.yact[NU-1:0];
  end

  assign active_o  = act_q;
  assign wait_o    = head_valid_i && is_red && (u.vl != '0) && !act_q;
  assign ready_o   = (!d_q.xph || rdy(xrem)) && (!d_q.yph || rdy(yrem));
  assign pfree_o   = d_q.pfree;
  assign bank_o    = d_q.bank;
  assign slot_o    = d_q.slot;
  assign par_o     = d_q.par;
  assign rd_en_o   = d_q.rd_en;
  assign cnt_en_o  = d_q.cnt_en;
  assign has_dst_o = d_q.has_dst;
  assign last_o    = d_q.last;
  assign np_o      = d_q.np;
  assign lc_o      = d_q.lc;
  assign fmt_o     = d_q.fmt;
  assign widen_o   = d_q.widen;
  assign funct_o   = d_q.funct;
  assign half_o    = d_q.half;
  assign act16_o   = d_q.act16;

endmodule
