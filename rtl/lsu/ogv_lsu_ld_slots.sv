// ogv_lsu_ld_slots: load-slot table of the load-store unit.
// Function : per load slot (one AXI read ID each) the state (free, active,
//            draining after a flush), the access descriptor, the beats
//            landed, the bursts outstanding, the mask of older stores the load
//            waits for, the landing write pointer of its next R beat, and the
//            read timeout (cycles since the oldest outstanding burst was
//            loaded into AR or last returned a beat); R acceptance
//            (rready = 1) into the landing buffer, R beats of draining slots
//            discarded; a carried first beat counted when it arrives;
//            timeout report and machine-check completion selection, lowest
//            slot first.
// Latency  : state updates one cycle after the event; R beats are written to
//            the landing buffer in the cycle they arrive.
// Handshake: timeout report held until tmo_ack_i; timeout completion held
//            until aux_ack_i.
module ogv_lsu_ld_slots #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NLS = ogv_lsu_pkg::nld_slots(CFG),
    localparam int unsigned   SIW = (NLS > 1) ? $clog2(NLS) : 1,
    localparam int unsigned   NST = ogv_lsu_pkg::nst_entries(CFG),
    localparam int unsigned   BW  = ogv_pkg::axi_data_w(CFG),
    localparam int unsigned   LBW = BW + 2,
    localparam int unsigned   LAW = $clog2(CFG.ldb_depth)
) (
    // clock and reset
    input logic clk,
    input logic rst_ni,
    input logic flush_i,
    input logic [31:0] axi_timeout_i,
    // slot allocation
    input logic alloc_i,
    input logic [SIW-1:0] alloc_idx_i,
    input ogv_lsu_pkg::acc_desc_t alloc_desc_i,
    input logic [NST-1:0] alloc_dep_i,
    input logic [NST-1:0] st_live_i,
    output logic [NLS-1:0] slot_busy_o,  // not free (active or draining)
    // burst loaded into the AR register
    input logic ar_load_i,
    input logic [SIW-1:0] ar_slot_i,
    input logic ar_first_i,
    input logic ar_carry_i,  // first beat carried (no burst) for ar_slot_i
    input logic [LAW-1:0] lres_i,  // landing reservation pointer
    // carried first beat of a slot arrived
    input logic land_i,
    input logic [SIW-1:0] land_slot_i,
    // AXI read data channel (always accepted)
    input logic rvalid_i,
    input logic [ogv_pkg::AXI_ID_W-1:0] rid_i,
    input logic [BW-1:0] rdata_i,
    input logic [1:0] rresp_i,
    input logic rlast_i,
    output logic r_last_beat_o,
    output logic r_final_o,  // RLAST of the slot's last outstanding burst
    // landing-buffer write port
    output logic lb_we_o,
    output logic [LAW-1:0] lb_waddr_o,
    output logic [LBW-1:0] lb_wdata_o,
    // slot table view
    output ogv_lsu_pkg::acc_desc_t [NLS-1:0] slot_desc_o,
    output logic [NLS-1:0][ogv_lsu_pkg::BCNT_W-1:0] slot_recv_o,
    output logic [NLS-1:0] slot_cpl_done_o,
    output logic [NLS-1:0][NST-1:0] slot_dep_o,
    input logic slot_done_i,
    input logic [SIW-1:0] slot_done_slot_i,
    // timeout report and machine-check completion
    output logic tmo_req_o,
    input logic tmo_ack_i,
    output logic tmo_cpl_o,
    output ogv_pkg::tag_t tmo_tag_o,
    input logic aux_ack_i
);

  import ogv_lsu_pkg::*;

  localparam int unsigned OUT_W = $clog2(CFG.nrd_out + 1);  // bursts outstanding per slot

  typedef enum logic [1:0] {
    SL_FREE,    // unused
    SL_ACTIVE,  // holds a load in flight
    SL_DRAIN    // load flushed; waits for its outstanding bursts
  } slot_state_e;

  slot_state_e state_q[NLS];
  acc_desc_t [NLS-1:0] desc_q;
  logic [NLS-1:0][BCNT_W-1:0] recv_q;  // beats landed
  logic [LAW-1:0] lwp_q[NLS];  // landing entry of the slot's next R beat
  logic [OUT_W-1:0] outst_q[NLS];  // bursts with AR loaded and no RLAST yet
  logic [NLS-1:0][NST-1:0] dep_q;  // older overlapping stores
  logic [31:0] tmr_q[NLS];  // cycles without progress
  logic [NLS-1:0] tmo_fired_q;  // timeout seen for this slot's bursts
  logic [NLS-1:0] tmo_rep_q;  // timeout report pending
  logic [NLS-1:0] tmo_cpl_q;  // timeout completion pending
  logic [NLS-1:0] cpl_done_q;  // completion already sent (timeout)
  logic [NLS-1:0] carry_pend_q;  // carried first beat not yet arrived

  // ---------------------------------------------------------------------------
  // R acceptance into the landing buffer
  // ---------------------------------------------------------------------------
  // IDs above the slot count are never issued; their bits are not decoded.
  logic [SIW-1:0] rslot;
  logic r_last_beat;

  assign rslot = rid_i[SIW-1:0];
  assign r_last_beat = rvalid_i && rlast_i;
  assign r_last_beat_o = r_last_beat;
  assign lb_we_o = rvalid_i && (state_q[rslot] == SL_ACTIVE);
  assign lb_waddr_o = lwp_q[rslot];
  assign lb_wdata_o = {rresp_i, rdata_i};
  assign r_final_o = r_last_beat && (state_q[rslot] == SL_ACTIVE) && (outst_q[rslot] == OUT_W'(1));

  logic unused_rid;
  assign unused_rid = ^rid_i;

  // ---------------------------------------------------------------------------
  // Per-slot state
  // ---------------------------------------------------------------------------
  logic [  NLS-1:0] ar_for;
  logic [  NLS-1:0] r_for;
  logic [  NLS-1:0] rlast_for;
  logic [  NLS-1:0] done_for;
  logic [  NLS-1:0] alloc_for;
  logic [  NLS-1:0] carry_for;
  logic [  NLS-1:0] land_for;
  logic [OUT_W-1:0] outst_d    [NLS];
  logic             tmo_on;
  logic [  SIW-1:0] tmo_sel;
  logic [  SIW-1:0] aux_sel;
  logic             aux_is_tmo;

  assign tmo_on = (axi_timeout_i != '0);

  always_comb begin
    for (int s = 0; s < NLS; s++) begin
      ar_for[s]    = ar_load_i && (ar_slot_i == SIW'(s));
      r_for[s]     = rvalid_i && (rslot == SIW'(s));
      rlast_for[s] = r_last_beat && (rslot == SIW'(s));
      done_for[s]  = slot_done_i && (slot_done_slot_i == SIW'(s));
      alloc_for[s] = alloc_i && (alloc_idx_i == SIW'(s));
      carry_for[s] = ar_carry_i && (ar_slot_i == SIW'(s));
      land_for[s]  = land_i && (land_slot_i == SIW'(s));
      outst_d[s]   = outst_q[s] + OUT_W'(ar_for[s]) - OUT_W'(rlast_for[s]);
    end
  end

  for (genvar s = 0; s < NLS; s++) begin : g_slot
    // slot state
    always_ff @(posedge clk) begin
      if (!rst_ni) begin
        state_q[s] <= SL_FREE;
      end else if (flush_i) begin
        if (state_q[s] != SL_FREE) state_q[s] <= (outst_d[s] == '0) ? SL_FREE : SL_DRAIN;
      end else begin
        case (state_q[s])
          SL_FREE:   if (alloc_for[s]) state_q[s] <= SL_ACTIVE;
          SL_ACTIVE: if (done_for[s]) state_q[s] <= SL_FREE;
          SL_DRAIN:  if (outst_d[s] == '0) state_q[s] <= SL_FREE;
          default:   state_q[s] <= SL_FREE;
        endcase
      end
    end

    assign slot_busy_o[s] = (state_q[s] != SL_FREE);

    // counters
    always_ff @(posedge clk) begin
      if (!rst_ni) begin
        recv_q[s]       <= '0;
        outst_q[s]      <= '0;
        dep_q[s]        <= '0;
        carry_pend_q[s] <= 1'b0;
      end else begin
        outst_q[s] <= outst_d[s];
        if (alloc_for[s]) begin
          recv_q[s] <= '0;
          dep_q[s]  <= alloc_dep_i;
        end else begin
          recv_q[s] <= recv_q[s] + BCNT_W'(r_for[s] && state_q[s] == SL_ACTIVE) +
                       BCNT_W'(land_for[s]);
          dep_q[s] <= dep_q[s] & st_live_i;
        end
        if (flush_i || alloc_for[s]) carry_pend_q[s] <= 1'b0;
        else if (carry_for[s]) carry_pend_q[s] <= 1'b1;
        else if (land_for[s]) carry_pend_q[s] <= 1'b0;
      end
    end

    // Beats landed in order from the first: none while the carried first
    // beat has not arrived (the R beats after it may land before it).
    assign slot_recv_o[s] = carry_pend_q[s] ? '0 : recv_q[s];

    // landing write pointer (datapath): the first burst of the load sets it
    // to the reservation pointer, each landed beat advances it
    always_ff @(posedge clk) begin
      if (carry_for[s]) lwp_q[s] <= lres_i + 1'b1;
      else if (ar_for[s] && ar_first_i) lwp_q[s] <= lres_i;
      else if (r_for[s] && state_q[s] == SL_ACTIVE) lwp_q[s] <= lwp_q[s] + 1'b1;
    end

    // descriptor (datapath)
    always_ff @(posedge clk) begin
      if (alloc_for[s]) desc_q[s] <= alloc_desc_i;
    end

    // Read timeout: cycles since the slot's oldest outstanding burst was
    // loaded into AR or last returned a beat.
    always_ff @(posedge clk) begin
      if (!rst_ni) begin
        tmr_q[s]       <= '0;
        tmo_fired_q[s] <= 1'b0;
        tmo_rep_q[s]   <= 1'b0;
        tmo_cpl_q[s]   <= 1'b0;
        cpl_done_q[s]  <= 1'b0;
      end else begin
        if (outst_q[s] == '0 || r_for[s]) tmr_q[s] <= '0;
        else if (tmr_q[s] != '1) tmr_q[s] <= tmr_q[s] + 1'b1;
        if (alloc_for[s]) tmo_fired_q[s] <= 1'b0;
        else if (tmo_on && outst_q[s] != '0 && tmr_q[s] >= axi_timeout_i) tmo_fired_q[s] <= 1'b1;
        // report: once per slot use, also for a flushed (draining) load
        if (tmo_on && outst_q[s] != '0 && tmr_q[s] >= axi_timeout_i && !tmo_fired_q[s])
          tmo_rep_q[s] <= 1'b1;
        else if (tmo_ack_i && tmo_sel == SIW'(s)) tmo_rep_q[s] <= 1'b0;
        // machine-check completion: only for a load still in flight
        if (flush_i || done_for[s] || alloc_for[s]) tmo_cpl_q[s] <= 1'b0;
        else if (tmo_on && outst_q[s] != '0 && tmr_q[s] >= axi_timeout_i && !tmo_fired_q[s] &&
                 state_q[s] == SL_ACTIVE && !cpl_done_q[s])
          tmo_cpl_q[s] <= 1'b1;
        else if (aux_ack_i && aux_is_tmo && aux_sel == SIW'(s)) tmo_cpl_q[s] <= 1'b0;
        if (alloc_for[s]) cpl_done_q[s] <= 1'b0;
        else if (aux_ack_i && aux_is_tmo && aux_sel == SIW'(s)) cpl_done_q[s] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Timeout report and completion selection (lowest slot first)
  // ---------------------------------------------------------------------------
  always_comb begin
    tmo_sel    = '0;
    tmo_req_o  = 1'b0;
    aux_sel    = '0;
    aux_is_tmo = 1'b0;
    for (int s = NLS - 1; s >= 0; s--) begin
      if (tmo_rep_q[s]) begin
        tmo_sel   = SIW'(s);
        tmo_req_o = 1'b1;
      end
      if (tmo_cpl_q[s]) begin
        aux_sel    = SIW'(s);
        aux_is_tmo = 1'b1;
      end
    end
  end

  assign tmo_cpl_o       = aux_is_tmo;
  assign tmo_tag_o       = desc_q[aux_sel].tag;

  assign slot_desc_o     = desc_q;
  assign slot_cpl_done_o = cpl_done_q;
  assign slot_dep_o      = dep_q;

endmodule
