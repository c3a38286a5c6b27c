// ogv_regs_pkg: definitions of the register block.
// Function : register-access request carried from the pclk domain to the
//            core domain, and field positions of AXI_ATTR and the MPU
//            region attribute register.
// Latency  : none (definitions only).
// Handshake: none. doc/registers.rst gives the register map.
package ogv_regs_pkg;

  localparam int unsigned WORD_ADDR_W = ogv_pkg::AXIL_ADDR_W - 2;  // 32-bit word address
  localparam int unsigned DATA_W = ogv_pkg::AXIL_DATA_W;
  localparam int unsigned STRB_W = DATA_W / 8;

  // One register access (pclk -> clk).
  typedef struct packed {
    logic                   we;     // 1 write, 0 read
    logic [WORD_ADDR_W-1:0] addr;   // byte address [11:2]
    logic [STRB_W-1:0]      wstrb;
    logic [DATA_W-1:0]      wdata;
  } req_t;
  localparam int unsigned REQ_W = $bits(req_t);

  // REG_AXI_ATTR fields
  localparam int unsigned ATTR_ARCACHE_LSB = 0;  // [3:0]
  localparam int unsigned ATTR_AWCACHE_LSB = 4;  // [7:4]
  localparam int unsigned ATTR_ARPROT_LSB = 8;  // [10:8]
  localparam int unsigned ATTR_AWPROT_LSB = 12;  // [14:12]
  localparam logic [3:0] CACHE_RESET = 4'b0011;  // normal, non-cacheable, bufferable

  // MPU region registers: BASE +0, LIMIT +4, ATTR +8
  localparam int unsigned MPU_BASE_OFS = 0;
  localparam int unsigned MPU_LIMIT_OFS = 4;
  localparam int unsigned MPU_ATTR_OFS = 8;
  localparam int unsigned MPU_EN = 0;
  localparam int unsigned MPU_RD = 1;
  localparam int unsigned MPU_WR = 2;

endpackage
