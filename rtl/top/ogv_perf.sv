// ogv_perf: performance counters and core status for the register block.
// Function : free-running 32-bit counters of cycles, committed commands, FMA
//            beats launched, AXI read beats accepted and issue stall cycles;
//            assembles ogv_pkg::core_status_t from the units' status signals;
//            gated cycles per clock-gating region and the quiesced flag.
//            Counters wrap modulo 2^32.
// Latency  : counters and status are registered: an event in cycle t is
//            visible in t+1.
// Handshake: none (event pulses in, levels out).
module ogv_perf #(
    parameter int unsigned NFMA = 1
) (
    input logic clk,
    input logic rst_ni,
    // events (one-cycle pulses)
    input logic cmd_evt_i,  // a command committed
    input logic [NFMA-1:0] fma_beat_evt_i,  // an FMA pipe started a beat (C1)
    input logic rbeat_evt_i,  // an AXI read beat was accepted
    input logic stall_evt_i,  // issue held a valid command
    // levels
    input logic idle_i,  // no command in flight
    input logic trapped_i,
    input logic wdog_expired_i,
    input logic axi_tmo_i,  // AXI-timeout syndrome bit
    input logic ecc_ce_i,  // corrected-error syndrome bit
    input logic ecc_ue_i,  // uncorrectable-error syndrome bit
    // clock gating: per region gated in this cycle; quiesce acknowledged
    input logic [ogv_pkg::NCGR-1:0] gated_i,
    input logic quiesced_i,
    // to the register block
    output ogv_pkg::core_status_t status_o
);

  localparam int unsigned CNT_W = 32;
  localparam int unsigned NB_W = $clog2(NFMA + 1);

  logic [CNT_W-1:0] cycles_q;
  logic [CNT_W-1:0] cmds_q;
  logic [CNT_W-1:0] fma_q;
  logic [CNT_W-1:0] rbeats_q;
  logic [CNT_W-1:0] stall_q;
  logic [ NB_W-1:0] fma_inc;
  logic [      5:0] levels_q;

  if (NFMA < 1 || NFMA > 2) begin : g_chk
    $fatal(1, "ogv_perf: NFMA must be 1 or 2");
  end

  always_comb begin
    fma_inc = '0;
    for (int p = 0; p < NFMA; p++) begin
      fma_inc = fma_inc + NB_W'(fma_beat_evt_i[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      cycles_q <= '0;
      cmds_q   <= '0;
      fma_q    <= '0;
      rbeats_q <= '0;
      stall_q  <= '0;
      levels_q <= '0;
    end else begin
      cycles_q <= cycles_q + 1'b1;
      cmds_q   <= cmds_q + CNT_W'(cmd_evt_i);
      fma_q    <= fma_q + CNT_W'(fma_inc);
      rbeats_q <= rbeats_q + CNT_W'(rbeat_evt_i);
      stall_q  <= stall_q + CNT_W'(stall_evt_i);
      levels_q <= {idle_i, trapped_i, wdog_expired_i, axi_tmo_i, ecc_ce_i, ecc_ue_i};
    end
  end

  // Gated-cycle counters (registered). The quiesced flag is the acknowledge
  // flop itself.
  logic [ogv_pkg::NCGR-1:0][CNT_W-1:0] gated_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      gated_q <= '0;
    end else begin
      for (int r = 0; r < int'(ogv_pkg::NCGR); r++) begin
        gated_q[r] <= gated_q[r] + CNT_W'(gated_i[r]);
      end
    end
  end

  always_comb begin
    status_o                = '0;
    status_o.idle           = levels_q[5];
    status_o.trapped        = levels_q[4];
    status_o.wdog_expired   = levels_q[3];
    status_o.axi_timeout    = levels_q[2];
    status_o.ecc_ce         = levels_q[1];
    status_o.ecc_ue         = levels_q[0];
    status_o.perf_cycles    = cycles_q;
    status_o.perf_cmds      = cmds_q;
    status_o.perf_fma_beats = fma_q;
    status_o.perf_rbeats    = rbeats_q;
    status_o.perf_stall     = stall_q;
    status_o.quiesced       = quiesced_i;
    status_o.perf_gated     = gated_q;
  end

endmodule
