// ogv_fma_red_pkg: reduction step fields shared by the FMA sequencer and the
//            FMA pipe.
// Function : the operand sources of a reduction step (VRF seed, the pipe's
//            reduction source hold, this pipe's early or final result, the
//            partial-result hold), the lane-crossing swap of the second
//            operand, the activity of its elements, the units whose flags
//            count, and the source-hold and partial-hold writes (FMA pipe
//            chapter, Reductions).
// Latency  : none (definitions only).
// Handshake: none.
package ogv_fma_red_pkg;

  localparam int unsigned RED_MAX_NL = 8;  // lanes covered by the swap field
  localparam int unsigned RED_DL_W = $clog2(RED_MAX_NL);  // lane exclusive-or distance
  localparam int unsigned RED_MAX_NU = 4 * RED_MAX_NL;  // 16-bit units of a beat
  localparam int unsigned RED_PH_W = 4;  // partial-hold index (up to 16 entries)

  // Operand sources of a reduction step.
  typedef enum logic [2:0] {
    RSRC_VRF   = 3'd0,  // the VRF read of the port (first operand: the seed)
    RSRC_HX    = 3'd1,  // source hold, first beat of the entry
    RSRC_HY    = 3'd2,  // source hold, second beat of the entry
    RSRC_EARLY = 3'd3,  // this pipe's C7 result (partial two cycles before its hold)
    RSRC_FINAL = 3'd4,  // this pipe's C8 result (partial one cycle before its hold)
    RSRC_PH    = 3'd5   // partial-result hold
  } red_src_e;

  typedef struct packed {
    logic                  red;   // a step of a reduction
    logic                  rd;    // source read: the read ports' data into the source hold
    logic                  he;    // source-hold entry (read and add steps)
    red_src_e              xsrc;  // first operand (x, port vs1)
    red_src_e              ysrc;  // second operand (y, port vs2), then swapped
    logic [RED_PH_W-1:0]   xi;    // partial-hold entry of x
    logic [RED_PH_W-1:0]   yi;    // partial-hold entry of y
    logic [RED_DL_W-1:0]   dl;    // y: lane l takes the word of lane l xor dl
    logic [1:0]            um;    // y: 16-bit unit u of a word takes unit u xor um
    logic [RED_MAX_NU-1:0] yact;  // active 16-bit units of y after the swap
    logic                  mac;   // widening ordered add: a = 1.0, b = y, c = x
    logic                  mm;    // combine by maximumNumber / minimumNumber, not by add
    logic                  mx;    // ... maximumNumber
    logic                  pw;    // the result goes into the partial hold
    logic [RED_PH_W-1:0]   wi;    // ... at this entry
    logic                  flim;  // only the units below 2^flog combine (stages B and C):
    logic [2:0]            flog;  // the others give no flags and no trap
  } red_step_t;

  // Units whose flags and traps count: every unit, or for a step with flim
  // the units of the combines the tree order performs (stage B distance d:
  // lanes l < d, 4 d units; stage C: positions p < d of lane 0).
  function automatic logic [RED_MAX_NU-1:0] flag_units(red_step_t r);
    logic [RED_MAX_NU-1:0] m;
    for (int n = 0; n < RED_MAX_NU; n++) m[n] = !r.flim || (n < (1 << r.flog));
    return m;
  endfunction

endpackage
