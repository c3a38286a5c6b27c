// ogv_axi4_chk: AXI4 manager protocol checker (bound on m_axi of ogv_top,
// instantiated on the load-store unit bench's manager port). Its channel ports
// carry the manager port's names (m_axi_*), so that both connect them with .*
// and name only the clock and the reset.
// Function : per channel, VALID held until READY and payload stable while
//            stalled; AR/AW bursts INCR, at most AXI_MAX_BURST beats, no
//            4 KB crossing, size within the bus; WLAST on the last W beat of
//            each burst; outstanding reads and writes within the
//            configuration's limits (nrd_out / nwr_out); every R and B beat
//            carries an ID with a request outstanding; R and B always accepted.
// Latency  : none (concurrent assertions sampled on clk; the outstanding
//            counters update on the handshakes).
// Handshake: AXI4 VALID/READY per channel; W may lead or follow its AW. W
//            bursts are matched to AW bursts in order; a W burst completed
//            before its AW has its beat count checked against AWLEN then.
module ogv_axi4_chk #(
    parameter  int unsigned   CONFIG = 0,
    localparam ogv_pkg::cfg_t CFG    = ogv_pkg::cfg_select(CONFIG),
    localparam int unsigned   DW     = ogv_pkg::axi_data_w(CFG),
    localparam int unsigned   SW     = DW / 8
) (
    // clock and reset
    input logic          clk,
    input logic          rst_ni,
    // write address
    input logic [   3:0] m_axi_awid,
    input logic [  31:0] m_axi_awaddr,
    input logic [   7:0] m_axi_awlen,
    input logic [   2:0] m_axi_awsize,
    input logic [   1:0] m_axi_awburst,
    input logic          m_axi_awlock,
    input logic [   3:0] m_axi_awcache,
    input logic [   2:0] m_axi_awprot,
    input logic          m_axi_awvalid,
    input logic          m_axi_awready,
    // write data
    input logic [DW-1:0] m_axi_wdata,
    input logic [SW-1:0] m_axi_wstrb,
    input logic          m_axi_wlast,
    input logic          m_axi_wvalid,
    input logic          m_axi_wready,
    // write response
    input logic [   3:0] m_axi_bid,
    input logic [   1:0] m_axi_bresp,
    input logic          m_axi_bvalid,
    input logic          m_axi_bready,
    // read address
    input logic [   3:0] m_axi_arid,
    input logic [  31:0] m_axi_araddr,
    input logic [   7:0] m_axi_arlen,
    input logic [   2:0] m_axi_arsize,
    input logic [   1:0] m_axi_arburst,
    input logic          m_axi_arlock,
    input logic [   3:0] m_axi_arcache,
    input logic [   2:0] m_axi_arprot,
    input logic          m_axi_arvalid,
    input logic          m_axi_arready,
    // read data
    input logic [   3:0] m_axi_rid,
    input logic [DW-1:0] m_axi_rdata,
    input logic [   1:0] m_axi_rresp,
    input logic          m_axi_rlast,
    input logic          m_axi_rvalid,
    input logic          m_axi_rready
);
  localparam int unsigned MAX_SIZE = $clog2(SW);
  localparam int unsigned NID = 16;
  localparam int unsigned CNT_W = 6;
  localparam int unsigned AWQ_DEPTH = 32;
  localparam int unsigned AWQ_W = $clog2(AWQ_DEPTH);
  localparam logic [1:0] BURST_INCR = 2'b01;
  // payload widths: AW/AR ID 4, address 32, len 8, size 3, burst 2, lock 1,
  // cache 4, prot 3; W data, strobes, last; R ID, data, response, last; B ID,
  // response
  localparam int unsigned AX_PAY_W = 4 + 32 + 8 + 3 + 2 + 1 + 4 + 3;
  localparam int unsigned W_PAY_W = DW + SW + 1;
  localparam int unsigned R_PAY_W = 4 + DW + 2 + 1;
  localparam int unsigned B_PAY_W = 4 + 2;

  // last byte offset of a burst within its 4 KB page, 13 bits wide
  function automatic logic [12:0] burst_end(logic [11:0] page_offset, logic [7:0] len,
                                            logic [2:0] size);
    logic [12:0] start;
    logic [12:0] bytes;
    start = {1'b0, page_offset} & ~((13'd1 << size) - 13'd1);
    bytes = ({5'd0, len} + 13'd1) << size;
    return start + bytes;
  endfunction

  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;
  assign aw_hs = m_axi_awvalid && m_axi_awready;
  assign w_hs  = m_axi_wvalid && m_axi_wready;
  assign b_hs  = m_axi_bvalid && m_axi_bready;
  assign ar_hs = m_axi_arvalid && m_axi_arready;
  assign r_hs  = m_axi_rvalid && m_axi_rready;

  // ---------------------------------------------------------------- counters
  logic [CNT_W-1:0] rd_out;
  logic [CNT_W-1:0] wr_out;
  logic [CNT_W-1:0] rd_id_out                                           [      NID];
  logic [CNT_W-1:0] wr_id_out                                           [      NID];
  logic [      7:0] awq_len                                             [AWQ_DEPTH];
  logic [      7:0] wq_len                                              [AWQ_DEPTH];
  logic [  AWQ_W:0] awq_wr;  // AW bursts accepted
  logic [  AWQ_W:0] awq_rd;  // W bursts completed (WLAST accepted)
  logic [  AWQ_W:0] aw_pend;  // awq_wr - awq_rd: negative while W leads
  logic [      8:0] w_beat;  // beats of the current W burst so far

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      rd_out <= '0;
      wr_out <= '0;
      awq_wr <= '0;
      awq_rd <= '0;
      w_beat <= '0;
      for (int i = 0; i < NID; i++) begin
        rd_id_out[i] <= '0;
        wr_id_out[i] <= '0;
      end
    end else begin
      rd_out <= rd_out + CNT_W'(ar_hs) - CNT_W'(r_hs && m_axi_rlast);
      wr_out <= wr_out + CNT_W'(aw_hs) - CNT_W'(b_hs);
      for (int i = 0; i < NID; i++) begin
        rd_id_out[i] <= rd_id_out[i] + CNT_W'(ar_hs && m_axi_arid == 4'(i))
            - CNT_W'(r_hs && m_axi_rlast && m_axi_rid == 4'(i));
        wr_id_out[i] <= wr_id_out[i] + CNT_W'(aw_hs && m_axi_awid == 4'(i))
            - CNT_W'(b_hs && m_axi_bid == 4'(i));
      end
      if (aw_hs) begin
        awq_wr <= awq_wr + 1'b1;
      end
      if (w_hs) begin
        w_beat <= m_axi_wlast ? 9'd0 : w_beat + 9'd1;
        if (m_axi_wlast) begin
          awq_rd <= awq_rd + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_hs) begin
      awq_len[awq_wr[AWQ_W-1:0]] <= m_axi_awlen;
    end
    if (w_hs && m_axi_wlast) begin
      wq_len[awq_rd[AWQ_W-1:0]] <= w_beat[7:0];
    end
  end

  // AW of the W burst in progress is known (received earlier, or this cycle);
  // an AW that arrives while W leads belongs to a W burst already completed
  logic       aw_lead;
  logic       w_aw_known;
  logic [7:0] w_aw_len;
  logic       aw_w_done;
  assign aw_pend    = awq_wr - awq_rd;
  assign aw_lead    = !aw_pend[AWQ_W] && (aw_pend != '0);
  assign w_aw_known = aw_lead || (aw_pend == '0 && aw_hs);
  assign w_aw_len   = aw_lead ? awq_len[awq_rd[AWQ_W-1:0]] : m_axi_awlen;
  assign aw_w_done  = aw_pend[AWQ_W];

  // ------------------------------------------- stalled channels and payloads
  logic                aw_stall;
  logic                w_stall;
  logic                ar_stall;
  logic                r_stall;
  logic                b_stall;
  logic [AX_PAY_W-1:0] aw_pay;
  logic [ W_PAY_W-1:0] w_pay;
  logic [AX_PAY_W-1:0] ar_pay;
  logic [ R_PAY_W-1:0] r_pay;
  logic [ B_PAY_W-1:0] b_pay;
  assign aw_stall = m_axi_awvalid && !m_axi_awready;
  assign aw_pay = {
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot
  };
  assign w_stall = m_axi_wvalid && !m_axi_wready;
  assign w_pay = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  assign ar_stall = m_axi_arvalid && !m_axi_arready;
  assign ar_pay = {
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot
  };
  assign r_stall = m_axi_rvalid && !m_axi_rready;
  assign r_pay = {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast};
  assign b_stall = m_axi_bvalid && !m_axi_bready;
  assign b_pay = {m_axi_bid, m_axi_bresp};

  // ---------------------------------------------------------------- handshakes
  a_known :
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready}
  ))
  else $error("AXI4: manager handshake output unknown");

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_ni) aw_stall |=> m_axi_awvalid && $stable(
      aw_pay
  ))
  else $error("AXI4: AW dropped or changed while stalled");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_ni) w_stall |=> m_axi_wvalid && $stable(w_pay))
  else $error("AXI4: W dropped or changed while stalled");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_ni) ar_stall |=> m_axi_arvalid && $stable(
      ar_pay
  ))
  else $error("AXI4: AR dropped or changed while stalled");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_ni) r_stall |=> m_axi_rvalid && $stable(r_pay))
  else $error("AXI4: R dropped or changed while stalled");

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_ni) b_stall |=> m_axi_bvalid && $stable(b_pay))
  else $error("AXI4: B dropped or changed while stalled");

  a_r_b_accepted :
  assert property (@(posedge clk) disable iff (!rst_ni) m_axi_rready && m_axi_bready)
  else $error("AXI4: R or B not always accepted");

  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_ni) (m_axi_arvalid |-> !$isunknown(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  )) and(m_axi_awvalid |-> !$isunknown(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  )) and(m_axi_wvalid |-> !$isunknown(
      {m_axi_wstrb, m_axi_wlast}
  )))
  else $error("AXI4: request payload unknown while VALID");

  // ---------------------------------------------------------------- bursts
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_ni)
      m_axi_arvalid |-> m_axi_arburst == BURST_INCR && m_axi_arlen < 8'(ogv_pkg::AXI_MAX_BURST)
      && m_axi_arsize <= 3'(MAX_SIZE))
  else $error("AXI4: AR burst not INCR, too long or too wide");

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_ni)
      m_axi_awvalid |-> m_axi_awburst == BURST_INCR && m_axi_awlen < 8'(ogv_pkg::AXI_MAX_BURST)
      && m_axi_awsize <= 3'(MAX_SIZE))
  else $error("AXI4: AW burst not INCR, too long or too wide");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_ni) m_axi_arvalid |-> burst_end(
      m_axi_araddr[11:0], m_axi_arlen, m_axi_arsize
  ) <= 13'h1000)
  else $error("AXI4: AR burst crosses a 4 KB boundary");

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_ni) m_axi_awvalid |-> burst_end(
      m_axi_awaddr[11:0], m_axi_awlen, m_axi_awsize
  ) <= 13'h1000)
  else $error("AXI4: AW burst crosses a 4 KB boundary");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_ni)
      w_hs && w_aw_known |-> m_axi_wlast == (w_beat == {1'b0, w_aw_len}))
  else $error("AXI4: WLAST not on the last beat of its burst");

  a_w_lead_len :
  assert property (@(posedge clk) disable iff (!rst_ni)
      aw_hs && aw_w_done |-> m_axi_awlen == wq_len[awq_wr[AWQ_W-1:0]])
  else $error("AXI4: W burst sent before its AW has another length than AWLEN");

  a_w_lead_over :
  assert property (@(posedge clk) disable iff (!rst_ni)
      aw_hs && aw_pend == '0 |-> w_beat <= {1'b0, m_axi_awlen})
  else $error("AXI4: more W beats sent before their AW than AWLEN allows");

  a_w_len :
  assert property (@(posedge clk) disable iff (!rst_ni)
      w_hs |-> w_beat < 9'(ogv_pkg::AXI_MAX_BURST))
  else $error("AXI4: W burst longer than the maximum");

  // ---------------------------------------------------------------- outstanding
  a_rd_limit :
  assert property (@(posedge clk) disable iff (!rst_ni) rd_out <= CNT_W'(CFG.nrd_out))
  else $error("AXI4: more read bursts outstanding than the configuration allows");

  a_wr_limit :
  assert property (@(posedge clk) disable iff (!rst_ni) wr_out <= CNT_W'(CFG.nwr_out))
  else $error("AXI4: more write bursts outstanding than the configuration allows");

  a_rid_known :
  assert property (@(posedge clk) disable iff (!rst_ni) r_hs |-> rd_id_out[m_axi_rid] != '0)
  else $error("AXI4: R beat with an ID that has no read outstanding");

  a_bid_known :
  assert property (@(posedge clk) disable iff (!rst_ni) b_hs |-> wr_id_out[m_axi_bid] != '0)
  else $error("AXI4: B with an ID that has no write outstanding");

  c_rd_full :
  cover property (@(posedge clk) disable iff (!rst_ni) rd_out == CNT_W'(CFG.nrd_out));
  c_wr_full :
  cover property (@(posedge clk) disable iff (!rst_ni) wr_out == CNT_W'(CFG.nwr_out));
  // reset asserted while bursts are outstanding (no disable: the reset is the event)
  c_rst_rd_out :
  cover property (@(posedge clk) rst_ni && rd_out != '0 ##1 !rst_ni);
  c_rst_wr_out :
  cover property (@(posedge clk) rst_ni && wr_out != '0 ##1 !rst_ni);

endmodule
