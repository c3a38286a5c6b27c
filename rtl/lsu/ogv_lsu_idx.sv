// ogv_lsu_idx: index reader of the load-store unit (indexed loads).
// Function : takes indexed accesses in program order, reads the index group
//            VS2 beat by beat through a shared VRF read port when the beat's
//            generation is written (chaining), reports each granted read (its
//            take) to the user, which registers the scoreboard event, keeps up
//            to IXB_DEPTH index beats and emits the element addresses
//            base + VS2[i] in element order. An uncorrectable error in an
//            index beat is flagged per entry; the flag is cleared when the
//            entry is allocated to any access (clr_i) and at a flush.
// Latency  : the read is offered (rd_nreq_o) in the cycle the beat is seen
//            written with buffer room, for the port register of the next
//            cycle; beat one cycle after the grant; first element address one
//            cycle later (registered); one element address per cycle.
// Handshake: in_push_i with the entry index (descriptor read back through
//            cur_desc_i); rd_nreq_o/rd_nslot_o offered every cycle from the
//            state after this cycle's grant, rd_gnt_i the grant of the loaded
//            request (ogv_lsu_rd_share); take_o valid-only; ea_valid_o/ea_pop_i.
module ogv_lsu_idx #(
    parameter  ogv_pkg::cfg_t CFG  = ogv_pkg::CFG_EDGE,
    parameter  int unsigned   NENT = 8,
    localparam int unsigned   IW   = (NENT > 1) ? $clog2(NENT) : 1,
    localparam int unsigned   NS   = ogv_pkg::nslot(CFG),
    localparam int unsigned   BW   = ogv_pkg::beat_w(CFG),
    localparam int unsigned   NL   = CFG.nlanes
) (
    // clock and reset
    input  logic                                                                clk,
    input  logic                                                                rst_ni,
    input  logic                                                                flush_i,
    // indexed accesses in program order
    input  logic                                                                in_push_i,
    input  logic                   [                 IW-1:0]                    in_idx_i,
    // entry allocated to an access of any kind (indexed or not)
    input  logic                                                                clr_i,
    input  logic                   [                 IW-1:0]                    clr_idx_i,
    output logic                   [                 IW-1:0]                    cur_idx_o,
    input  ogv_lsu_pkg::acc_desc_t                                              cur_desc_i,
    // scoreboard: generation written; the granted read (registered by the
    // user into its read event)
    input  logic                   [                 NS-1:0][ogv_pkg::NGEN-1:0] sb_written_i,
    output logic                                                                take_o,
    output ogv_pkg::slot_t                                                      take_slot_o,
    output ogv_pkg::gen_t                                                       take_par_o,
    // shared VRF read port (through ogv_lsu_rd_share)
    output logic                                                                rd_nreq_o,
    output ogv_pkg::slot_t                                                      rd_nslot_o,
    output ogv_pkg::tag_t                                                       rd_ntag_o,
    input  logic                                                                rd_gnt_i,
    input  logic                   [                 BW-1:0]                    rd_rdata_i,
    input  logic                   [                 NL-1:0]                    rd_ue_i,
    // element addresses
    output logic                                                                ea_valid_o,
    output logic                   [ogv_pkg::AXI_ADDR_W-1:0]                    ea_o,
    input  logic                                                                ea_pop_i,
    // uncorrectable index beat seen, per entry (cleared at clr_i and flush_i)
    output logic                   [               NENT-1:0]                    ue_o
);

  import ogv_lsu_pkg::*;

  localparam int unsigned BB = BW / 8;
  localparam int unsigned OFF_W = $clog2(BB);
  localparam int unsigned BPR = ogv_pkg::bpr(CFG);
  localparam int unsigned IXB_DEPTH = 3;
  localparam int unsigned IXB_CNT_W = $clog2(IXB_DEPTH + 1);

  if (BB != ogv_pkg::axi_strb_w(CFG) || NENT < 1) begin : g_chk
    $fatal(1, "ogv_lsu_idx: register beat must equal the bus beat");
  end

  // ---------------------------------------------------------------------------
  // Access queue (entry indices); the head is the access being read
  // ---------------------------------------------------------------------------
  logic                           q_empty;
  logic                           q_pop;
  logic                           unused_q_full;
  logic      [$clog2(NENT+1)-1:0] unused_q_cnt;
  acc_desc_t                      cd;

  ogv_fifo #(
      .WIDTH(IW),
      .DEPTH(NENT)
  ) u_q (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (in_push_i),
      .wdata_i(in_idx_i),
      .full_o (unused_q_full),
      .pop_i  (q_pop),
      .rdata_o(cur_idx_o),
      .empty_o(q_empty),
      .count_o(unused_q_cnt)
  );

  assign cd = cur_desc_i;

  // ---------------------------------------------------------------------------
  // Beat reads: in order, each when its generation is written and the
  // buffer has room for it (beats already buffered plus the one arriving).
  // The request for the port register of the next cycle is decided here from
  // the reader's state after this cycle's grant: the beat after a granted
  // one, else the same beat. A written flag seen now still holds in the next
  // cycle (its generation's number is reused only after this read's event),
  // and the room only grows while no read is granted.
  // ---------------------------------------------------------------------------
  logic           [   BCNT_W-1:0] rj_q;  // next index beat to read
  logic           [   BCNT_W-1:0] rj_nb;
  logic                           pend_q;  // read granted last cycle
  logic           [IXB_CNT_W-1:0] b_cnt;
  logic           [  IXB_CNT_W:0] b_cnt_n;  // beats buffered in the next cycle
  ogv_pkg::slot_t                 r_slot;
  ogv_pkg::gen_t                  r_par;
  ogv_pkg::slot_t                 nb_slot;
  ogv_pkg::gen_t                  nb_par;
  logic                           cur_ok;
  logic                           nb_ok;
  logic                           room_n;
  logic                           take;
  logic                           b_pop;

  assign take        = rd_gnt_i;
  assign rj_nb       = rj_q + 1'b1;
  assign r_slot      = ogv_pkg::slot_t'(cd.vs2) * ogv_pkg::slot_t'(BPR) + ogv_pkg::slot_t'(rj_q);
  assign r_par       = cd.par_vs2[rj_q[GBEAT_W-1:0]];
  assign nb_slot     = r_slot + 1'b1;
  assign nb_par      = cd.par_vs2[rj_nb[GBEAT_W-1:0]];
  assign b_cnt_n     = (IXB_CNT_W + 1)'(b_cnt) + (IXB_CNT_W + 1)'(pend_q) - (IXB_CNT_W + 1)'(b_pop);
  assign room_n      = (b_cnt_n + (IXB_CNT_W + 1)'(take)) < (IXB_CNT_W + 1)'(IXB_DEPTH);
  assign cur_ok      = (rj_q < cd.beats) && sb_written_i[r_slot][r_par];
  assign nb_ok       = (rj_nb < cd.beats) && sb_written_i[nb_slot][nb_par];
  // The head access leaves (q_pop) only after its last beat was read, so a
  // pop and a grant never meet; after a pop the next head's request is
  // decided in the next cycle.
  assign rd_nreq_o   = !q_empty && !q_pop && room_n && (take ? nb_ok : cur_ok) && !flush_i;
  assign rd_nslot_o  = take ? nb_slot : r_slot;
  assign rd_ntag_o   = cd.tag;
  assign take_o      = take;
  assign take_slot_o = r_slot;
  assign take_par_o  = r_par;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      pend_q <= 1'b0;
    end else begin
      pend_q <= take;
    end
  end

  // ---------------------------------------------------------------------------
  // Index-beat buffer
  // ---------------------------------------------------------------------------
  logic          b_empty;
  logic          unused_b_full;
  logic [BW-1:0] b_head;

  ogv_fifo #(
      .WIDTH(BW),
      .DEPTH(IXB_DEPTH)
  ) u_beats (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (pend_q),
      .wdata_i(rd_rdata_i),
      .full_o (unused_b_full),
      .pop_i  (b_pop),
      .rdata_o(b_head),
      .empty_o(b_empty),
      .count_o(b_cnt)
  );

  // ---------------------------------------------------------------------------
  // Element addresses: element ei_q from the head beat
  // ---------------------------------------------------------------------------
  logic [             BCNT_W-1:0] ei_q;  // next element of the access
  logic [              OFF_W-1:0] e_pos;
  logic [                   63:0] e_raw;
  logic [                   63:0] e_val;
  logic                           e_last;  // last element of the access
  logic                           e_beat_end;  // last element in the beat
  logic                           e_go;
  logic                           ea_v_q;
  logic [ogv_pkg::AXI_ADDR_W-1:0] ea_q;

  // byte pos of a beat moved to byte 0
  function automatic logic [BW-1:0] rd_shift(logic [BW-1:0] d, logic [OFF_W-1:0] pos);
    return d >> {pos, 3'b000};
  endfunction

  // byte position of element ei_q in its beat (ei_q x SEW/8 modulo the beat)
  assign e_pos = OFF_W'(LEN_W'(ei_q) << esz_log2(cd.sew));
  assign e_raw = 64'(rd_shift(b_head, e_pos));
  assign e_last = (ei_q == cd.nbus - 1'b1);
  assign e_beat_end = ((OFF_W + 1)'(e_pos) + ((OFF_W + 1)'(1) << esz_log2(
      cd.sew
  ))) == (OFF_W + 1)'(BB);
  assign e_go = !q_empty && !b_empty && (!ea_v_q || ea_pop_i) && !flush_i;
  assign b_pop = e_go && (e_beat_end || e_last);
  assign q_pop = e_go && e_last;

  // unsigned offset of width SEW; an FP64 index is taken modulo 2^32
  always_comb begin
    case (cd.sew)
      ogv_pkg::SEW_16: e_val = 64'(e_raw[15:0]);
      ogv_pkg::SEW_32: e_val = 64'(e_raw[31:0]);
      ogv_pkg::SEW_64: e_val = 64'(e_raw[63:0]);
      default:         e_val = 64'(e_raw[7:0]);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      rj_q   <= '0;
      ei_q   <= '0;
      ea_v_q <= 1'b0;
    end else begin
      if (q_pop) rj_q <= '0;
      else if (take) rj_q <= rj_nb;
      if (e_go) ei_q <= e_last ? '0 : ei_q + 1'b1;
      if (e_go) ea_v_q <= 1'b1;
      else if (ea_pop_i) ea_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (e_go) ea_q <= cd.addr + e_val[ogv_pkg::AXI_ADDR_W-1:0];
  end

  assign ea_valid_o = ea_v_q;
  assign ea_o       = ea_q;

  // ---------------------------------------------------------------------------
  // Uncorrectable index beats (the beat belongs to the head access: the head
  // leaves only after its last element, which follows its last beat). The
  // flag belongs to the access that holds the entry: it is cleared when the
  // entry is allocated, to an indexed access or not, so a later access of the
  // entry never sees it, and at a flush, which removes every access whose
  // index beats are still read (an access that survives a flush has completed
  // without the flag). The head is an allocated entry, so a set never meets
  // the clear of its own entry.
  // ---------------------------------------------------------------------------
  logic [NENT-1:0] ue_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      ue_q <= '0;
    end else begin
      for (int e = 0; e < NENT; e++) begin
        if (flush_i || (clr_i && clr_idx_i == IW'(e))) ue_q[e] <= 1'b0;
        else if (pend_q && rd_ue_i != '0 && cur_idx_o == IW'(e)) ue_q[e] <= 1'b1;
      end
    end
  end

  assign ue_o = ue_q;

  // descriptor fields of other uses (destination, length, stride)
  logic unused_e;
  assign unused_e = ^{e_val[63:ogv_pkg::AXI_ADDR_W], cd};

endmodule
