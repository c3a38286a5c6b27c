// ogv_lsu_mpu: memory-protection checks of the load-store unit.
// Function : byte check: for the bus beat with index beat_i (byte address
//            beat_i x BB) and its active bytes act_i, returns the active
//            bytes that no enabled region granting the access covers (base <=
//            byte <= limit; read or write permission by wr_i); each byte is
//            checked on its own, so an element may span two adjacent regions.
//            Range check: rng_ok_o is set when bytes [lo_i, hi_i] all lie in
//            one granting region (a sufficient condition, used to pass up to
//            a burst in one step). With no region enabled every byte is
//            permitted.
// Latency  : combinational.
// Handshake: none.
module ogv_lsu_mpu #(
    parameter  ogv_pkg::cfg_t CFG   = ogv_pkg::CFG_EDGE,
    localparam int unsigned   BB    = ogv_pkg::axi_strb_w(CFG),
    localparam int unsigned   OFF_W = $clog2(BB),
    localparam int unsigned   BA_W  = ogv_pkg::AXI_ADDR_W - OFF_W
) (
    // regions (register block, applied set)
    input ogv_pkg::mpu_region_t [CFG.nmpu-1:0] mpu_i,
    // the access
    input logic wr_i,  // 1: write permission needed
    input logic [BA_W-1:0] beat_i,  // bus-beat index of the address
    input logic [BB-1:0] act_i,  // bytes of the beat accessed
    input logic [ogv_pkg::AXI_ADDR_W-1:0] lo_i,  // first byte of a range
    input logic [ogv_pkg::AXI_ADDR_W-1:0] hi_i,  // last byte of the range
    // result
    output logic [BB-1:0] bad_o,  // accessed bytes not permitted
    output logic rng_ok_o  // the range is permitted
);

  if (BB < 2 || (BB & (BB - 1)) != 0) begin : g_chk
    $fatal(1, "ogv_lsu_mpu: the bus width must be a power of two bytes");
  end

  logic [CFG.nmpu-1:0]         reg_on;  // region enabled
  logic [CFG.nmpu-1:0]         holds;  // the region grants and contains the range
  logic [CFG.nmpu-1:0][BB-1:0] covered;  // bytes of the beat inside a granting region
  logic [      BB-1:0]         any_cov;

  always_comb begin
    for (int r = 0; r < CFG.nmpu; r++) begin
      logic [BA_W-1:0] b_beat;
      logic [BA_W-1:0] l_beat;
      logic [  BB-1:0] ge_base;
      logic [  BB-1:0] le_limit;
      b_beat    = mpu_i[r].base[ogv_pkg::AXI_ADDR_W-1:OFF_W];
      l_beat    = mpu_i[r].limit[ogv_pkg::AXI_ADDR_W-1:OFF_W];
      reg_on[r] = mpu_i[r].en;
      // bytes at or above the base: all when the beat is above the base's
      // beat, from the base's offset in the base's beat, none below it
      if (beat_i > b_beat) ge_base = '1;
      else if (beat_i == b_beat) ge_base = BB'('1) << mpu_i[r].base[OFF_W-1:0];
      else ge_base = '0;
      // bytes at or below the limit, likewise
      if (beat_i < l_beat) le_limit = '1;
      else if (beat_i == l_beat) le_limit = BB'('1) >> (OFF_W'(BB - 1) - mpu_i[r].limit[OFF_W-1:0]);
      else le_limit = '0;
      covered[r] = (mpu_i[r].en && (wr_i ? mpu_i[r].wr : mpu_i[r].rd)) ? (ge_base & le_limit) : '0;
      holds[r] = mpu_i[r].en && (wr_i ? mpu_i[r].wr : mpu_i[r].rd) && (mpu_i[r].base <= lo_i) &&
          (hi_i <= mpu_i[r].limit);
    end
  end

  always_comb begin
    any_cov = '0;
    for (int r = 0; r < CFG.nmpu; r++) any_cov = any_cov | covered[r];
  end

  assign bad_o    = (reg_on == '0) ? '0 : (act_i & ~any_cov);
  assign rng_ok_o = (reg_on == '0) || (holds != '0);

endmodule
