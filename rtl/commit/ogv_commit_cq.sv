// ogv_commit_cq: completion queue storage.
// Function : CFG.cq_depth entries in program order, allocated by issue at the
//            tail (tag = index and wrap bit), completed by the execution units'
//            reports (matched by index and wrap bit), retired at the head by
//            ogv_commit. UNIT_NONE entries are complete at allocation with
//            their pre-status, cause and result. Entries marked flushed are
//            answered FLUSHED; reports for them are ignored.
// Latency  : an entry allocated or completed in cycle t is visible at the
//            head outputs in cycle t+1.
// Handshake: alloc.ready = not full and hb_fits_i (the history-buffer
//            reservation of the offered uop fits). retire_i removes the head;
//            flush_all_i marks every entry flushed, flush_young_i every entry
//            but the head; flush_alloc_i marks the entry allocated in the same
//            cycle flushed.
module ogv_commit_cq #(
    parameter ogv_pkg::cfg_t CFG  = ogv_pkg::CFG_EDGE,
    parameter int unsigned   NCPL = CFG.nfma + 4
) (
    // clock and reset
    input  logic                    clk,
    input  logic                    rst_ni,
    // allocation (from issue)
           ogv_alloc_if.commit      alloc,
    // completion reports
           ogv_cpl_if.commit        cpl           [NCPL],
    // head control (from ogv_commit)
    input  logic                    retire_i,
    input  logic                    flush_all_i,
    input  logic                    flush_young_i,         // mark every entry but the head
    input  logic                    hb_fits_i,             // the allocation's reservation fits
    input  logic                    flush_alloc_i,
    // head entry
    output logic                    head_valid_o,
    output ogv_pkg::tag_t           head_tag_o,
    output logic                    head_done_o,
    output logic                    head_flushed_o,
    output ogv_commit_pkg::cq_id_t  head_id_o,
    output ogv_commit_pkg::cq_res_t head_res_o,
    // occupancy
    output logic                    empty_o
);

  import ogv_pkg::*;
  import ogv_commit_pkg::*;

  localparam int unsigned DEPTH = CFG.cq_depth;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam logic [CNT_W-1:0] FULL_CNT = CNT_W'(DEPTH);

  if (DEPTH < 2 || DEPTH > MAX_CQ || (DEPTH & (DEPTH - 1)) != 0) begin : g_chk_depth
    $fatal(1, "ogv_commit_cq: cq_depth must be a power of two from 2 to MAX_CQ");
  end

  // Next tag in allocation order: the wrap bit toggles past the last index.
  function automatic tag_t tag_inc(tag_t t);
    tag_t n;
    if (32'(t.idx) == DEPTH - 1) begin
      n.idx  = '0;
      n.wrap = !t.wrap;
    end else begin
      n.idx  = t.idx + 1'b1;
      n.wrap = t.wrap;
    end
    return n;
  endfunction

  // Kind of an allocated uop.
  function automatic cq_kind_e kind_of(unit_e unit, cmd_class_e cls, logic [CMD_FUNCT_W-1:0] funct,
                                       rsp_status_e status);
    if (unit == UNIT_STORE) return K_STORE;
    if (unit != UNIT_NONE || cls != CLS_CFG || status != ST_OK) return K_VEC;
    case (funct)
      CFG_SETVL:    return K_SETVL;
      CFG_SETRM:    return K_VCFG;
      CFG_SETTRAP:  return K_VCFG;
      CFG_CLRTRAP:  return K_CLRTRAP;
      CFG_FENCE:    return K_FENCE;
      CFG_GETFLAGS: return K_GETFLAGS;
      CFG_CLRFLAGS: return K_CLRFLAGS;
      default:      return K_VEC;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Pointers and occupancy
  // ---------------------------------------------------------------------------
  tag_t             head_q;
  tag_t             tail_q;
  logic [CNT_W-1:0] cnt_q;
  logic [CNT_W-1:0] cnt_d;
  logic             do_alloc;
  logic             do_retire;

  assign alloc.ready = (cnt_q != FULL_CNT) && hb_fits_i;
  assign alloc.tag   = tail_q;
  assign do_alloc    = alloc.valid && alloc.ready;
  assign do_retire   = retire_i && (cnt_q != '0);

  always_comb begin
    cnt_d = cnt_q;
    if (do_alloc && !do_retire) cnt_d = cnt_q + 1'b1;
    if (!do_alloc && do_retire) cnt_d = cnt_q - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      cnt_q  <= '0;
    end else begin
      if (do_retire) head_q <= tag_inc(head_q);
      if (do_alloc) tail_q <= tag_inc(tail_q);
      cnt_q <= cnt_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion reports (interface array unpacked into plain arrays)
  // ---------------------------------------------------------------------------
  logic    [NCPL-1:0] rep_valid;
  tag_t               rep_tag   [NCPL];
  cq_res_t            rep_res   [NCPL];

  for (genvar p = 0; p < NCPL; p++) begin : g_rep
    assign rep_valid[p]      = cpl[p].valid;
    assign rep_tag[p]        = cpl[p].cpl.tag;
    assign rep_res[p].flags  = cpl[p].cpl.flags;
    assign rep_res[p].trap   = cpl[p].cpl.trap;
    assign rep_res[p].mcheck = cpl[p].cpl.mcheck;
    assign rep_res[p].cause  = cpl[p].cpl.cause;
    assign rep_res[p].elem   = cpl[p].cpl.elem;
    assign rep_res[p].result = cpl[p].cpl.result;
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  logic    [DEPTH-1:0] valid_q;
  logic    [DEPTH-1:0] done_q;
  logic    [DEPTH-1:0] flushed_q;
  logic    [DEPTH-1:0] wrap_q;
  cq_id_t              id_q       [DEPTH];
  cq_res_t             res_q      [DEPTH];
  cq_id_t              alloc_id;
  cq_res_t             alloc_res;
  logic                alloc_none;

  assign alloc_none = (alloc.uop.unit == UNIT_NONE);

  always_comb begin
    alloc_id.seq = alloc.uop.seq;
    alloc_id.host_tag = alloc.uop.host_tag;
    alloc_id.suppress = alloc.uop.suppress;
    alloc_id.irq = alloc.uop.irq;
    alloc_id.kind = kind_of(alloc.uop.unit, alloc.uop.cls, alloc.uop.funct, alloc.uop.pre_status);
    alloc_id.fof = alloc.uop.fof && (alloc.uop.unit == UNIT_LOAD);
  end

  always_comb begin
    alloc_res.flags  = '0;
    alloc_res.trap   = (alloc.uop.pre_status == ST_TRAP);
    alloc_res.mcheck = (alloc.uop.pre_status == ST_MCHECK);
    alloc_res.cause  = alloc.uop.pre_cause;
    alloc_res.elem   = '0;
    alloc_res.result = alloc.uop.pre_result;
    if (cfg_kind(alloc_id.kind)) begin
      alloc_res.result = LANE_W'({
        alloc.uop.vl, alloc.uop.sew, alloc.uop.lmul, alloc.uop.rm, alloc.uop.trap_en
      });
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic               here_alloc;
    logic               here_retire;
    logic    [NCPL-1:0] hit;
    logic               here_cpl;
    cq_res_t            cpl_sel;

    assign here_alloc  = do_alloc && (32'(tail_q.idx) == i);
    assign here_retire = do_retire && (32'(head_q.idx) == i);

    // A report completes a live, unflushed, incomplete entry of the same
    // generation; the lowest port wins (two reports for one entry in one
    // cycle are a protocol error caught by the bound checker).
    always_comb begin
      for (int unsigned p = 0; p < NCPL; p++) begin
        hit[p] = rep_valid[p] && (32'(rep_tag[p].idx) == i) && (rep_tag[p].wrap == wrap_q[i]);
      end
    end

    assign here_cpl = (hit != '0) && valid_q[i] && !done_q[i] && !flushed_q[i];

    always_comb begin
      cpl_sel = rep_res[0];
      for (int p = NCPL - 1; p >= 0; p--) begin
        if (hit[p]) cpl_sel = rep_res[p];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_ni) begin
        valid_q[i]   <= 1'b0;
        done_q[i]    <= 1'b0;
        flushed_q[i] <= 1'b0;
        wrap_q[i]    <= 1'b0;
      end else begin
        if (here_alloc) begin
          valid_q[i] <= 1'b1;
          done_q[i] <= alloc_none;
          flushed_q[i] <= flush_alloc_i || flush_all_i || flush_young_i ||
              (alloc.uop.pre_status == ST_FLUSHED);
          wrap_q[i] <= tail_q.wrap;
        end else begin
          if (here_retire) valid_q[i] <= 1'b0;
          if (here_cpl) done_q[i] <= 1'b1;
          if (flush_all_i) flushed_q[i] <= 1'b1;
          if (flush_young_i && (32'(head_q.idx) != i)) flushed_q[i] <= 1'b1;
        end
      end
    end

    // Entry payload (datapath: enables, no reset).
    always_ff @(posedge clk) begin
      if (here_alloc) id_q[i] <= alloc_id;
    end

    always_ff @(posedge clk) begin
      if (here_alloc) begin
        res_q[i] <= alloc_res;
      end else if (here_cpl) begin
        res_q[i] <= cpl_sel;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head
  // ---------------------------------------------------------------------------
  logic [IDX_W-1:0] head_idx;

  assign head_idx       = head_q.idx[IDX_W-1:0];
  assign head_valid_o   = valid_q[head_idx];
  assign head_tag_o     = head_q;
  assign head_done_o    = done_q[head_idx];
  assign head_flushed_o = flushed_q[head_idx];
  assign head_id_o      = id_q[head_idx];
  assign head_res_o     = res_q[head_idx];
  assign empty_o        = (cnt_q == '0);

endmodule
