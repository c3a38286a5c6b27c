// ogv_vrf_scrub_formal: formal wrapper of ogv_vrf_scrub for SymbiYosys (prove).
// Function : free configuration, pause, read data and status, bank writes,
//            read-correct pushes and write-back grants; reset forced in the
//            first cycle, then free. The shared port's contract of the
//            register file chapter (Scrubber, Read) is assumed: a grant only
//            with a request, and the grant in the cycle the force bit is up.
//            Proves the read-wait bound of that section, which
//            ogv_vrf_scrub_chk asserts: the request holds its slot until
//            granted; it is refused at most SCRUB_WAIT_LIMIT cycles in a row;
//            the registered force bit is up exactly when the limit is
//            reached; no read starts while paused or disabled; the wait count
//            equals the refused cycles.
// Latency  : none (verification only).
// Handshake: none.
module ogv_vrf_scrub_formal #(
    parameter  int unsigned   CONFIG = ogv_pkg::CONFIG_EDGE,
    localparam ogv_pkg::cfg_t CFG    = ogv_pkg::cfg_select(CONFIG),
    localparam int unsigned   NL     = CFG.nlanes,
    localparam int unsigned   NBANK  = CFG.nbank,
    localparam int unsigned   AW     = $clog2(ogv_pkg::bank_depth(CFG)),
    localparam int unsigned   BW     = ogv_pkg::beat_w(CFG),
    localparam int unsigned   QD     = ogv_vrf_pkg::SCRUB_QDEPTH
) (
    input logic                                    clk,
    input logic                                    rst_ni,
    input ogv_pkg::scrub_cfg_t                     cfg_i,
    input logic                                    pause_i,
    input logic                                    rd_gnt_i,
    input logic                [   BW-1:0]         rd_data_i,
    input logic                [   NL-1:0]         rd_ce_i,
    input logic                [   NL-1:0]         rd_ue_i,
    input logic                                    rd_pend_i,
    input logic                [NBANK-1:0]         bank_valid_i,
    input logic                [NBANK-1:0][AW-1:0] bank_addr_i,
    input logic                [NBANK-1:0][NL-1:0] bank_lane_we_i,
    input logic                                    push_valid_i,
    input ogv_pkg::slot_t                          push_slot_i,
    input logic                                    wr_gnt_i
);

  localparam int unsigned WL = ogv_vrf_pkg::SCRUB_WAIT_LIMIT;
  localparam int unsigned NSLOT = ogv_pkg::nslot(CFG);

  ogv_pkg::scrub_status_t          status;
  logic                            idle;
  logic                            rd_req;
  ogv_pkg::slot_t                  rd_slot;
  logic                            rd_force;
  logic                            rd_walk;
  logic                   [QD+1:0] pend_valid;
  ogv_pkg::slot_t         [QD+1:0] pend_slot;
  logic                            wr_req;
  ogv_pkg::slot_t                  wr_slot;
  logic                   [BW-1:0] wr_data;
  logic                   [NL-1:0] wr_lane_we;

  ogv_vrf_scrub #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .status_o      (status),
      .pause_i       (pause_i),
      .idle_o        (idle),
      .rd_req_o      (rd_req),
      .rd_slot_o     (rd_slot),
      .rd_force_o    (rd_force),
      .rd_gnt_i      (rd_gnt_i),
      .rd_data_i     (rd_data_i),
      .rd_ce_i       (rd_ce_i),
      .rd_ue_i       (rd_ue_i),
      .rd_pend_i     (rd_pend_i),
      .rd_walk_o     (rd_walk),
      .bank_valid_i  (bank_valid_i),
      .bank_addr_i   (bank_addr_i),
      .bank_lane_we_i(bank_lane_we_i),
      .push_valid_i  (push_valid_i),
      .push_slot_i   (push_slot_i),
      .pend_valid_o  (pend_valid),
      .pend_slot_o   (pend_slot),
      .wr_req_o      (wr_req),
      .wr_slot_o     (wr_slot),
      .wr_data_o     (wr_data),
      .wr_lane_we_o  (wr_lane_we),
      .wr_gnt_i      (wr_gnt_i)
  );

  // Reset in the first cycle.
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // The shared port's contract (out of reset).
  always_comb begin
    if (rst_ni) begin
      m_gnt_to_req : assume (!rd_gnt_i || rd_req);
      m_force_gnt : assume (!(rd_req && rd_force) || rd_gnt_i);
      m_wr_gnt_to_req : assume (!wr_gnt_i || wr_req);
    end
  end

  // Refused cycles of the current read request, as ogv_vrf_scrub_chk counts
  // them, and the previous cycle's terms.
  logic           [7:0] refused_q;
  logic                 out_q;
  logic                 rd_req_q;
  logic                 rd_gnt_q;
  ogv_pkg::slot_t       rd_slot_q;
  logic                 pause_q;
  logic                 en_q;

  always_ff @(posedge clk) begin
    if (!rst_ni || !rd_req || rd_gnt_i) refused_q <= '0;
    else if (refused_q != '1) refused_q <= refused_q + 1'b1;
    out_q     <= rst_ni && !init_q;
    rd_req_q  <= rd_req;
    rd_gnt_q  <= rd_gnt_i;
    rd_slot_q <= rd_slot;
    pause_q   <= pause_i;
    en_q      <= cfg_i.en;
  end

  always_comb begin
    if (rst_ni && out_q) begin
      a_rd_wait_bound : assert (32'(refused_q) <= WL);
      if (rd_req && rd_force) a_rd_force_at_limit : assert (32'(refused_q) == WL);
      if (rd_req && 32'(refused_q) == WL) a_rd_force_raised : assert (rd_force);
      if (rd_req_q && !rd_gnt_q) a_rd_hold : assert (rd_req && rd_slot == rd_slot_q);
      if (rd_req && !rd_req_q) a_no_start_paused : assert (!pause_q);
      if (rd_req && !rd_req_q) a_no_start_disabled : assert (en_q);
      a_wait_track : assert (32'(u_dut.wait_q) == 32'(refused_q));
    end
  end

endmodule
