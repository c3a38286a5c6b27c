// ogv_lsu_rd_share: two load-store clients on one shared VRF read port.
// Function : client 0 and client 1 alternate when both request; a client
//            selected and not granted keeps the port. A request presented on
//            the port and not granted stays presented with its slot until
//            granted, also when a flush withdraws the client's request (the
//            VRF port rule); such a grant reaches no client, and no client is
//            granted before it.
// Latency  : combinational request and grant; read data return to the
//            granted client the cycle after its grant (the clients register).
// Handshake: client req held with a stable slot until its gnt unless a flush
//            withdraws it; port req held with a stable slot until gnt.
module ogv_lsu_rd_share (
    // clock and reset
    input  logic           clk,
    input  logic           rst_ni,
    input  logic           flush_i,
    // clients
    input  logic           c0_req_i,
    input  ogv_pkg::slot_t c0_slot_i,
    output logic           c0_gnt_o,
    input  logic           c1_req_i,
    input  ogv_pkg::slot_t c1_slot_i,
    output logic           c1_gnt_o,
    // shared VRF read port
    output logic           rd_req_o,
    output ogv_pkg::slot_t rd_slot_o,
    input  logic           rd_gnt_i
);

  logic           hold0_q;  // client 0 selected and not granted
  logic           hold1_q;
  logic           pri1_q;  // client 1 goes first when both request
  logic           sel1;
  logic           cl_req;
  ogv_pkg::slot_t cl_slot;
  logic           wait_q;  // the port request of the last cycle was not granted
  ogv_pkg::slot_t wait_slot_q;
  logic           orph_q;  // the waiting request belongs to flushed work
  logic           orph;

  assign sel1      = hold1_q || (!hold0_q && c1_req_i && (!c0_req_i || pri1_q));
  assign cl_req    = sel1 ? c1_req_i : c0_req_i;
  assign cl_slot   = sel1 ? c1_slot_i : c0_slot_i;

  // A waiting request withdrawn by a flush stays on the port until granted.
  assign orph      = wait_q && (orph_q || flush_i);
  assign rd_req_o  = orph || cl_req;
  assign rd_slot_o = orph ? wait_slot_q : cl_slot;
  assign c0_gnt_o  = !orph && !sel1 && rd_gnt_i;
  assign c1_gnt_o  = !orph && sel1 && rd_gnt_i;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      wait_q <= 1'b0;
      orph_q <= 1'b0;
    end else begin
      wait_q <= rd_req_o && !rd_gnt_i;
      orph_q <= orph && !rd_gnt_i;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_req_o) wait_slot_q <= rd_slot_o;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || flush_i) begin
      hold0_q <= 1'b0;
      hold1_q <= 1'b0;
      pri1_q  <= 1'b0;
    end else begin
      hold0_q <= !sel1 && c0_req_i && !c0_gnt_o;
      hold1_q <= sel1 && c1_req_i && !c1_gnt_o;
      if (c0_gnt_o || c1_gnt_o) pri1_q <= !sel1;
    end
  end

endmodule
