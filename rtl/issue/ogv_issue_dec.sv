// ogv_issue_dec: issue register (two-entry skid register) and per-beat group
// decode of the issue unit.
// Function : holds up to two uops taken from the front end, each with its
//            per-slot decode: the slots it writes (iss_wr_o) and its counted
//            reads of each slot (iss_inc_o, 0 to 3). The decision stage of
//            ogv_issue reads only the head entry, so no path runs from the
//            front end's uop to a queue push or the scoreboard. A flush
//            rewrites every held uop to a FLUSHED UNIT_NONE uop (it still
//            allocates and completes FLUSHED).
// Latency  : one cycle from in_uop_i to uop_o (empty register); a uop taken
//            behind a held one moves to the head when the head issues.
// Handshake: in_valid_i/in_ready_o; in_ready_o comes from the occupancy flops
//            (high while fewer than two uops are held), never from take_i,
//            except that a legal CLRTRAP is taken only into an empty register
//            (so the front end's completion-queue-empty test covers every
//            older command). take_i (the decision issues the head) needs
//            valid_o.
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
  logic [GRP_BEAT_W-1:0]      vs1_beats;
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
  // A reduction reads its seed from beat 0 of vs1 only.
  assign vs1_beats = (is_fma && ogv_issue_pkg::fma_is_red(
      u.funct
  ) && (u.src_beats != '0)) ? GRP_BEAT_W'(1) : u.src_beats;

  function automatic logic in_grp(int unsigned s, logic [VREG_W-1:0] r, logic [GRP_BEAT_W-1:0] n);
    int unsigned base;
    base = int'(r) * BPR;
    return (s >= base) && (s < base + int'(n));
  endfunction

  always_comb begin
    for (int s = 0; s < NS; s++) begin
      inc_d[s] = 2'(cnt_vs1 && in_grp(s, u.vs1, vs1_beats)) +
          2'(cnt_vs2 && in_grp(s, u.vs2, u.src_beats)) + 2'(cnt_vd && in_grp(s, u.vd, vd_beats));
      wr_d[s] = wr_any && in_grp(s, u.vd, u.dst_beats);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue register: head entry (read by the decision) and skid entry
  // ---------------------------------------------------------------------------
  // Occupancy: v_q[0] the head is valid, v_q[1] the skid entry is valid (only
  // behind a valid head). in_ready_o is the flop full_n_q (fewer than two
  // uops held), so the front end's dequeue never waits for this cycle's
  // issue decision; the one input term is the CLRTRAP test on the presented
  // uop (a compare of its class, function and status).
  logic [1:0] v_q;
  logic       full_n_q;  // fewer than two uops held
  logic       load;  // a uop enters the register
  logic       load_head;  // ... into the head entry
  logic       load_skid;  // ... into the skid entry
  logic       shift;  // the skid entry moves to the head
  logic [1:0] v_d;

  assign in_ready_o = full_n_q && !(in_clrtrap && v_q[0]);
  assign load       = in_valid_i && in_ready_o && !flush_i;
  assign shift      = take_i && v_q[1];
  assign load_head  = load && (!v_q[0] || (take_i && !v_q[1]));
  assign load_skid  = load && !load_head;

  always_comb begin
    v_d = v_q;
    if (take_i) v_d = {1'b0, v_q[1]};
    if (load_head) v_d[0] = 1'b1;
    if (load_skid) v_d[1] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      v_q      <= 2'b00;
      full_n_q <= 1'b1;
    end else begin
      v_q      <= v_d;
      full_n_q <= !v_d[1];
    end
  end

  // A uop held at a flush was taken before it, so it is younger than the
  // trap: it becomes FLUSHED (allocation only, no scoreboard effect), as the
  // front end does with the uop of its output stage. A CLRTRAP is never held
  // at a flush: it enters only an empty register, when the front end has
  // seen the completion queue empty, so no older command can trap. A flush
  // blocks both the issue and the load, so no entry moves in its cycle.
  uop_t               skid_uop_q;
  logic [NS-1:0]      skid_wr_q;
  logic [NS-1:0][1:0] skid_inc_q;
  logic               skid_clrtrap_q;

  always_ff @(posedge clk) begin
    if (load_skid) begin
      skid_uop_q     <= u;
      skid_wr_q      <= wr_d;
      skid_inc_q     <= inc_d;
      skid_clrtrap_q <= in_clrtrap;
    end else if (flush_i && v_q[1]) begin
      skid_uop_q <= uop_flushed(skid_uop_q);
      skid_wr_q  <= '0;
      skid_inc_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_head) begin
      uop_o     <= u;
      iss_wr_o  <= wr_d;
      iss_inc_o <= inc_d;
      clrtrap_o <= in_clrtrap;
    end else if (shift) begin
      uop_o     <= skid_uop_q;
      iss_wr_o  <= skid_wr_q;
      iss_inc_o <= skid_inc_q;
      clrtrap_o <= skid_clrtrap_q;
    end else if (flush_i && v_q[0]) begin
      uop_o     <= uop_flushed(uop_o);
      iss_wr_o  <= '0;
      iss_inc_o <= '0;
    end
  end

  assign valid_o = v_q[0];

endmodule
