// ogv_lsu_st_fwd: store-data forwarding of the load-store unit.
// Function : compares every result bus (FMA fwd_early, FMA fwd_final, misc
//            fwd; ogv_lsu_pkg::nfwd_bus) with the beat the store-data reader
//            waits for (slot, and the generation bits the bus carries: the
//            parity on an FMA bus, the whole generation on the misc bus),
//            selects the matching bus's whole, tail-merged beat (AND-OR
//            select: at most one bus matches) and registers it.
// Latency  : hit_o combinational in the bus cycle; data_o the cycle after a
//            hit (the register loads on every hit).
// Handshake: none (buses are valid-only broadcasts).
module ogv_lsu_st_fwd #(
    parameter  ogv_pkg::cfg_t CFG = ogv_pkg::CFG_EDGE,
    localparam int unsigned   NFB = ogv_lsu_pkg::nfwd_bus(CFG),
    localparam int unsigned   BW  = ogv_pkg::beat_w(CFG)
) (
    // clock
    input  logic                             clk,
    // result buses
    input  logic           [NFB-1:0]         bus_valid_i,
    input  ogv_pkg::slot_t [NFB-1:0]         bus_slot_i,
    input  ogv_pkg::gen_t  [NFB-1:0]         bus_gen_i,
    input  logic           [NFB-1:0][BW-1:0] bus_data_i,
    // beat the reader waits for
    input  ogv_pkg::slot_t                   slot_i,
    input  ogv_pkg::gen_t                    gen_i,
    // some bus carries it
    output logic                             hit_o,
    // the matching beat, registered
    output logic           [ BW-1:0]         data_o
);

  logic [NFB-1:0] hit_vec;
  logic [ BW-1:0] sel_data;
  logic [ BW-1:0] data_q;

  // An FMA bus carries the generation's parity, the misc bus the whole
  // generation (that pipe may show a younger generation of the same parity
  // before its write checks): the scoreboard rules make a match of slot and
  // those bits the wanted generation (load-store unit chapter, Store-data
  // forwarding).
  localparam ogv_pkg::gen_t FMA_MASK = ogv_pkg::gen_t'(1);
  localparam ogv_pkg::gen_t MISC_MASK = '1;

  always_comb begin
    for (int b = 0; b < NFB; b++) begin
      ogv_pkg::gen_t mask;
      mask = (b == NFB - 1) ? MISC_MASK : FMA_MASK;
      hit_vec[b] = bus_valid_i[b] && (bus_slot_i[b] == slot_i) &&
                   (((bus_gen_i[b] ^ gen_i) & mask) == '0);
    end
  end

  always_comb begin
    sel_data = '0;
    for (int b = 0; b < NFB; b++) begin
      sel_data = sel_data | (bus_data_i[b] & {BW{hit_vec[b]}});
    end
  end

  assign hit_o = |hit_vec;

  always_ff @(posedge clk) begin
    if (hit_o) data_q <= sel_data;
  end

  assign data_o = data_q;

endmodule
