// ogv_lsu_ld_eaq: access-fault scan of the loads and the element-address queue.
// Function : scan order queue of load slots (allocation, that is program,
//            order), the load access-fault scanner (ogv_lsu_scan: misaligned
//            element, MPU read permission), the scan hold of each slot (from
//            allocation to its last step's result stage) and the queue of the
//            checked element addresses of indexed loads (nrd_out entries),
//            popped by the AR generator, one per burst.
// Latency  : a slot allocated in cycle t can start its first step in t + 1;
//            an element address is in the queue two cycles after its step
//            starts (check and result stages).
// Handshake: alloc_i pushes a slot; ix_valid_i/ix_pop_o on the index
//            reader's element addresses; eaq_pop_i pops the queue head; the
//            scan checks an indexed element only when the queue has room for
//            it and the results in its pipeline.
module ogv_lsu_ld_eaq #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NLS = ogv_lsu_pkg::nld_slots(CFG),
    localparam int unsigned   SIW = (NLS > 1) ? $clog2(NLS) : 1
) (
    // clock and reset
    input  logic                                                                      clk,
    input  logic                                                                      rst_ni,
    input  logic                                                                      flush_i,
    // regions (register block, applied set)
    input  ogv_pkg::mpu_region_t   [           CFG.nmpu-1:0]                          mpu_i,
    // slot allocation and the slot descriptors
    input  logic                                                                      alloc_i,
    input  logic                   [                SIW-1:0]                          alloc_idx_i,
    input  ogv_lsu_pkg::acc_desc_t [                NLS-1:0]                          slot_desc_i,
    // index reader (indexed loads): element addresses in order
    input  logic                                                                      ix_valid_i,
    input  logic                   [ogv_pkg::AXI_ADDR_W-1:0]                          ix_ea_i,
    output logic                                                                      ix_pop_o,
    // scan results per slot
    output logic                   [                NLS-1:0][ogv_lsu_pkg::BCNT_W-1:0] sc_ok_o,
    output logic                   [                NLS-1:0]                          sc_flt_o,
    output ogv_pkg::cause_e        [                NLS-1:0]                          sc_cause_o,
    output logic                   [                NLS-1:0][ogv_pkg::ELEM_IDX_W-1:0] sc_elem_o,
    output logic                   [                NLS-1:0]                          sc_hold_o,
    // element-address queue head (AR generator)
    input  logic                                                                      eaq_pop_i,
    output logic                   [ogv_pkg::AXI_ADDR_W-1:0]                          eaq_head_o
);

  // element-address queue between the scan and the AR generator
  localparam int unsigned EAQ_DEPTH = CFG.nrd_out;
  localparam int unsigned EAQ_CNT_W = $clog2(EAQ_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Scan order queue and scanner
  // ---------------------------------------------------------------------------
  logic                           scq_empty;
  logic                           scq_pop;
  logic [                SIW-1:0] scq_slot;
  logic                           unused_scq_full;
  logic [      $clog2(NLS+1)-1:0] unused_scq_cnt;
  logic [                NLS-1:0] unused_sc_done;
  logic                           eaq_push;
  logic [ogv_pkg::AXI_ADDR_W-1:0] eaq_wdata;
  logic                           eaq_pend;
  logic                           eaq_room;

  ogv_fifo #(
      .WIDTH(SIW),
      .DEPTH(NLS)
  ) u_scq (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (alloc_i),
      .wdata_i(alloc_idx_i),
      .full_o (unused_scq_full),
      .pop_i  (scq_pop),
      .rdata_o(scq_slot),
      .empty_o(scq_empty),
      .count_o(unused_scq_cnt)
  );

  ogv_lsu_scan #(
      .CFG  (CFG),
      .NENT (NLS),
      .WRITE(1'b0)
  ) u_scan (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .mpu_i     (mpu_i),
      .in_valid_i(!scq_empty),
      .in_idx_i  (scq_slot),
      .in_desc_i (slot_desc_i[scq_slot]),
      .in_skip_i (1'b0),
      .in_pop_o  (scq_pop),
      .ix_valid_i(ix_valid_i),
      .ix_ea_i   (ix_ea_i),
      .ix_room_i (eaq_room),
      .ix_pop_o  (ix_pop_o),
      .ea_push_o (eaq_push),
      .ea_o      (eaq_wdata),
      .ea_pend_o (eaq_pend),
      .clr_i     (alloc_i),
      .clr_idx_i (alloc_idx_i),
      .ok_o      (sc_ok_o),
      .flt_o     (sc_flt_o),
      .cause_o   (sc_cause_o),
      .elem_o    (sc_elem_o),
      .done_o    (unused_sc_done)
  );

  // ---------------------------------------------------------------------------
  // Scan hold of a slot: from allocation to the cycle after its scan pop (its
  // last step's result stage). A faulted indexed load may complete while the
  // scan still consumes its remaining element addresses; the slot is not
  // reallocated before the scan has left it.
  // ---------------------------------------------------------------------------
  logic           scq_pop_q;
  logic [SIW-1:0] scq_popped_q;
  logic [NLS-1:0] sc_hold_q;

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      scq_pop_q <= 1'b0;
      sc_hold_q <= '0;
    end else begin
      scq_pop_q <= scq_pop;
      for (int s = 0; s < NLS; s++) begin
        if (alloc_i && alloc_idx_i == SIW'(s)) sc_hold_q[s] <= 1'b1;
        else if (scq_pop_q && scq_popped_q == SIW'(s)) sc_hold_q[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scq_pop) scq_popped_q <= scq_slot;
  end

  assign sc_hold_o = sc_hold_q;

  // ---------------------------------------------------------------------------
  // Element-address queue: addresses of the permitted elements of indexed
  // loads, from the scan's result stage to the AR generator (one per burst).
  // ---------------------------------------------------------------------------
  logic                 unused_eaq_empty;
  logic                 unused_eaq_full;
  logic [EAQ_CNT_W-1:0] eaq_cnt;

  ogv_fifo #(
      .WIDTH(ogv_pkg::AXI_ADDR_W),
      .DEPTH(EAQ_DEPTH)
  ) u_eaq (
      .clk    (clk),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (eaq_push && !flush_i),
      .wdata_i(eaq_wdata),
      .full_o (unused_eaq_full),
      .pop_i  (eaq_pop_i),
      .rdata_o(eaq_head_o),
      .empty_o(unused_eaq_empty),
      .count_o(eaq_cnt)
  );

  assign eaq_room = ((EAQ_CNT_W + 1)'(eaq_cnt) + (EAQ_CNT_W + 1)'(eaq_pend)) <
                    (EAQ_CNT_W + 1)'(EAQ_DEPTH);

endmodule
