// ogv_lsu_ld_data: load data path of the load-store unit.
// Function : landing buffer (ldb_depth beats shared by the load slots, in an
//            ogv_ram_1wnr), read stage that walks the oldest load's bus beats
//            and realigns two consecutive bus beats into each register beat
//            (rotate by base % bus bytes), read-error tracking (lowest
//            faulting element, merged with the scan's access fault at the
//            load's last requested step), a 4-entry queue of realigned beats,
//            and the VRF write stage: scoreboard check of the head beat
//            (entering the write register, or deciding its merge: old
//            generation written with no pending reader, or the load's checks
//            passed), old-value merge read for a partly active lane word
//            (an uncorrectable error in it: MCHECK), write register, report.
// Latency  : a landed beat is on the VRF write request (from the write
//            register) 4 cycles after its R beat at the earliest; one register
//            beat per cycle.
// Handshake: ld_rd: the old-value read is offered (rd_nreq_o) for the port
//            register of ogv_lsu_rd_share in the cycle the merge is decided and
//            while it waits, rd_gnt_i the grant of the loaded request; ld_wr:
//            req and payload from the write register, held until gnt; a flush
//            empties the register at its edge; completion valid-only, registered.
module ogv_lsu_ld_data #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NLS = ogv_lsu_pkg::nld_slots(CFG),
    localparam int unsigned   SIW = (NLS > 1) ? $clog2(NLS) : 1,
    localparam int unsigned   BW  = ogv_pkg::axi_data_w(CFG),
    localparam int unsigned   LBW = BW + 2,
    localparam int unsigned   LAW = $clog2(CFG.ldb_depth),
    localparam int unsigned   NS  = ogv_pkg::nslot(CFG),
    localparam int unsigned   NL  = CFG.nlanes
) (
    // clock and reset
    input logic clk,
    input logic rst_ni,
    input logic flush_i,
    // landing-buffer write port (R channel)
    input logic lb_we_i,
    input logic [LAW-1:0] lb_waddr_i,
    input logic [LBW-1:0] lb_wdata_i,
    // slot table (ogv_lsu_ld_ctl)
    input ogv_lsu_pkg::acc_desc_t [NLS-1:0] slot_desc_i,
    input logic [NLS-1:0][ogv_lsu_pkg::BCNT_W-1:0] slot_recv_i,
    input logic [NLS-1:0] slot_cpl_done_i,
    input logic [NLS-1:0] slot_flt_i,
    input logic [NLS-1:0][ogv_lsu_pkg::BCNT_W-1:0] slot_fpos_i,
    input ogv_pkg::cause_e [NLS-1:0] slot_fcause_i,
    input logic [NLS-1:0][ogv_pkg::ELEM_IDX_W-1:0] slot_felem_i,
    input logic wrq_valid_i,
    input logic [SIW-1:0] wrq_slot_i,
    output logic wrq_pop_o,
    output logic lb_rd_o,
    input logic [LAW-1:0] lb_raddr_i,
    input logic [$clog2(ogv_pkg::axi_strb_w(CFG))-1:0] lb_eoff_i,
    input logic lb_ovr_i,  // carried beat in place of the landing word read last cycle
    input logic [LBW-1:0] lb_ovr_data_i,
    input logic [NLS-1:0] slot_ixue_i,
    output logic slot_done_o,
    output logic [SIW-1:0] slot_done_slot_o,
    // scoreboard view
    input logic [NS-1:0][ogv_pkg::NGEN-1:0] sb_written_i,
    input logic [NS-1:0][ogv_pkg::NGEN-1:0] sb_rd_idle_i,
    input logic [NS-1:0][ogv_pkg::NGEN-1:0] sb_wr_ok_i,
    // old-value read port (shared VRF port, through ogv_lsu_rd_share)
    output logic rd_nreq_o,
    output ogv_pkg::slot_t rd_nslot_o,
    output ogv_pkg::tag_t rd_ntag_o,  // the load's tag (the read's instruction)
    input logic rd_gnt_i,
    input logic [BW-1:0] rd_rdata_i,
    input logic [NL-1:0] rd_ue_i,
    // VRF write
    output logic wr_req_o,
    output ogv_pkg::slot_t wr_slot_o,
    output logic wr_par_o,
    output ogv_pkg::tag_t wr_tag_o,
    output logic [BW-1:0] wr_wdata_o,
    output logic [NL-1:0] wr_lane_we_o,
    input logic wr_gnt_i,
    // auxiliary completions (ogv_lsu_ld_ctl)
    input logic aux_valid_i,
    input ogv_pkg::cpl_t aux_cpl_i,
    output logic aux_ack_o,
    // completion report
    output logic cpl_valid_o,
    output ogv_pkg::cpl_t cpl_o
);

  import ogv_lsu_pkg::*;

  localparam int unsigned BB = ogv_pkg::axi_strb_w(CFG);
  localparam int unsigned OFF_W = $clog2(BB);
  localparam int unsigned BPR = ogv_pkg::bpr(CFG);
  localparam int unsigned TOK_DEPTH = 4;
  localparam int unsigned TOK_CNT_W = $clog2(TOK_DEPTH + 1);

  // Realigned register beat on its way to the VRF.
  typedef struct packed {
    logic [SIW-1:0]                 slot;
    logic [BCNT_W-1:0]              j;      // register beat of the group
    logic                           wr;     // no read error so far: write it
    logic                           last;   // last register beat of the load
    logic                           fault;  // read error (valid with last)
    ogv_pkg::cause_e                cause;
    logic [ogv_pkg::ELEM_IDX_W-1:0] elem;
    logic                           xp;     // stream beat of a segmented or FOF load
    logic [ogv_pkg::ELEM_IDX_W-1:0] telem;  // lowest element of the first faulting bus beat
    logic [BW-1:0]                  data;
  } tok_t;

  typedef enum logic [1:0] {
    WS_IDLE,   // write the head beat directly, or start a merge
    WS_MRD,    // old-value read on the port
    WS_MDATA,  // old value arrives: merge
    WS_MWR     // merged beat written
  } wr_state_e;

  // ---------------------------------------------------------------------------
  // Landing buffer
  // ---------------------------------------------------------------------------
  logic           lb_re;
  logic [LAW-1:0] lb_raddr;
  logic [LBW-1:0] lb_rdata;
  logic [LBW-1:0] lb_word;

  ogv_ram_1wnr #(
      .WIDTH      (LBW),
      .DEPTH      (CFG.ldb_depth),
      .NREAD      (1),
      .FORCE_MACRO(CFG.force_macro != 0)
  ) u_lb (
      .clk    (clk),
      .we_i   (lb_we_i),
      .waddr_i(lb_waddr_i),
      .wdata_i(lb_wdata_i),
      .re_i   (lb_re),
      .raddr_i(lb_raddr),
      .rdata_o(lb_rdata)
  );

  // ---------------------------------------------------------------------------
  // Read stage: one step per bus beat, plus one when the base is unaligned
  // ---------------------------------------------------------------------------
  acc_desc_t                 rd_desc;
  logic      [    OFF_W-1:0] rd_off;
  logic      [   BCNT_W-1:0] rd_nsteps;
  logic      [   BCNT_W-1:0] rs_k_q;
  logic                      rd_need;
  logic                      rd_avail;
  logic                      rd_space;
  logic                      rd_step;
  logic                      rd_last;
  logic      [TOK_CNT_W-1:0] tok_cnt;
  logic                      d_valid_q;
  logic      [    OFF_W-1:0] rd_eoff;
  logic      [    OFF_W-1:0] rs_eoff_q;
  logic                      rd_fin;  // access fault: the step after the last requested one

  assign rd_desc = slot_desc_i[wrq_slot_i];
  // Strided: offset of element k in its bus beat (running sum of the stride).
  // Indexed: the offset recorded with the element's landing entry.
  assign rd_eoff = rd_desc.indexed ? lb_eoff_i :
                   (rs_k_q == '0) ? rd_desc.addr[OFF_W-1:0] : rs_eoff_q;
  assign rd_off = rd_desc.strided ? rd_eoff : rd_desc.addr[OFF_W-1:0];
  assign rd_nsteps = rd_desc.strided ? rd_desc.nbus : rd_desc.beats + BCNT_W'(rd_off != '0);
  // A load whose scan found a fault at step f had only steps below f
  // requested: step f reads nothing and ends the load with its fault. The
  // read stage cannot pass step f - 1 before the scan result is in, as step f
  // never lands.
  assign rd_fin = slot_flt_i[wrq_slot_i] && (rs_k_q == slot_fpos_i[wrq_slot_i]);
  assign rd_need = (rs_k_q < rd_desc.nbus) && !rd_fin;
  assign rd_avail = !rd_need || (slot_recv_i[wrq_slot_i] > rs_k_q);
  assign rd_space  = ((TOK_CNT_W + 1)'(tok_cnt) + (TOK_CNT_W + 1)'(d_valid_q)) <
                     (TOK_CNT_W + 1)'(TOK_DEPTH);
  assign rd_step = wrq_valid_i && rd_avail && rd_space && !flush_i;
  assign rd_last = rd_fin || (rs_k_q == rd_nsteps - 1'b1);

  assign lb_re = rd_step && rd_need;
  // The landing entries of the loads are consecutive in program order: the
  // read pointer of ogv_lsu_ld_ctl addresses the next one.
  assign lb_raddr = lb_raddr_i;
  assign lb_rd_o = lb_re;
  assign wrq_pop_o = rd_step && rd_last;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      rs_k_q <= '0;
    end else if (rd_step) begin
      rs_k_q <= rd_last ? '0 : rs_k_q + 1'b1;
    end
  end

  // field of element k (strided segmented loads)
  logic [      ogv_pkg::NF_W-1:0] rs_f;
  logic [      ogv_pkg::NF_W-1:0] rs_f_q;
  logic [ogv_pkg::AXI_ADDR_W-1:0] rs_step_full;
  logic [              OFF_W-1:0] rs_step;  // its offset bits (the element's place in its bus beat)

  assign rs_f         = (rs_k_q == '0) ? '0 : rs_f_q;
  assign rs_step_full = str_step(rd_desc, rs_f);
  assign rs_step      = rs_step_full[OFF_W-1:0];

  always_ff @(posedge clk) begin
    if (rd_step) begin
      rs_eoff_q <= rd_eoff + rs_step;
      rs_f_q    <= str_fnext(rd_desc, rs_f);
    end
  end

  // ---------------------------------------------------------------------------
  // Data stage: realign, track read errors, queue the register beat
  // ---------------------------------------------------------------------------
  logic            [                SIW-1:0] d_slot_q;
  logic            [             BCNT_W-1:0] d_k_q;
  logic            [              OFF_W-1:0] d_off_q;
  logic                                      d_rd_q;
  ogv_pkg::sew_e                             d_sew_q;
  logic            [             BCNT_W-1:0] d_beats_q;
  logic                                      d_str_q;  // strided: one element per step
  logic                                      d_fin_q;  // the faulted load's final step
  logic                                      d_xp_q;  // through the field distribution network
  ogv_pkg::cause_e                           d_fcause_q;
  logic            [ogv_pkg::ELEM_IDX_W-1:0] d_felem_q;
  logic                                      rd_err_first;  // the read error is the lowest fault
  logic            [             BCNT_W-1:0] d_nbus_q;
  logic            [                 BW-1:0] prev_q;  // previous bus beat of the load
  logic            [                 BW-1:0] asm_q;  // strided: register beat being packed
  logic            [                 BW-1:0] asm_d;
  logic            [                 BW-1:0] elem_raw;
  logic            [                 BW-1:0] elem_val;
  logic            [                 BW-1:0] elem_mask;
  logic            [              LEN_W-1:0] s_gbyte;  // strided: group byte of element k
  logic            [              OFF_W-1:0] s_pos;
  logic                                      s_full;
  logic                                      s_emit;
  logic                                      err_q;
  ogv_pkg::cause_e                           err_cause_q;
  logic            [ogv_pkg::ELEM_IDX_W-1:0] err_elem_q;
  logic            [                 BW-1:0] cur;
  logic            [                    1:0] cur_resp;
  logic                                      err_now;
  logic                                      err_base;
  logic                                      emit;
  logic            [             BCNT_W-1:0] d_j;
  logic            [                 BW-1:0] rot_data;
  logic            [              LEN_W-1:0] beat_gbyte;
  logic            [ogv_pkg::ELEM_IDX_W-1:0] elem_now;
  ogv_pkg::cause_e                           cause_now;
  tok_t                                      tok_in;
  logic                                      tok_push;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= rd_step;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_step) begin
      d_slot_q   <= wrq_slot_i;
      d_k_q      <= rs_k_q;
      d_off_q    <= rd_off;
      d_rd_q     <= rd_need;
      d_sew_q    <= rd_desc.sew;
      d_beats_q  <= rd_desc.beats;
      d_str_q    <= rd_desc.strided;
      d_nbus_q   <= rd_desc.nbus;
      d_fin_q    <= rd_fin;
      d_xp_q     <= rd_desc.xp;
      d_fcause_q <= slot_fcause_i[wrq_slot_i];
      d_felem_q  <= slot_felem_i[wrq_slot_i];
    end
  end

  // A carried first beat (ogv_lsu_ld_carry) comes in place of its landing
  // entry, which is reserved and never written.
  assign lb_word = lb_ovr_i ? lb_ovr_data_i : lb_rdata;
  assign cur = d_rd_q ? lb_word[BW-1:0] : '0;
  assign cur_resp = d_rd_q ? lb_word[BW+:2] : RESP_OKAY;
  assign err_now = cur_resp[1];
  assign err_base = (d_k_q == '0) ? 1'b0 : err_q;
  // Strided: element k goes to group byte k * esz; a register beat is
  // emitted when full or at the last element.
  assign s_gbyte = LEN_W'(d_k_q) << esz_log2(d_sew_q);
  assign s_pos = s_gbyte[OFF_W-1:0];
  assign s_full = (OFF_W + 1)'(s_pos) + ((OFF_W + 1)'(1) << esz_log2(d_sew_q)) == (OFF_W + 1)'(BB);
  assign s_emit = s_full || (d_k_q == d_nbus_q - 1'b1);
  assign emit = d_str_q ? s_emit : (d_off_q == '0) || (d_k_q != '0);
  assign d_j = d_str_q ? BCNT_W'(s_gbyte >> OFF_W) : (d_off_q == '0) ? d_k_q : d_k_q - 1'b1;

  // Lowest element with a byte in this bus beat (strided: the element).
  assign beat_gbyte = (d_k_q == '0) ? '0 : ((LEN_W'(d_k_q) << OFF_W) - LEN_W'(d_off_q));
  assign elem_now = d_str_q ? ogv_pkg::ELEM_IDX_W'(d_k_q) : elem_of(beat_gbyte, d_sew_q);
  assign cause_now  = (cur_resp == RESP_DECERR) ? ogv_pkg::CAUSE_LOAD_DECERR :
                                                  ogv_pkg::CAUSE_LOAD_SLVERR;

  ogv_lsu_rot #(
      .NBYTES(BB)
  ) u_rot (
      .lo_i  (prev_q),
      .hi_i  (cur),
      .sh_i  (d_off_q),
      .data_o(rot_data)
  );

  always_ff @(posedge clk) begin
    if (d_valid_q) prev_q <= cur;
  end

  // Strided element: bytes [off, off + esz) of its bus beat, placed at byte
  // s_pos of the register beat.
  ogv_lsu_rot #(
      .NBYTES(BB)
  ) u_erot (
      .lo_i  (cur),
      .hi_i  ('0),
      .sh_i  (d_off_q),
      .data_o(elem_raw)
  );

  assign elem_mask = ~(BW'('1) << (8 << esz_log2(d_sew_q)));
  assign elem_val  = elem_raw & elem_mask;
  assign asm_d     = (asm_q & ~(elem_mask << {s_pos, 3'b000})) | (elem_val << {s_pos, 3'b000});

  always_ff @(posedge clk) begin
    if (d_valid_q && d_str_q) asm_q <= asm_d;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      err_q <= 1'b0;
    end else if (d_valid_q) begin
      err_q <= err_base || err_now;
    end
  end

  always_ff @(posedge clk) begin
    if (d_valid_q && err_now && !err_base) begin
      err_cause_q <= cause_now;
      err_elem_q  <= elem_now;
    end
  end

  // At the final step of a faulted load, a read error wins only at a lower
  // element: at the same element the access fault comes first.
  assign rd_err_first = err_base && (err_elem_q < d_felem_q);

  always_comb begin
    tok_in       = '0;
    tok_in.slot  = d_slot_q;
    tok_in.j     = d_j;
    tok_in.fault = err_base || err_now;
    tok_in.wr    = !(err_base || err_now);
    tok_in.last  = (d_j == d_beats_q - 1'b1);
    tok_in.cause = err_base ? err_cause_q : cause_now;
    tok_in.elem  = err_base ? err_elem_q : elem_now;
    tok_in.data  = d_str_q ? asm_d : (d_off_q == '0) ? cur : rot_data;
    tok_in.xp    = d_xp_q;
    tok_in.telem = tok_in.elem;
    if (d_fin_q) begin
      tok_in.fault = 1'b1;
      tok_in.wr    = 1'b0;
      tok_in.last  = 1'b1;
      tok_in.cause = rd_err_first ? err_cause_q : d_fcause_q;
      tok_in.elem  = rd_err_first ? err_elem_q : d_felem_q;
      // a fault-only-first load trims at the first bus beat not read: the
      // one of a read error, else the scan's faulting beat (this step)
      tok_in.telem = err_base ? err_elem_q : elem_now;
    end
  end

  assign tok_push = d_valid_q && (emit || d_fin_q) && !flush_i;

  logic tok_full;
  logic tok_empty;
  logic tok_pop;
  tok_t tok;

  ogv_fifo #(
      .WIDTH($bits(tok_t)),
      .DEPTH(TOK_DEPTH)
  ) u_tok (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (tok_push),
      .wdata_i(tok_in),
      .full_o (tok_full),
      .pop_i  (tok_pop),
      .rdata_o(tok),
      .empty_o(tok_empty),
      .count_o(tok_cnt)
  );

  // ---------------------------------------------------------------------------
  // Field distribution of segmented and fault-only-first loads: their stream
  // beats leave the queue into ogv_lsu_ld_seg, which emits their span beats;
  // while it holds a load, the write stage takes beats only from it.
  // ---------------------------------------------------------------------------
  logic                                      xp_busy;
  logic                                      xp_pop;  // the network takes the queue head
  logic                                      xo_valid;
  logic            [                SIW-1:0] xo_slot;
  logic            [             BCNT_W-1:0] xo_j;
  logic            [              LEN_W-1:0] xo_jb;
  logic            [              LEN_W-1:0] xo_len;
  logic                                      xo_wr;
  logic                                      xo_last;
  logic                                      xo_fault;
  ogv_pkg::cause_e                           xo_cause;
  logic            [ogv_pkg::ELEM_IDX_W-1:0] xo_elem;
  logic            [      ogv_pkg::VL_W-1:0] xo_res;
  logic            [                 BW-1:0] xo_data;
  logic                                      xo_pop;

  ogv_lsu_ld_seg #(
      .CFG(CFG)
  ) u_seg (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (!tok_empty && tok.xp),
      .in_slot_i  (tok.slot),
      .in_j_i     (tok.j),
      .in_last_i  (tok.last),
      .in_fault_i (tok.fault),
      .in_cause_i (tok.cause),
      .in_elem_i  (tok.elem),
      .in_telem_i (tok.telem),
      .in_data_i  (tok.data),
      .in_desc_i  (slot_desc_i[tok.slot]),
      .in_pop_o   (xp_pop),
      .busy_o     (xp_busy),
      .out_valid_o(xo_valid),
      .out_slot_o (xo_slot),
      .out_j_o    (xo_j),
      .out_jb_o   (xo_jb),
      .out_len_o  (xo_len),
      .out_wr_o   (xo_wr),
      .out_last_o (xo_last),
      .out_fault_o(xo_fault),
      .out_cause_o(xo_cause),
      .out_elem_o (xo_elem),
      .out_res_o  (xo_res),
      .out_data_o (xo_data),
      .out_pop_i  (xo_pop)
  );

  // The beat at the write stage: the network's output while it holds a load,
  // else the queue head of a load that does not pass the network.
  logic                                      wt_valid;
  logic            [                SIW-1:0] wt_slot;
  logic            [             BCNT_W-1:0] wt_j;
  logic            [              LEN_W-1:0] wt_jb;
  logic            [              LEN_W-1:0] wt_len;
  logic                                      wt_wr;
  logic                                      wt_last;
  logic                                      wt_fault;
  ogv_pkg::cause_e                           wt_cause;
  logic            [ogv_pkg::ELEM_IDX_W-1:0] wt_elem;
  logic            [      ogv_pkg::VL_W-1:0] wt_res;
  logic            [                 BW-1:0] wt_data;

  always_comb begin
    if (xp_busy) begin
      wt_valid = xo_valid;
      wt_slot  = xo_slot;
      wt_j     = xo_j;
      wt_jb    = xo_jb;
      wt_len   = xo_len;
      wt_wr    = xo_wr;
      wt_last  = xo_last;
      wt_fault = xo_fault;
      wt_cause = xo_cause;
      wt_elem  = xo_elem;
      wt_res   = xo_res;
      wt_data  = xo_data;
    end else begin
      wt_valid = !tok_empty && !tok.xp;
      wt_slot  = tok.slot;
      wt_j     = tok.j;
      wt_jb    = LEN_W'(tok.j) << OFF_W;
      wt_len   = slot_desc_i[tok.slot].len;
      wt_wr    = tok.wr;
      wt_last  = tok.last;
      wt_fault = tok.fault;
      wt_cause = tok.cause;
      wt_elem  = tok.elem;
      wt_res   = '0;
      wt_data  = tok.data;
    end
  end

  // ---------------------------------------------------------------------------
  // VRF write stage: check of the head beat, old-value merge, write register
  // ---------------------------------------------------------------------------
  acc_desc_t wd;
  ogv_pkg::slot_t w_slot;
  ogv_pkg::gen_t w_par;  // generation before this load
  logic sb_ok;
  logic [LEN_W-1:0] w_jb;  // group byte of the beat's first byte
  logic [NL-1:0] lane_we;
  logic [NL-1:0] lane_part;
  logic [BB-1:0] byte_en;
  logic need_merge;
  wr_state_e ws_q;
  wr_state_e ws_d;
  logic [BW-1:0] merged_q;
  logic merge_ue_q;  // the merged old value was uncorrectable
  // write register: the beat on the VRF write port (or a dropped beat, which
  // passes it so that completions keep the order of the writes)
  logic wv_q;  // holds a beat
  logic wreq_q;  // ... that is written: ld_wr.req
  ogv_pkg::slot_t wslot_q;
  logic wpar_q;
  ogv_pkg::gen_t wgen_q;  // generation before the load
  ogv_pkg::tag_t wtag_q;
  logic [BW-1:0] wdata_q;
  logic [NL-1:0] wlane_q;
  logic [SIW-1:0] wls_q;  // load slot
  logic wlast_q;
  logic wfault_q;
  ogv_pkg::cause_e wcause_q;
  logic [ogv_pkg::ELEM_IDX_W-1:0] welem_q;
  logic wmue_q;
  logic [ogv_pkg::VL_W-1:0] wres_q;  // VL after a fault-only-first load
  logic mue_acc_q;  // an earlier merge of the load was uncorrectable
  logic w_fin;  // the register's beat is done
  logic w_free;  // the register can take a beat
  logic w_load;

  assign wd = slot_desc_i[wt_slot];
  assign w_slot = ogv_pkg::slot_t'(wd.vd) * ogv_pkg::slot_t'(BPR) + ogv_pkg::slot_t'(wt_j);
  assign w_par = wd.par[wt_j[GBEAT_W-1:0]];
  assign w_jb = wt_jb;

  // WAW and WAR: the old generation is written and has no pending reader,
  // or the scoreboard reports that this load has passed those checks (younger
  // writers of the slot may have issued since, and the old generation's
  // number may have been reused).
  //
  // The check is made on the beat entering the write register, a cycle or
  // more before its write, and still holds at the write: while this load's
  // write of the beat is pending the check is monotonic (issue chapter,
  // Hazard rules and Generation reuse). The load issued after every reader
  // of the old generation p (in-order issue; later readers of the slot read
  // p + 1), so rd_idle[p] stays set once set; written[p] and rd_idle[p] fall
  // only when p's number is reused, and that issue waits for the load's
  // pending bit, which clears (wr_ok[p + 1]) once p is written and idle;
  // wr_ok[p + 1] falls only when a new writer takes p + 1's number, and that
  // issue waits for this write. The bound checker asserts the check in every
  // cycle of the request.
  assign sb_ok = (sb_written_i[w_slot][w_par] && sb_rd_idle_i[w_slot][w_par]) ||
      sb_wr_ok_i[w_slot][w_par+1'b1];

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      logic [LEN_W:0] lo;
      lo           = (LEN_W + 1)'(w_jb) + (LEN_W + 1)'(8 * l);
      lane_we[l]   = lo < (LEN_W + 1)'(wt_len);
      lane_part[l] = lane_we[l] && (lo + (LEN_W + 1)'(8) > (LEN_W + 1)'(wt_len));
    end
    for (int b = 0; b < BB; b++) begin
      byte_en[b] = ((LEN_W + 1)'(w_jb) + (LEN_W + 1)'(b)) < (LEN_W + 1)'(wt_len);
    end
  end

  assign need_merge = |lane_part;

  // The register's beat is done when granted (or at once when it is not
  // written); the register then takes the next beat in the same cycle, so
  // the load path writes one beat per cycle while the port grants. Nothing
  // is taken in a flush cycle (the network grants nothing then either).
  assign w_fin = wv_q && (!wreq_q || wr_gnt_i) && !flush_i;
  assign w_free = (!wv_q || w_fin) && !flush_i;
  // The head beat enters when checked and whole (or when it is dropped
  // after a read error or an access fault); a partial beat enters after its
  // merge (WS_MWR).
  assign w_load = w_free && ((ws_q == WS_MWR) ||
                  (ws_q == WS_IDLE && wt_valid && (!wt_wr || (sb_ok && !need_merge))));

  // Merge of a partial beat: decided on the checked head beat, the old value
  // read on ld_rd, merged, then the merged beat waits for the register.
  always_comb begin
    ws_d = ws_q;
    case (ws_q)
      WS_IDLE:  if (wt_valid && wt_wr && sb_ok && need_merge) ws_d = WS_MRD;
      WS_MRD:   if (rd_gnt_i) ws_d = WS_MDATA;
      WS_MDATA: ws_d = WS_MWR;
      WS_MWR:   if (w_free) ws_d = WS_IDLE;
      default:  ws_d = WS_IDLE;
    endcase
    if (flush_i) ws_d = WS_IDLE;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) ws_q <= WS_IDLE;
    else ws_q <= ws_d;
  end

  // Old value of the bytes past VL, new bytes below it. Only the lane word
  // that holds the last byte of the access (of each field group, for a
  // segmented load) is partial, so a load merges at most once per group: an
  // uncorrectable old value there completes the load as a machine check (its
  // destination is then unspecified) instead of hiding the error under new
  // check bits.
  always_ff @(posedge clk) begin
    if (ws_q == WS_MDATA) begin
      for (int b = 0; b < BB; b++) begin
        merged_q[8*b+:8] <= byte_en[b] ? wt_data[8*b+:8] : rd_rdata_i[8*b+:8];
      end
      merge_ue_q <= (rd_ue_i & lane_part) != '0;
    end
  end

  // Write register. ld_wr leaves the unit from these flops; the request is
  // not gated by the flush: the flush empties the register at its edge, and
  // the network grants nothing in the flush cycle.
  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      wv_q   <= 1'b0;
      wreq_q <= 1'b0;
    end else if (w_free) begin
      wv_q   <= w_load;
      wreq_q <= w_load && wt_wr;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      wslot_q  <= w_slot;
      wpar_q   <= !w_par[0];
      wgen_q   <= w_par;
      wtag_q   <= wd.tag;
      wdata_q  <= (ws_q == WS_MWR) ? merged_q : wt_data;
      wlane_q  <= lane_we;
      wls_q    <= wt_slot;
      wlast_q  <= wt_last;
      wfault_q <= wt_fault;
      wcause_q <= wt_cause;
      welem_q  <= wt_elem;
      wres_q   <= wt_res;
      wmue_q   <= (ws_q == WS_MWR) && merge_ue_q;
    end
  end

  // The old-value read is offered for the next cycle whenever the stage will
  // wait in WS_MRD: from the merge decision on (so the request is on the port
  // in the first WS_MRD cycle, from the port register) until the grant. The
  // head beat, and so the slot, stays until the merged beat enters the
  // write register.
  assign rd_nreq_o        = (ws_d == WS_MRD);
  assign rd_nslot_o       = w_slot;
  assign rd_ntag_o        = wd.tag;
  assign tok_pop          = xp_pop || (w_load && !xp_busy);
  assign xo_pop           = w_load && xp_busy;
  assign wr_req_o         = wreq_q;
  assign wr_slot_o        = wslot_q;
  assign wr_par_o         = wpar_q;
  assign wr_tag_o         = wtag_q;
  assign wr_wdata_o       = wdata_q;
  assign wr_lane_we_o     = wlane_q;

  assign slot_done_o      = w_fin && wlast_q;
  assign slot_done_slot_o = wls_q;

  // ---------------------------------------------------------------------------
  // Completion report (registered); the write stage has priority
  // ---------------------------------------------------------------------------
  logic          wr_cpl_v;
  ogv_pkg::cpl_t wr_cpl;
  logic          cpl_valid_q;
  ogv_pkg::cpl_t cpl_q;

  // The load completes with the write (or drop) of its last beat.
  assign wr_cpl_v = w_fin && wlast_q && !slot_cpl_done_i[wls_q];

  // Merges of the earlier field groups of a segmented load.
  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) mue_acc_q <= 1'b0;
    else if (w_fin) mue_acc_q <= !wlast_q && (mue_acc_q || wmue_q);
  end

  always_comb begin
    wr_cpl        = '0;
    wr_cpl.tag    = wtag_q;
    wr_cpl.result = ogv_pkg::LANE_W'(wres_q);
    if (slot_ixue_i[wls_q]) begin
      // an index beat was uncorrectable: its element addresses are unknown
      wr_cpl.mcheck = 1'b1;
      wr_cpl.cause  = ogv_pkg::CAUSE_ECC_UE;
    end else if (wfault_q) begin
      wr_cpl.trap  = 1'b1;
      wr_cpl.cause = wcause_q;
      wr_cpl.elem  = welem_q;
    end else if (wmue_q || mue_acc_q) begin
      wr_cpl.mcheck = 1'b1;
      wr_cpl.cause  = ogv_pkg::CAUSE_ECC_UE;
      wr_cpl.result = '0;
    end
  end

  assign aux_ack_o = aux_valid_i && !wr_cpl_v && !flush_i;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= !flush_i && (wr_cpl_v || aux_valid_i);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_cpl_v || aux_valid_i) cpl_q <= wr_cpl_v ? wr_cpl : aux_cpl_i;
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o       = cpl_q;

  logic unused_tok_full;
  assign unused_tok_full = ^{tok_full, wt_j, rs_step_full};

endmodule
