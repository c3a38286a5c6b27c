// ogv_issue_dec: issue register and per-beat group decode of the issue unit.
// Function : holds the uop taken from the front end (one entry) together with
//            its per-slot decode: the slots it writes (iss_wr_o) and its
//            counted reads of each slot (iss_inc_o, 0 to 3). The decision
//            stage of ogv_issue reads only these registers, so no path runs
//            from the front end's uop to a queue push, the scoreboard or the
//            front end's ready. A flush rewrites a held uop to a FLUSHED
//            UNIT_NONE uop (it still allocates and completes FLUSHED).
// Latency  : one cycle from in_uop_i to uop_o.
// Handshake: in_valid_i/in_ready_o; in_ready_o is high when the register is
//            empty or take_i empties it this cycle, except for a legal
//            CLRTRAP, which is taken only into an empty register (so the front
//            end's completion-queue-empty test covers every older command).
//            take_i (the decision issues the held uop) needs valid_o.
module ogv_issue_dec #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NS  = ogv_pkg::nslot(CFG)
) (
    // clock and reset
    input  logic                        clk,
    input  logic                        rst_ni,
    // flush of all uncommitted work
    input  logic                        flush_i,
    // uop from the front end
    input  logic                        in_valid_i,
    input  ogv_pkg::uop_t               in_uop_i,
    output logic                        in_ready_o,
    // held uop and its decode, to the decision stage
    output logic                        valid_o,
    output ogv_pkg::uop_t               uop_o,
    output logic          [NS-1:0]      iss_wr_o,    // slots the uop writes
    output logic          [NS-1:0][1:0] iss_inc_o,   // counted reads per slot
    output logic                        clrtrap_o,   // the held uop is a CLRTRAP
    input  logic                        take_i       // the held uop issues this cycle
);

  import ogv_pkg::*;

  localparam int unsigned BPR = ogv_pkg::bpr(CFG);

  if (!ogv_pkg::cfg_legal(CFG) || NS < 2) begin : g_chk_cfg
    $fatal(1, "ogv_issue_dec: illegal configuration");
  end

  // ---------------------------------------------------------------------------
  // Decode of the incoming uop (front-end register to the issue register)
  // ---------------------------------------------------------------------------
  uop_t                       u;
  logic                       is_fma;
  logic                       is_store;
  logic                       is_div;
  logic                       is_load;
  logic                       is_misc;
  logic                       cnt_vs1;
  logic                       cnt_vs2;
  logic                       cnt_vd;
  logic                       wr_any;
  logic [GRP_BEAT_W-1:0]      vd_beats;
  logic                       in_clrtrap;
  logic [        NS-1:0]      wr_d;
  logic [        NS-1:0][1:0] inc_d;

  assign u = in_uop_i;
  assign is_fma = (u.unit == UNIT_FMA);
  assign is_store = (u.unit == UNIT_STORE);
  assign is_div = (u.unit == UNIT_DIV);
  assign is_load = (u.unit == UNIT_LOAD);
  assign is_misc = (u.unit == UNIT_MISC);
  // A legal CLRTRAP (the one the front end holds back while the completion
  // queue is busy); an illegal or FLUSHED one completes like any other uop.
  assign in_clrtrap = (u.cls == CLS_CFG) && (u.funct == CMD_FUNCT_W'(CFG_CLRTRAP)) &&
      (u.pre_status == ST_OK);

  // Counted reads: the ones whose unit reports a read event per beat (FMA
  // divide and misc sources, store data, the index vector of an indexed
  // load or store). Load, divide and misc merge reads are not counted.
  assign cnt_vs1 = (is_fma || is_div || is_misc) && u.rd_vs1 && !u.vscalar;
  assign cnt_vs2 = (is_fma || is_div || is_misc || is_load || is_store) && u.rd_vs2;
  assign cnt_vd = (is_fma || is_store) && u.rd_vd;
  assign wr_any = (is_fma || is_load || is_div || is_misc) && u.wr_vd;
  assign vd_beats = u.wr_vd ? u.dst_beats : u.src_beats;

  function automatic logic in_grp(int unsigned s, logic [VREG_W-1:0] r, logic [GRP_BEAT_W-1:0] n);
    int unsigned base;
    base = int'(r) * BPR;
    return (s >= base) && (s < base + int'(n));
  endfunction

  always_comb begin
    for (int s = 0; s < NS; s++) begin
      inc_d[s] = 2'(cnt_vs1 && in_grp(s, u.vs1, u.src_beats)) +
          2'(cnt_vs2 && in_grp(s, u.vs2, u.src_beats)) + 2'(cnt_vd && in_grp(s, u.vd, vd_beats));
      wr_d[s] = wr_any && in_grp(s, u.vd, u.dst_beats);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue register
  // ---------------------------------------------------------------------------
  logic v_q;
  logic load;  // a uop enters the register

  assign in_ready_o = !v_q || (take_i && !in_clrtrap);
  assign load       = in_valid_i && in_ready_o && !flush_i;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      v_q <= 1'b0;
    end else if (load) begin
      v_q <= 1'b1;
    end else if (take_i) begin
      v_q <= 1'b0;
    end
  end

  // A uop held at a flush was taken before it, so it is younger than the
  // trap: it becomes FLUSHED (allocation only, no scoreboard effect), as the
  // front end does with the uop of its output stage. A CLRTRAP is never held
  // at a flush: it enters only an empty register, when the front end has
  // seen the completion queue empty, so no older command can trap.
  always_ff @(posedge clk) begin
    if (load) begin
      uop_o     <= u;
      iss_wr_o  <= wr_d;
      iss_inc_o <= inc_d;
      clrtrap_o <= in_clrtrap;
    end else if (flush_i && v_q) begin
      uop_o.unit       <= UNIT_NONE;
      uop_o.rd_vd      <= 1'b0;
      uop_o.rd_vs1     <= 1'b0;
      uop_o.rd_vs2     <= 1'b0;
      uop_o.wr_vd      <= 1'b0;
      uop_o.pre_status <= ST_FLUSHED;
      uop_o.pre_cause  <= CAUSE_NONE;
      uop_o.pre_result <= '0;
      iss_wr_o         <= '0;
      iss_inc_o        <= '0;
    end
  end

  assign valid_o = v_q;

endmodule
