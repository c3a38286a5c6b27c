// ogv_lsu_scan: access-fault scanner of the load-store unit.
// Function : walks the accesses of one direction (loads or stores) in program
//            order, one step per cycle. A unit-stride step is the rest of the
//            access in the current 8-beat block (the burst the AR or AW side
//            forms) when one granting region holds it, else one bus beat
//            checked byte by byte; a strided step is one element, checked for
//            misalignment and byte by byte; an indexed step is one element
//            at the next address of the index reader, whose checked address
//            goes to the element-address queue. Per entry (load slot or
//            store-table entry) it keeps the number of leading bus beats or
//            elements found permitted and the first fault: its position,
//            cause (MISALIGNED before LOAD_PERM or STORE_PERM) and lowest
//            faulting element. A faulted access is not scanned further (an
//            indexed one still consumes its remaining addresses unchecked).
// Latency  : two cycles from a step's start to its entry update (check
//            stage, result stage); one step per cycle.
// Handshake: in_valid_i/in_pop_o on the oldest unscanned entry (the parent
//            keeps the order); clr_i resets an entry when it is allocated;
//            status outputs are registered.
module ogv_lsu_scan #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    parameter  int unsigned   NENT  = 8,
    parameter  bit            WRITE = 1'b0,
    localparam int unsigned   IW    = (NENT > 1) ? $clog2(NENT) : 1
) (
    // clock and reset
    input logic clk,
    input logic rst_ni,
    input logic flush_i,
    // regions (register block, applied set)
    input ogv_pkg::mpu_region_t [CFG.nmpu-1:0] mpu_i,
    // oldest entry not yet scanned
    input logic in_valid_i,
    input logic [IW-1:0] in_idx_i,
    input ogv_lsu_pkg::acc_desc_t in_desc_i,
    input logic in_skip_i,  // nothing to scan
    output logic in_pop_o,
    // element addresses of indexed accesses (index reader), checked addresses
    input logic ix_valid_i,
    input logic [ogv_pkg::AXI_ADDR_W-1:0] ix_ea_i,
    input logic ix_room_i,  // the element-address queue takes the results in flight
    output logic ix_pop_o,
    output logic ea_push_o,
    output logic [ogv_pkg::AXI_ADDR_W-1:0] ea_o,
    output logic ea_pend_o,  // a checked address may be pushed next cycle
    // entry allocation
    input logic clr_i,
    input logic [IW-1:0] clr_idx_i,
    // per-entry status
    output logic [NENT-1:0][ogv_lsu_pkg::BCNT_W-1:0] ok_o,
    output logic [NENT-1:0] flt_o,
    output ogv_pkg::cause_e [NENT-1:0] cause_o,
    output logic [NENT-1:0][ogv_pkg::ELEM_IDX_W-1:0] elem_o,
    output logic [NENT-1:0] done_o
);

  import ogv_lsu_pkg::*;

  localparam int unsigned BB = ogv_pkg::axi_strb_w(CFG);
  localparam int unsigned OFF_W = $clog2(BB);
  localparam int unsigned BA_W = ogv_pkg::AXI_ADDR_W - OFF_W;
  localparam int unsigned BLK_W = $clog2(ogv_pkg::AXI_MAX_BURST);
  localparam ogv_pkg::cause_e PERM_CAUSE = WRITE ? ogv_pkg::CAUSE_STORE_PERM :
                                                   ogv_pkg::CAUSE_LOAD_PERM;

  if (NENT < 1) begin : g_chk
    $fatal(1, "ogv_lsu_scan: at least one entry");
  end

  // ---------------------------------------------------------------------------
  // Entry status
  // ---------------------------------------------------------------------------
  logic [NENT-1:0][BCNT_W-1:0] ok_q;
  logic [NENT-1:0] flt_q;
  logic [NENT-1:0] done_q;
  ogv_pkg::cause_e [NENT-1:0] cause_q;
  logic [NENT-1:0][ogv_pkg::ELEM_IDX_W-1:0] elem_q;

  // ---------------------------------------------------------------------------
  // Check stage: the step at position k_q of the oldest unscanned entry
  // ---------------------------------------------------------------------------
  logic [BCNT_W-1:0] k_q;
  logic [ogv_pkg::AXI_ADDR_W-1:0] ea_q;  // address of step k_q (k_q > 0)
  logic [ogv_pkg::AXI_ADDR_W-1:0] cur_ea;
  logic [OFF_W-1:0] base_off;
  logic [OFF_W-1:0] end_off;
  logic [BB-1:0] act;
  logic [BB-1:0] bad;
  logic [2:0] esz_m;
  logic mis;
  logic last_step;
  logic skip_all;
  logic go;
  logic [BA_W-1:0] cur_beat;
  logic [BCNT_W-1:0] rem;  // steps left in the access
  logic [BLK_W:0] blk_room;  // bus beats left in the 8-beat block
  logic [BCNT_W-1:0] blk_n;  // bus beats of the access in the block
  logic blk_end;  // the block step ends the access
  logic [BA_W-1:0] hi_beat;
  logic [ogv_pkg::AXI_ADDR_W-1:0] rng_hi;
  logic rng_ok;
  logic [BCNT_W-1:0] step_n;  // steps passed in this cycle
  logic [ogv_pkg::NF_W-1:0] cur_f;
  logic [ogv_pkg::NF_W-1:0] f_q;
  logic ix_stall;  // indexed: next address not yet there, or no room for it

  assign ix_stall  = in_desc_i.indexed && !(ix_valid_i && ix_room_i);
  assign cur_ea    = in_desc_i.indexed ? ix_ea_i : (k_q == '0) ? in_desc_i.addr : ea_q;
  assign cur_f     = (k_q == '0) ? '0 : f_q;  // field (strided segmented)
  assign base_off  = in_desc_i.addr[OFF_W-1:0];
  assign end_off   = OFF_W'(in_desc_i.addr[OFF_W-1:0] + OFF_W'(in_desc_i.len) - 1'b1);
  assign esz_m     = 3'((4'd1 << esz_log2(in_desc_i.sew)) - 4'd1);
  assign cur_beat  = cur_ea[ogv_pkg::AXI_ADDR_W-1:OFF_W];
  assign rem       = in_desc_i.nbus - k_q;
  assign blk_room  = (BLK_W + 1)'(ogv_pkg::AXI_MAX_BURST) - (BLK_W + 1)'(cur_beat[BLK_W-1:0]);
  assign blk_n     = (BCNT_W'(blk_room) < rem) ? BCNT_W'(blk_room) : rem;
  assign blk_end   = (blk_n == rem);
  // last byte of the block step: within the block, so only the low beat bits
  // change (also when the access wraps at the top of the address space)
  assign hi_beat   = {cur_beat[BA_W-1:BLK_W], cur_beat[BLK_W-1:0] + BLK_W'(blk_n - 1'b1)};
  assign rng_hi    = {hi_beat, blk_end ? end_off : OFF_W'(BB - 1)};
  // unit stride: the whole block step when one region holds it, else one
  // bus beat (its bytes checked one by one); strided: one element
  assign step_n    = (!in_desc_i.strided && rng_ok) ? blk_n : BCNT_W'(1);
  assign last_step = (step_n == rem);
  // An access with nothing to check, or one already faulted, leaves at once;
  // a faulted indexed access consumes its remaining addresses first (its
  // steps change no status), so the index reader's stream stays aligned.
  assign skip_all  = in_skip_i || (in_desc_i.nbus == '0) || (flt_q[in_idx_i] && !in_desc_i.indexed);
  assign go        = in_valid_i && !flush_i && !skip_all && !ix_stall;
  assign in_pop_o  = in_valid_i && !flush_i && (skip_all || (last_step && !ix_stall));
  assign ix_pop_o  = go && in_desc_i.indexed;

  always_comb begin
    if (in_desc_i.strided) begin
      // one element: its bytes in its bus beat (an aligned element never
      // spans two beats; a misaligned one faults anyway)
      act = BB'(~(BB'('1) << (1 << esz_log2(in_desc_i.sew)))) << cur_ea[OFF_W-1:0];
      mis = (cur_ea[2:0] & esz_m) != '0;
    end else begin
      act = '1;
      if (k_q == '0) act = act & (BB'('1) << base_off);
      if (rem == BCNT_W'(1)) act = act & (BB'('1) >> (OFF_W'(BB - 1) - end_off));
      mis = 1'b0;
    end
  end

  ogv_lsu_mpu #(
      .CFG(CFG)
  ) u_mpu (
      .mpu_i   (mpu_i),
      .wr_i    (WRITE),
      .beat_i  (cur_beat),
      .act_i   (act),
      .lo_i    (cur_ea),
      .hi_i    (rng_hi),
      .bad_o   (bad),
      .rng_ok_o(rng_ok)
  );

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      k_q <= '0;
    end else if (in_pop_o) begin
      k_q <= '0;
    end else if (go) begin
      k_q <= k_q + step_n;
    end
  end

  // next step: the next element, or the next bus beat
  always_ff @(posedge clk) begin
    if (go) begin
      ea_q <= in_desc_i.strided ? cur_ea + str_step(
          in_desc_i, cur_f
      ) : {cur_beat + BA_W'(step_n), OFF_W'(0)};
      f_q <= str_fnext(in_desc_i, cur_f);
    end
  end

  // ---------------------------------------------------------------------------
  // Result stage: lowest faulting element of the step, entry update
  // ---------------------------------------------------------------------------
  logic                                    s2_v_q;
  logic          [                 IW-1:0] s2_idx_q;
  logic          [             BCNT_W-1:0] s2_k_q;
  logic          [                 BB-1:0] s2_bad_q;
  logic                                    s2_mis_q;
  logic                                    s2_last_q;
  logic          [             BCNT_W-1:0] s2_n_q;
  logic                                    s2_str_q;
  logic          [              OFF_W-1:0] s2_off_q;
  logic                                    s2_ix_q;
  logic          [ogv_pkg::AXI_ADDR_W-1:0] s2_ea_q;
  ogv_pkg::sew_e                           s2_sew_q;
  logic          [              OFF_W-1:0] s2_pos;
  logic                                    s2_flt;
  logic          [ogv_pkg::ELEM_IDX_W-1:0] s2_elem;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) s2_v_q <= 1'b0;
    else s2_v_q <= go;
  end

  always_ff @(posedge clk) begin
    if (go) begin
      s2_idx_q  <= in_idx_i;
      s2_k_q    <= k_q;
      s2_bad_q  <= (!in_desc_i.strided && rng_ok) ? '0 : bad;
      s2_n_q    <= step_n;
      s2_mis_q  <= mis;
      s2_last_q <= last_step;
      s2_str_q  <= in_desc_i.strided;
      s2_off_q  <= base_off;
      s2_sew_q  <= in_desc_i.sew;
      s2_ix_q   <= in_desc_i.indexed;
      s2_ea_q   <= cur_ea;
    end
  end

  // lowest byte of the beat that is accessed and not permitted
  always_comb begin
    s2_pos = '0;
    for (int b = BB - 1; b >= 0; b--) begin
      if (s2_bad_q[b]) s2_pos = OFF_W'(b);
    end
  end

  assign s2_flt = s2_mis_q || (s2_bad_q != '0);
  // a permitted element of an indexed access, before any fault of the access
  assign ea_push_o = s2_v_q && s2_ix_q && !s2_flt && !flt_q[s2_idx_q];
  assign ea_o = s2_ea_q;
  assign ea_pend_o = s2_v_q && s2_ix_q;
  // strided: the step is the element; unit stride: the element holding
  // group byte k x BB + pos - off (pos >= off in the first beat)
  assign s2_elem = s2_str_q ? ogv_pkg::ELEM_IDX_W'(s2_k_q) : elem_of(
      (LEN_W'(s2_k_q) << OFF_W) + LEN_W'(s2_pos) - LEN_W'(s2_off_q), s2_sew_q
  );

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      ok_q   <= '0;
      flt_q  <= '0;
      done_q <= '0;
    end else begin
      for (int e = 0; e < NENT; e++) begin
        if (clr_i && clr_idx_i == IW'(e)) begin
          ok_q[e]   <= '0;
          flt_q[e]  <= 1'b0;
          done_q[e] <= 1'b0;
        end else begin
          if (s2_v_q && s2_idx_q == IW'(e) && !flt_q[e]) begin
            if (s2_flt) begin
              flt_q[e]  <= 1'b1;
              done_q[e] <= 1'b1;
            end else begin
              ok_q[e] <= s2_k_q + s2_n_q;
              if (s2_last_q) done_q[e] <= 1'b1;
            end
          end
          if (in_pop_o && !go && in_idx_i == IW'(e)) done_q[e] <= 1'b1;
        end
      end
    end
  end

  // fault details (datapath, valid with flt_q)
  always_ff @(posedge clk) begin
    for (int e = 0; e < NENT; e++) begin
      if (s2_v_q && s2_idx_q == IW'(e) && !flt_q[e] && s2_flt) begin
        cause_q[e] <= s2_mis_q ? ogv_pkg::CAUSE_MISALIGNED : PERM_CAUSE;
        elem_q[e]  <= s2_elem;
      end
    end
  end

  assign ok_o    = ok_q;
  assign flt_o   = flt_q;
  assign cause_o = cause_q;
  assign elem_o  = elem_q;
  assign done_o  = done_q;

endmodule
