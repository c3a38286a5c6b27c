// ogv_regs_axil: AXI4-Lite subordinate front end of the register block (pclk).
// Function : accepts AW and W independently (one of each held) and AR (one
//            held); turns each complete access into one ogv_regs_pkg::req_t
//            towards the core-domain register file, one access at a time
//            (reads and writes alternate when both wait), and returns the
//            B or R response when the access has been performed.
// Latency  : a request leaves the cycle after the access is complete and the
//            crossing is free; the response follows the crossing's reply.
// Handshake: AXI4-Lite valid/ready on every channel; BRESP and RRESP are
//            always OKAY. req_valid_o/req_ready_i as ogv_sync_handshake's
//            source side; rsp_valid_i is a one-cycle pulse with rsp_rdata_i.
module ogv_regs_axil (
    // clock and reset (pclk domain)
    input  logic                                          pclk,
    input  logic                                          prst_ni,
    // AXI4-Lite subordinate
           ogv_axil_if.sub                                s_axil,
    // register access towards the core domain
    output logic                                          req_valid_o,
    input  logic                                          req_ready_i,
    output ogv_regs_pkg::req_t                            req_o,
    // reply from the core domain
    input  logic                                          rsp_valid_i,
    input  logic               [ogv_pkg::AXIL_DATA_W-1:0] rsp_rdata_i
);

  localparam int unsigned AW = ogv_pkg::AXIL_ADDR_W;
  localparam int unsigned DW = ogv_pkg::AXIL_DATA_W;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // access state of each direction
  typedef enum logic [1:0] {
    ACC_COLLECT = 2'd0,  // waiting for the address (and data) of an access
    ACC_WAIT    = 2'd1,  // sent to the core domain, waiting for the reply
    ACC_RESP    = 2'd2   // response valid on B or R
  } acc_state_e;

  acc_state_e            wr_state_q;
  acc_state_e            rd_state_q;
  logic                  aw_full_q;
  logic                  w_full_q;
  logic                  ar_full_q;
  logic                  rd_prio_q;  // a read goes first when both wait
  logic       [  AW-1:2] awaddr_q;  // word address
  logic       [  DW-1:0] wdata_q;
  logic       [DW/8-1:0] wstrb_q;
  logic       [  AW-1:2] araddr_q;
  logic       [  DW-1:0] rdata_q;
  logic                  wr_ready_to_go;
  logic                  rd_ready_to_go;
  logic                  send_wr;
  logic                  send_rd;
  logic                  aw_hs;
  logic                  w_hs;
  logic                  ar_hs;

  // One AW and one W are held until their access has been answered.
  assign s_axil.awready = !aw_full_q;
  assign s_axil.wready = !w_full_q;
  assign s_axil.arready = !ar_full_q;
  assign aw_hs = s_axil.awvalid && s_axil.awready;
  assign w_hs = s_axil.wvalid && s_axil.wready;
  assign ar_hs = s_axil.arvalid && s_axil.arready;

  // Only one access is in the crossing at a time.
  assign wr_ready_to_go = (wr_state_q == ACC_COLLECT) && aw_full_q && w_full_q
                        && (rd_state_q != ACC_WAIT);
  assign rd_ready_to_go = (rd_state_q == ACC_COLLECT) && ar_full_q && (wr_state_q != ACC_WAIT);
  assign send_rd = req_ready_i && rd_ready_to_go && (rd_prio_q || !wr_ready_to_go);
  assign send_wr = req_ready_i && wr_ready_to_go && !send_rd;

  assign req_valid_o = send_wr || send_rd;
  always_comb begin
    req_o       = '0;
    req_o.we    = send_wr;
    req_o.addr  = send_wr ? awaddr_q : araddr_q;
    req_o.wstrb = send_wr ? wstrb_q : '0;
    req_o.wdata = send_wr ? wdata_q : '0;
  end

  always_ff @(posedge pclk) begin
    if (!prst_ni) begin
      wr_state_q <= ACC_COLLECT;
      rd_state_q <= ACC_COLLECT;
      aw_full_q  <= 1'b0;
      w_full_q   <= 1'b0;
      ar_full_q  <= 1'b0;
      rd_prio_q  <= 1'b0;
    end else begin
      if (aw_hs) aw_full_q <= 1'b1;
      if (w_hs) w_full_q <= 1'b1;
      if (ar_hs) ar_full_q <= 1'b1;
      if (send_rd) rd_prio_q <= 1'b0;
      if (send_wr) rd_prio_q <= 1'b1;
      // write access
      case (wr_state_q)
        ACC_COLLECT: if (send_wr) wr_state_q <= ACC_WAIT;
        ACC_WAIT:    if (rsp_valid_i) wr_state_q <= ACC_RESP;
        ACC_RESP:
        if (s_axil.bready) begin
          wr_state_q <= ACC_COLLECT;
          aw_full_q  <= 1'b0;
          w_full_q   <= 1'b0;
        end
        default:     wr_state_q <= ACC_COLLECT;
      endcase
      // read access
      case (rd_state_q)
        ACC_COLLECT: if (send_rd) rd_state_q <= ACC_WAIT;
        ACC_WAIT:    if (rsp_valid_i) rd_state_q <= ACC_RESP;
        ACC_RESP:
        if (s_axil.rready) begin
          rd_state_q <= ACC_COLLECT;
          ar_full_q  <= 1'b0;
        end
        default:     rd_state_q <= ACC_COLLECT;
      endcase
    end
  end

  // Held address, data and read data: datapath registers with enables.
  always_ff @(posedge pclk) begin
    if (aw_hs) awaddr_q <= s_axil.awaddr[AW-1:2];
    if (w_hs) begin
      wdata_q <= s_axil.wdata;
      wstrb_q <= s_axil.wstrb;
    end
    if (ar_hs) araddr_q <= s_axil.araddr[AW-1:2];
    if (rsp_valid_i && (rd_state_q == ACC_WAIT)) rdata_q <= rsp_rdata_i;
  end

  assign s_axil.bvalid = (wr_state_q == ACC_RESP);
  assign s_axil.bresp  = RESP_OKAY;
  assign s_axil.rvalid = (rd_state_q == ACC_RESP);
  assign s_axil.rresp  = RESP_OKAY;
  assign s_axil.rdata  = rdata_q;

  // AWPROT, ARPROT and the byte offset within a register carry no meaning
  // for this block.
  logic [9:0] unused_bits;
  assign unused_bits = {s_axil.awprot, s_axil.arprot, s_axil.awaddr[1:0], s_axil.araddr[1:0]};

endmodule
