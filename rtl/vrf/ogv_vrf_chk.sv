// ogv_vrf_chk: bound assertion checker of ogv_vrf (bound by ogv_vrf_bind).
// Function : FMA read ports: every bank port has at most one pipe per cycle
//            (the issue bank phase); slots in range. Shared ports: grant only
//            to a requester whose slot is in the granting bank, at most one
//            grant per bank (the scrubber's read included: never with a
//            client's), the client holds req and slot until gnt, and a waiting
//            client is granted within SH_WAIT_BOUND cycles (round robin, plus
//            the one cycle a forced scrub read may take). The per-port UE
//            reports that feed the marks (ue_rep) are the ECC_UE report's lanes.
// Latency  : none (checker only).
// Handshake: observes the read-port req/gnt handshakes.
module ogv_vrf_chk #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NRF = CFG.nread_fma,
    localparam int unsigned   NFP = CFG.nfma * CFG.nread_fma,
    localparam int unsigned   NSH = ogv_vrf_pkg::NSH,
    localparam int unsigned   NL  = CFG.nlanes
) (
    // clock and reset
    input logic                                          clk,
    input logic                                          rst_ni,
    // FMA read ports (flat views inside ogv_vrf)
    input logic           [      NFP-1:0]                fma_req,
    input ogv_pkg::slot_t [      NFP-1:0]                fma_slot,
    input logic           [      NFP-1:0]                fma_bank,
    // shared read ports
    input logic           [      NSH-1:0]                sh_req,
    input ogv_pkg::slot_t [      NSH-1:0]                sh_slot,
    input logic           [      NSH-1:0]                sh_bank,
    input logic           [      NSH-1:0]                sh_gnt,
    // scrubber read grant per bank
    input logic           [CFG.nbank-1:0]                sc_take,
    // uncorrectable lanes per bank port that set the marks, and the report's
    input logic           [CFG.nbank-1:0][NRF:0][NL-1:0] ue_rep,
    input logic           [       NL-1:0]                ue_lane
);

  localparam int unsigned NFMA = CFG.nfma;
  localparam int unsigned NBANK = CFG.nbank;
  localparam int unsigned NSLOT = ogv_pkg::nslot(CFG);
  localparam int unsigned WAIT_W = $clog2(ogv_vrf_pkg::SH_WAIT_BOUND + 2);

  // Checks are off while rst_ni is low and in the cycle after its release
  // (rst_ni of the previous edge, the $past of the reset input): the design
  // and this checker's counters are then known without any initial value,
  // given a reset that is low for at least one clock edge.
  logic rst_past_q;
  logic chk_off;
  always_ff @(posedge clk) begin
    rst_past_q <= rst_ni;
  end
  assign chk_off = !rst_ni || !rst_past_q;

  // FMA bank ports: one pipe per bank and operand port in a cycle.
  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    for (genvar k = 0; k < NRF; k++) begin : g_port
      logic [NFMA-1:0] users;
      for (genvar p = 0; p < NFMA; p++) begin : g_pipe
        assign users[p] = fma_req[p*NRF+k] && (fma_bank[p*NRF+k] == 1'(b));
      end
      a_fma_port_one_pipe :
      assert property (@(posedge clk) disable iff (chk_off) $onehot0(users))
      else $error("ogv_vrf: two FMA pipes on bank %0d read port %0d", b, k);
    end

    logic [NSH-1:0] sh_in_bank;
    for (genvar c = 0; c < NSH; c++) begin : g_sh
      assign sh_in_bank[c] = sh_gnt[c] && (sh_bank[c] == 1'(b));
    end
    a_sh_gnt_onehot :
    assert property (@(posedge clk) disable iff (chk_off) $onehot0({sc_take[b], sh_in_bank}))
    else $error("ogv_vrf: two shared-port grants in bank %0d", b);
  end

  // The marks follow exactly the reads the ECC_UE report takes.
  logic [NL-1:0] ue_rep_any;
  always_comb begin
    ue_rep_any = '0;
    for (int unsigned b = 0; b < NBANK; b++) begin
      for (int unsigned p = 0; p <= NRF; p++) ue_rep_any = ue_rep_any | ue_rep[b][p];
    end
  end

  a_mark_reads :
  assert property (@(posedge clk) disable iff (chk_off) ue_rep_any == ue_lane)
  else $error("ogv_vrf: the mark reports differ from the ECC_UE report's lanes");

  for (genvar i = 0; i < NFP; i++) begin : g_fma
    a_fma_slot_range :
    assert property (@(posedge clk) disable iff (chk_off) fma_req[i] |-> (32'(fma_slot[i]) < NSLOT))
    else $error("ogv_vrf: FMA read port %0d slot out of range", i);
  end

  for (genvar c = 0; c < NSH; c++) begin : g_client
    logic [WAIT_W-1:0] wait_q;

    always_ff @(posedge clk) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (sh_req[c] && !sh_gnt[c]) begin
        wait_q <= wait_q + 1'b1;
      end else begin
        wait_q <= '0;
      end
    end

    a_sh_slot_range :
    assert property (@(posedge clk) disable iff (chk_off) sh_req[c] |-> (32'(sh_slot[c]) < NSLOT))
    else $error("ogv_vrf: shared read port %0d slot out of range", c);

    a_sh_gnt_to_req :
    assert property (@(posedge clk) disable iff (chk_off) sh_gnt[c] |-> sh_req[c])
    else $error("ogv_vrf: shared read port %0d granted without a request", c);

    a_sh_hold :
    assert property (@(posedge clk) disable iff (chk_off)
        sh_req[c] && !sh_gnt[c] |=> sh_req[c] && $stable(
        sh_slot[c]
    ))
    else $error("ogv_vrf: shared read client %0d dropped or changed a waiting request", c);

    a_sh_fair :
    assert property (@(posedge clk) disable iff (chk_off) 32'(wait_q) < ogv_vrf_pkg::SH_WAIT_BOUND)
    else $error("ogv_vrf: shared read client %0d waited %0d cycles", c, wait_q);
  end

endmodule
