// ogv_lsu_ld_ar: read-burst generator of the load-store unit.
// Function : address generation and burst split of the load at the head of
//            the AR order queue (INCR, full bus width, at most 8 beats, never
//            crossing 4 KB; one single-beat burst per strided element; one
//            element-sized burst per indexed element address), the carried
//            first beat of a unit-stride load (ogv_lsu_ld_carry: a landing
//            entry reserved without a burst), the scan check point (a burst
//            only of steps found permitted), read-burst credits (taken at AR
//            load, returned at RLAST), landing-buffer space reserved per burst
//            before AR (one circular buffer, reserved and read in program
//            order) and the element offset kept per landing entry.
// Latency  : one burst or carried beat per cycle while allowed.
// Handshake: AR valid held with a stable payload until ready; arq_pop_o pops
//            the AR order queue after the last burst of a load or when its
//            scan fault stops it; lb_rd_i frees one landing entry.
module ogv_lsu_ld_ar #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NLS = ogv_lsu_pkg::nld_slots(CFG),
    localparam int unsigned   SIW = (NLS > 1) ? $clog2(NLS) : 1,
    localparam int unsigned   LAW = $clog2(CFG.ldb_depth),
    localparam int unsigned   OFW = $clog2(ogv_pkg::axi_strb_w(CFG)),
    localparam int unsigned   BAW = ogv_pkg::AXI_ADDR_W - OFW
) (
    // clock and reset
    input logic clk,
    input logic rst_ni,
    input logic flush_i,
    // head of the AR order queue and its slot's state
    input logic arq_empty_i,
    input logic [SIW-1:0] arq_slot_i,
    input ogv_lsu_pkg::acc_desc_t desc_i,
    input logic dep_clear_i,  // no older overlapping store left
    input logic [ogv_pkg::AXI_ADDR_W-1:0] eaq_head_i,  // indexed element address
    output logic eaq_pop_o,
    input logic [ogv_lsu_pkg::BCNT_W-1:0] sc_ok_i,  // steps found permitted
    input logic sc_flt_i,
    output logic arq_pop_o,
    // carried first beat (ogv_lsu_ld_carry): lookup at the first step, claim
    input logic carry_hit_i,
    output logic [BAW-1:0] carry_ba_o,  // bus-beat address of the next step
    output logic ar_carry_o,  // the first beat is carried, no burst
    // burst loaded into the AR register, last burst of a unit-stride load
    output logic ar_load_o,
    output logic ar_first_o,  // the load's first burst or carried beat
    output logic ar_src_o,  // ar_load_o of the load's last burst, unit stride
    // AXI read address channel
    output logic arvalid_o,
    input logic arready_i,
    output logic [ogv_pkg::AXI_ID_W-1:0] arid_o,
    output logic [ogv_pkg::AXI_ADDR_W-1:0] araddr_o,
    output logic [7:0] arlen_o,
    output logic [2:0] arsize_o,
    // read-burst credit return (RLAST)
    input logic r_last_beat_i,
    // landing buffer: reservation and read pointers, entry read by the read stage
    output logic [LAW:0] lres_o,
    output logic [LAW:0] lrd_o,
    input logic lb_rd_i,
    output logic [LAW-1:0] lb_raddr_o,
    output logic [OFW-1:0] lb_eoff_o  // element offset, indexed
);

  import ogv_lsu_pkg::*;

  localparam int unsigned BA_W = BAW;
  // bus beats per 4 KB page
  localparam int unsigned PG_W = 12 - OFW;
  localparam logic [LAW:0] LB_CNT = (LAW + 1)'(CFG.ldb_depth);
  localparam logic [2:0] AXSIZE = 3'(OFW);

  logic                             ar_first_q;  // next burst is the first of the arq head
  logic [  ogv_pkg::AXI_ADDR_W-1:0] ar_ea_q;  // next address of the arq head
  logic [               BCNT_W-1:0] ar_rem_q;  // bus beats still to request
  logic [                 BA_W-1:0] cur_nba;
  logic [  ogv_pkg::AXI_ADDR_W-1:0] cur_ea;
  logic                             ar_strided;
  logic [        ogv_pkg::NF_W-1:0] cur_f;
  logic [        ogv_pkg::NF_W-1:0] ar_f_q;
  logic                             ar_indexed;
  logic [                      2:0] arsize_q;
  logic [               BCNT_W-1:0] cur_rem;
  logic [                   PG_W:0] pg_room;
  logic [               BCNT_W-1:0] blen_full;
  logic [               BCNT_W-1:0] blen;
  logic [               BCNT_W-1:0] ar_pos_q;  // steps requested of the arq head
  logic [               BCNT_W-1:0] cur_pos;
  logic [               BCNT_W-1:0] sc_room;
  logic                             perm_ok;
  logic                             ar_stop;
  logic                             cred_avail;
  logic                             cred_ok;
  logic                             cred_take;
  logic                             cred_give;
  logic                             ar_slot_ok;
  logic [                    LAW:0] lres_q;  // landing entries reserved
  logic [                    LAW:0] lrd_q;  // landing entries read by the read stage
  logic [                    LAW:0] lb_room;
  logic                             ar_load;
  logic                             ar_carry;
  logic                             ar_step;
  logic [               BCNT_W-1:0] step_len;
  logic                             arvalid_q;
  logic [    ogv_pkg::AXI_ID_W-1:0] arid_q;
  logic [  ogv_pkg::AXI_ADDR_W-1:0] araddr_q;
  logic [                      7:0] arlen_q;
  logic [$clog2(CFG.nrd_out+1)-1:0] unused_rd_cred_cnt;

  // Unit stride: the next burst starts at the next bus beat. Strided: one
  // single-beat burst per element, at the element's bus beat. Indexed: one
  // single-beat burst of the element's size at each checked element address
  // (the scan pushed one per permitted element, ahead of sc_ok).
  assign ar_indexed = desc_i.indexed;
  assign cur_ea     = ar_indexed ? eaq_head_i : ar_first_q ? desc_i.addr : ar_ea_q;
  // field of the element (strided segmented accesses)
  assign cur_f      = ar_first_q ? '0 : ar_f_q;
  assign cur_nba    = cur_ea[ogv_pkg::AXI_ADDR_W-1:OFW];
  assign ar_strided = desc_i.strided;
  assign cur_rem    = ar_first_q ? desc_i.nbus : ar_rem_q;
  // A unit-stride burst runs from the next bus beat for up to 8 beats, to
  // the end of the access or to the 4 KB boundary, whichever is first.
  assign pg_room    = (PG_W + 1)'(1 << PG_W) - (PG_W + 1)'(cur_nba[PG_W-1:0]);
  always_comb begin
    blen_full = cur_rem;
    if (blen_full > BCNT_W'(ogv_pkg::AXI_MAX_BURST)) blen_full = BCNT_W'(ogv_pkg::AXI_MAX_BURST);
    if (BCNT_W'(pg_room) < blen_full) blen_full = BCNT_W'(pg_room);
    if (ar_strided) blen_full = BCNT_W'(1);
  end

  // Access-fault check point: a burst is requested only when the scan found
  // every step of it permitted. When the scan found a fault, the bursts stop
  // before the faulting step (the last one is shortened) and the load leaves
  // the AR stage; no byte of the faulting step is ever read.
  assign cur_pos = ar_first_q ? '0 : ar_pos_q;
  assign sc_room = sc_ok_i - cur_pos;
  assign perm_ok = (sc_room >= blen_full) || (sc_flt_i && sc_room != '0);
  assign blen = (sc_room < blen_full) ? sc_room : blen_full;
  assign ar_stop = !arq_empty_i && sc_flt_i && (sc_room == '0) && !flush_i;

  // Landing space: bursts reserve consecutive entries of the shared buffer
  // in AR order, which is program order; the read stage frees them in the
  // same order, so one reservation and one read pointer describe it.
  assign lb_room = LB_CNT - (lres_q - lrd_q);
  assign ar_slot_ok = !arq_empty_i && dep_clear_i && ((LAW + 1)'(blen) <= lb_room);

  // Carried first beat: the first step of a unit-stride load whose first bus
  // beat ogv_lsu_ld_carry holds reserves that beat's landing entry and sends
  // no burst; the read stage gets the beat in place of that entry. The scan
  // must have found it permitted; the bursts then start at the next bus beat.
  assign carry_ba_o = cur_nba;
  assign ar_carry = !arq_empty_i && ar_first_q && !ar_strided && carry_hit_i && dep_clear_i &&
                    (sc_room != '0) && (lb_room != '0) && !flush_i;
  assign ar_load = ar_slot_ok && perm_ok && cred_ok && (!arvalid_q || arready_i) && !flush_i &&
                   !ar_carry;
  assign ar_step = ar_load || ar_carry;
  assign step_len = ar_carry ? BCNT_W'(1) : blen;
  assign arq_pop_o = (ar_step && (cur_rem == step_len)) || ar_stop;
  assign ar_src_o = ar_load && !ar_strided && (cur_rem == blen);
  assign eaq_pop_o = ar_load && ar_indexed;

  // Read credits: a credit returned by an RLAST can be taken by a burst
  // loaded in the same cycle, so a burst waiting on the credits loses no
  // cycle. That pair leaves the counter unchanged and is not passed to it
  // (the counter takes only while it holds a credit).
  assign cred_ok = cred_avail || r_last_beat_i;
  assign cred_take = ar_load && cred_avail;
  assign cred_give = r_last_beat_i && !(ar_load && !cred_avail);

  ogv_credit #(
      .MAX (CFG.nrd_out),
      .INIT(CFG.nrd_out)
  ) u_rd_cred (
      .clk    (clk),
      .rst_ni (rst_ni),
      .take_i (cred_take),
      .give_i (cred_give),
      .avail_o(cred_avail),
      .count_o(unused_rd_cred_cnt)
  );

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      ar_first_q <= 1'b1;
      ar_rem_q   <= '0;
      ar_ea_q    <= '0;
    end else if (flush_i || ar_stop) begin
      ar_first_q <= 1'b1;
    end else if (ar_step) begin
      ar_first_q <= arq_pop_o;
      ar_ea_q <= ar_strided ? cur_ea + str_step(
          desc_i, cur_f
      ) : {cur_nba + BA_W'(step_len), OFW'(0)};
      ar_f_q <= str_fnext(desc_i, cur_f);
      ar_rem_q <= cur_rem - step_len;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_step) ar_pos_q <= cur_pos + step_len;
  end

  // AR output register: loaded when empty or accepted; never dropped once
  // valid (a flush leaves it to complete and its data is drained).
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      arvalid_q <= 1'b0;
    end else if (ar_load) begin
      arvalid_q <= 1'b1;
    end else if (arready_i) begin
      arvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      arid_q   <= ogv_pkg::AXI_ID_W'(arq_slot_i);
      araddr_q <= ar_indexed ? cur_ea : {cur_nba, OFW'(0)};
      arlen_q  <= 8'(blen - 1'b1);
      arsize_q <= ar_indexed ? 3'(esz_log2(desc_i.sew)) : AXSIZE;
    end
  end

  assign arvalid_o  = arvalid_q;
  assign arid_o     = arid_q;
  assign araddr_o   = araddr_q;
  assign arlen_o    = arlen_q;
  assign arsize_o   = arsize_q;
  assign ar_load_o  = ar_load;
  assign ar_carry_o = ar_carry;
  assign ar_first_o = ar_first_q;

  // Element offset in its bus beat per landing entry (indexed loads: the
  // read stage places the element; the offset is not in the R beat).
  logic [OFW-1:0] lb_eoff_q[CFG.ldb_depth];

  always_ff @(posedge clk) begin
    if (ar_load) lb_eoff_q[lres_q[LAW-1:0]] <= cur_ea[OFW-1:0];
  end

  assign lb_eoff_o = lb_eoff_q[lrd_q[LAW-1:0]];

  // Landing-buffer pointers. Every landing entry belongs to a load that has
  // not completed, so a flush frees them all.
  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      lres_q <= '0;
      lrd_q  <= '0;
    end else begin
      if (ar_step) lres_q <= lres_q + (LAW + 1)'(step_len);
      if (lb_rd_i) lrd_q <= lrd_q + 1'b1;
    end
  end

  assign lres_o     = lres_q;
  assign lrd_o      = lrd_q;
  assign lb_raddr_o = lrd_q[LAW-1:0];

endmodule
