// ogv_lsu_pkg: definitions local to the load-store unit.
// Function : access descriptors kept per load slot and per store-table entry,
//            sizing of the load slots, the store table and the store-data
//            forwarding buses, and helpers for the byte length and element
//            index of a unit-stride access.
// Latency  : none (definitions only).
// Handshake: none.
package ogv_lsu_pkg;

  // Step counters of one access: bus beats of a unit-stride group (plus one
  // for a realigned start) or elements of a strided access (up to VL).
  localparam int unsigned BCNT_W = ogv_pkg::VL_W;
  // Index of a beat within a group (generation-parity vector position).
  localparam int unsigned GBEAT_W = $clog2(ogv_pkg::MAX_GRP_BEATS);
  // Byte length of an access: VL elements of up to 8 bytes.
  localparam int unsigned LEN_W = ogv_pkg::VL_W + 3;
  // Byte addresses with one carry bit, for range compares across the top.
  localparam int unsigned XADDR_W = ogv_pkg::AXI_ADDR_W + 1;
  // Load slots (one AXI read ID each) are at most this many.
  localparam int unsigned MAX_LD_SLOTS = 8;
  // AXI response codes.
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // Load slots of a configuration: one per read ID, the largest power of two
  // within the read burst limit and MAX_LD_SLOTS. The landing buffer is
  // shared by all slots (space is reserved per burst in program order), so
  // the slot count does not depend on its size.
  function automatic int unsigned nld_slots(ogv_pkg::cfg_t c);
    int unsigned n;
    n = 1;
    while (2 * n <= c.nrd_out && 2 * n <= MAX_LD_SLOTS) n = 2 * n;
    return n;
  endfunction

  // Store-table entries: queued stores plus committed stores awaiting B.
  function automatic int unsigned nst_entries(ogv_pkg::cfg_t c);
    return 2 * c.uq_depth;
  endfunction

  // Result buses the store-data reader watches, in this order in its flat bus
  // vector: fwd_early of every FMA pipe, fwd_final of every FMA pipe, then
  // the misc and convert pipe's fwd.
  function automatic int unsigned nfwd_bus(ogv_pkg::cfg_t c);
    return 2 * c.nfma + 1;
  endfunction

  // Byte length of a unit-stride access of vl elements of width sew.
  function automatic logic [LEN_W-1:0] acc_len(logic [ogv_pkg::VL_W-1:0] vl, ogv_pkg::sew_e sew);
    logic [LEN_W-1:0] v;
    v = LEN_W'(vl);
    case (sew)
      ogv_pkg::SEW_16: return v << 1;
      ogv_pkg::SEW_32: return v << 2;
      ogv_pkg::SEW_64: return v << 3;
      default:         return v;
    endcase
  endfunction

  // Byte length of the memory stream of a segmented access: VL segments of
  // NF fields (nf = NF - 1), a small multiply of constants.
  function automatic logic [LEN_W-1:0] seg_len(logic [ogv_pkg::VL_W-1:0] vl, ogv_pkg::sew_e sew,
                                               logic [ogv_pkg::NF_W-1:0] nf);
    logic [LEN_W-1:0] l;
    l = acc_len(vl, sew);
    return LEN_W'(l * (LEN_W'(nf) + 1'b1));
  endfunction

  // Segment of element e of a memory stream of NF = nf + 1 fields:
  // floor(e / NF) as a multiply by the rounded-up reciprocal, exact for every
  // e below 2^SEG_DIV_S / 8 = 4,096 (a stream has at most 8 registers of
  // VLEN bits at SEW 8: 512 elements in the edge-inference configuration).
  localparam int unsigned SEG_DIV_S = 15;
  localparam int unsigned SEG_E_W = 12;  // stream element index bits used
  function automatic logic [ogv_pkg::ELEM_IDX_W-1:0] seg_of(logic [ogv_pkg::ELEM_IDX_W-1:0] e,
                                                            logic [ogv_pkg::NF_W-1:0] nf);
    logic [        SEG_DIV_S:0] m;
    logic [SEG_E_W+SEG_DIV_S:0] p;
    case (nf)
      3'd0:    m = (SEG_DIV_S + 1)'(1 << SEG_DIV_S);
      3'd1:    m = (SEG_DIV_S + 1)'(1 << (SEG_DIV_S - 1));
      3'd2:    m = (SEG_DIV_S + 1)'(((1 << SEG_DIV_S) + 2) / 3);
      3'd3:    m = (SEG_DIV_S + 1)'(1 << (SEG_DIV_S - 2));
      3'd4:    m = (SEG_DIV_S + 1)'(((1 << SEG_DIV_S) + 4) / 5);
      3'd5:    m = (SEG_DIV_S + 1)'(((1 << SEG_DIV_S) + 5) / 6);
      3'd6:    m = (SEG_DIV_S + 1)'(((1 << SEG_DIV_S) + 6) / 7);
      default: m = (SEG_DIV_S + 1)'(1 << (SEG_DIV_S - 3));
    endcase
    p = (SEG_E_W + SEG_DIV_S + 1)'(e[SEG_E_W-1:0]) * (SEG_E_W + SEG_DIV_S + 1)'(m);
    return ogv_pkg::ELEM_IDX_W'(p >> SEG_DIV_S);
  endfunction

  // log2 of the element size in bytes.
  function automatic logic [1:0] esz_log2(ogv_pkg::sew_e sew);
    case (sew)
      ogv_pkg::SEW_16: return 2'd1;
      ogv_pkg::SEW_32: return 2'd2;
      ogv_pkg::SEW_64: return 2'd3;
      default:         return 2'd0;
    endcase
  endfunction

  // Element index of the element holding group byte gbyte.
  function automatic logic [ogv_pkg::ELEM_IDX_W-1:0] elem_of(logic [LEN_W-1:0] gbyte,
                                                             ogv_pkg::sew_e sew);
    logic [LEN_W-1:0] e;
    case (sew)
      ogv_pkg::SEW_16: e = gbyte >> 1;
      ogv_pkg::SEW_32: e = gbyte >> 2;
      ogv_pkg::SEW_64: e = gbyte >> 3;
      default:         e = gbyte;
    endcase
    return ogv_pkg::ELEM_IDX_W'(e);
  endfunction

  // Element-address buffer of indexed stores: one LMUL-8 scatter of 8-bit
  // elements (MAX_LMUL registers of bpr beats of bus-beat bytes, one byte
  // per element). A scatter commits only when its scan has put every
  // element address in, so the buffer holds the largest one.
  function automatic int unsigned ea_depth(ogv_pkg::cfg_t c);
    return ogv_pkg::MAX_LMUL * ogv_pkg::bpr(c) * ogv_pkg::axi_strb_w(c);
  endfunction

  // Access descriptor of a load slot or store-table entry.
  typedef struct packed {
    ogv_pkg::tag_t                  tag;
    logic [ogv_pkg::HOST_TAG_W-1:0] host_tag;
    logic [ogv_pkg::SEQ_W-1:0]      seq;
    logic [ogv_pkg::VREG_W-1:0]     vd;
    logic [ogv_pkg::AXI_ADDR_W-1:0] addr;      // first byte
    logic [LEN_W-1:0]               len;       // bytes
    ogv_pkg::sew_e                  sew;
    logic [BCNT_W-1:0]              beats;     // register beats of the group touched
    logic [BCNT_W-1:0]              nbus;      // bus beats touched (strided: elements)
    logic                           strided;   // one element per single-beat burst
    logic                           indexed;   // element addresses base + VS2[i] (strided set)
    logic [ogv_pkg::VREG_W-1:0]     vs2;       // index register group
    ogv_pkg::grp_par_t              par_vs2;   // par_vs2 of the uop
    logic [ogv_pkg::AXI_ADDR_W-1:0] stride;    // byte stride (low address bits)
    ogv_pkg::grp_par_t              par;       // par_vd of the uop
    // segmented and fault-only-first accesses
    logic [ogv_pkg::NF_W-1:0]       nf;        // NF - 1 (0: one field)
    logic                           fof;       // fault-only-first load
    logic                           xp;        // through the field distribution network
    ogv_pkg::lmul_e                 lmul;      // field group size
    logic [ogv_pkg::VL_W-1:0]       vl;        // segments (elements of a field)
    logic [BCNT_W-1:0]              rbeats;    // register span beats written or read
    logic [BCNT_W-1:0]              fbeats;    // beats touched per field group
    logic [ogv_pkg::AXI_ADDR_W-1:0] sgap;      // strided: address step after the last field
  } acc_desc_t;

  // Strided access (segmented or not): the address step after an element of
  // field f, the next field of the segment (one element) or, after the last
  // field, the stride less the fields passed (sgap; the stride when NF = 1);
  // and the field of the next element.
  function automatic logic [ogv_pkg::AXI_ADDR_W-1:0] str_step(acc_desc_t d,
                                                              logic [ogv_pkg::NF_W-1:0] f);
    return (f == d.nf) ? d.sgap : (ogv_pkg::AXI_ADDR_W'(1) << esz_log2(d.sew));
  endfunction
  function automatic logic [ogv_pkg::NF_W-1:0] str_fnext(acc_desc_t d, logic [ogv_pkg::NF_W-1:0] f);
    return (f == d.nf) ? '0 : f + 1'b1;
  endfunction

  // Descriptor of a load or store uop u, as a load slot and a store-table entry
  // hold it. beats: the register beats of the group touched (a load's
  // dst_beats, a store's src_beats); off_w: log2 of the bus-beat bytes (a
  // constant), for the bus beats a unit-stride access touches from its
  // address offset in the first beat. A segmented access (nf > 0) covers
  // the NF x VL elements of its memory stream: len and nbus are those of the
  // stream, beats its register-beat-sized pieces (ceil(len / bus bytes)), and
  // rbeats the register span (beats, the uop's span count) that the VRF side
  // writes or reads.
  function automatic acc_desc_t acc_desc(ogv_pkg::uop_t u, logic [BCNT_W-1:0] beats,
                                         int unsigned off_w);
    acc_desc_t           d;
    logic      [LEN_W:0] off;
    d = '0;
    d.tag = u.tag;
    d.host_tag = u.host_tag;
    d.seq = u.seq;
    d.vd = u.vd;
    d.addr = u.addr[ogv_pkg::AXI_ADDR_W-1:0];
    d.len = acc_len(u.vl, u.sew);
    d.sew = u.sew;
    d.beats = beats;
    d.par = u.par_vd;
    d.indexed = (u.funct == ogv_pkg::CMD_FUNCT_W'(ogv_pkg::LS_INDEXED));
    d.strided = (u.funct == ogv_pkg::CMD_FUNCT_W'(ogv_pkg::LS_STRIDED)) || d.indexed;
    d.vs2 = u.vs2;
    d.par_vs2 = u.par_vs2;
    d.stride = u.stride[ogv_pkg::AXI_ADDR_W-1:0];
    d.nf = u.nf;
    d.fof = u.fof;
    d.xp = (u.nf != '0) || u.fof;
    d.lmul = u.lmul;
    d.vl = u.vl;
    d.rbeats = beats;
    d.fbeats =
        BCNT_W'(((LEN_W + 1)'(acc_len(u.vl, u.sew)) + ((LEN_W + 1)'(1) << off_w) - 1'b1) >> off_w);
    d.sgap = u.stride[ogv_pkg::AXI_ADDR_W-1:0] - (ogv_pkg::AXI_ADDR_W'(u.nf) << esz_log2(u.sew));
    if (u.nf != '0) begin
      d.len   = seg_len(u.vl, u.sew, u.nf);
      d.beats = BCNT_W'(((LEN_W + 1)'(d.len) + ((LEN_W + 1)'(1) << off_w) - 1'b1) >> off_w);
    end
    off = (LEN_W + 1)'(u.addr) & (((LEN_W + 1)'(1) << off_w) - 1'b1);
    if (d.strided) begin
      // elements of the memory stream (NF per segment)
      d.nbus = BCNT_W'(d.len >> esz_log2(u.sew));
    end else if (d.len == '0) begin
      d.nbus = '0;
    end else begin
      d.nbus = BCNT_W'((off + (LEN_W + 1)'(d.len) - 1'b1) >> off_w) + 1'b1;
    end
    return d;
  endfunction

endpackage
