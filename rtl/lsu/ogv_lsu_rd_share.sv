// ogv_lsu_rd_share: two load-store clients on one shared VRF read port.
// Function : the port request (req, slot, tag, orphan) is a register of this
//            module. Each client offers its request with the reading
//            instruction's tag for the next cycle (decided from its state
//            after this cycle's grant); when the port register is free (empty,
//            or granted this cycle) it loads one offer, the clients
//            alternating when both offer. A loaded request is held with its
//            slot and tag until granted, also when a flush withdraws the
//            client's work (the VRF port rule); that grant reaches no client,
//            and orphan is 1 from the cycle after that flush until the grant.
// Latency  : the request is on the port the cycle after its offer; the grant
//            of the port is passed to the owning client in the same cycle; read
//            data return the cycle after the grant (the clients register).
// Handshake: client offers are re-made every cycle (an offer not loaded is
//            not remembered); c*_gnt_o pulses in the cycle the client's loaded
//            request is granted, never in a flush cycle. Port req held with a
//            stable slot and tag until gnt; orphan may rise while held.
module ogv_lsu_rd_share (
    // clock and reset
    input  logic           clk,
    input  logic           rst_ni,
    input  logic           flush_i,
    // clients: request offered for the next cycle, grant of the loaded one
    input  logic           c0_nreq_i,
    input  ogv_pkg::slot_t c0_nslot_i,
    input  ogv_pkg::tag_t  c0_ntag_i,
    output logic           c0_gnt_o,
    input  logic           c1_nreq_i,
    input  ogv_pkg::slot_t c1_nslot_i,
    input  ogv_pkg::tag_t  c1_ntag_i,
    output logic           c1_gnt_o,
    // shared VRF read port
    output logic           rd_req_o,
    output ogv_pkg::slot_t rd_slot_o,
    output ogv_pkg::tag_t  rd_tag_o,
    output logic           rd_orphan_o,
    input  logic           rd_gnt_i
);

  logic           req_q;  // the port request
  ogv_pkg::slot_t slot_q;
  ogv_pkg::tag_t  tag_q;  // the reading instruction
  logic           own1_q;  // the request is client 1's
  logic           orph_q;  // the request belongs to flushed work
  logic           pri1_q;  // client 1 is loaded first when both offer
  logic           free;  // the port register takes an offer at this edge
  logic           sel1;
  logic           load;
  logic           own_gnt;

  assign free     = !req_q || rd_gnt_i;
  assign sel1     = c1_nreq_i && (!c0_nreq_i || pri1_q);
  assign load     = free && (c0_nreq_i || c1_nreq_i) && !flush_i;
  // A grant reaches the owning client only outside a flush cycle and for a
  // request of live work.
  assign own_gnt  = req_q && rd_gnt_i && !orph_q && !flush_i;
  assign c0_gnt_o = own_gnt && !own1_q;
  assign c1_gnt_o = own_gnt && own1_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      req_q  <= 1'b0;
      own1_q <= 1'b0;
      orph_q <= 1'b0;
      pri1_q <= 1'b0;
    end else begin
      if (free) begin
        req_q  <= load;
        orph_q <= 1'b0;
        if (load) own1_q <= sel1;
      end else if (flush_i) begin
        // a waiting request stays on the port until granted
        orph_q <= 1'b1;
      end
      if (flush_i) pri1_q <= 1'b0;
      else if (load) pri1_q <= !sel1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      slot_q <= sel1 ? c1_nslot_i : c0_nslot_i;
      tag_q  <= sel1 ? c1_ntag_i : c0_ntag_i;
    end
  end

  // orph_q is set only while a request waits (not free), so it is 0 with no
  // request and for a request granted in the flush cycle.
  assign rd_req_o    = req_q;
  assign rd_slot_o   = slot_q;
  assign rd_tag_o    = tag_q;
  assign rd_orphan_o = orph_q;

endmodule
