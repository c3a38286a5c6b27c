// ogv_top_shrd_chk: boundary checker of one client of the VRF's shared read
// port and its scoreboard read events (bound into ogv_top by
// ogv_top_bnd_bind, one instance per client).
// Function : take = req && gnt. Asserts: a refused request holds req, slot
//            and tag until its grant, also across a flush; orphan is 1 from
//            the cycle after a flush that found a request refused until its
//            grant, 0 otherwise; in the cycle after a flush the only request
//            is one held from the flush cycle; every read event comes one
//            cycle after a take of its slot whose generation was written in
//            the take cycle, the take neither in a flush cycle nor the grant
//            of a request orphaned by a flush, and no event comes in the
//            cycle after a flush. BUS_TAKE (store-data reader): an event may
//            instead come one cycle after a result bus carried the beat (FMA
//            buses compare the generation's parity, the misc bus the whole
//            generation), outside a flush cycle.
// Latency  : none (checker only); the take, the written flags and the buses
//            are registered and compared with the event in the next cycle.
// Handshake: observes one ogv_vrf_rd_if client and its ogv_sb_if events.
module ogv_top_shrd_chk #(
    parameter  ogv_pkg::cfg_t CFG      = ogv_pkg::CFG_EDGE,
    parameter  int unsigned   CLIENT   = 0,                    // ogv_vrf_pkg::SH_* index (messages)
    parameter  bit            BUS_TAKE = 1'b0,
    parameter  int unsigned   NFB      = 4,                    // FMA result buses watched
    localparam int unsigned   NS       = ogv_pkg::nslot(CFG),
    localparam int unsigned   NG       = ogv_pkg::NGEN
) (
    // clock, reset, commit broadcast
    input logic                             clk,
    input logic                             rst_ni,
    input logic                             flush,
    // shared read port
    input logic                             req,
    input logic                             gnt,
    input ogv_pkg::slot_t                   slot,
    input ogv_pkg::tag_t                    tag,
    input logic                             orphan,
    // scoreboard: written flags and the client's read events
    input logic           [ NS-1:0][NG-1:0] written,
    input logic                             evt_valid,
    input ogv_pkg::slot_t                   evt_slot,
    input ogv_pkg::gen_t                    evt_par,
    // result buses (BUS_TAKE only; tied low otherwise)
    input logic           [NFB-1:0]         fb_valid,
    input ogv_pkg::slot_t [NFB-1:0]         fb_slot,
    input logic           [NFB-1:0]         fb_par,
    input logic                             mb_valid,
    input ogv_pkg::slot_t                   mb_slot,
    input ogv_pkg::gen_t                    mb_par
);

  // Checks start with the first reset (random initial state before it).
  logic rst_seen_q;
  logic chk_off;
  initial rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  assign chk_off = !rst_ni || !rst_seen_q;

  // Checker-only state: last cycle's request, take and flush.
  logic                             take;
  logic                             wait_q;  // refused request last cycle
  ogv_pkg::slot_t                   slot_q;  // its slot
  ogv_pkg::tag_t                    tag_q;  // its tag
  logic                             orphan_q;  // last cycle's orphan
  logic                             orph_q;  // a request held across a flush
  logic                             orph_d;
  logic                             live_q;  // last cycle's take may report
  ogv_pkg::slot_t                   take_slot_q;
  logic           [ NS-1:0][NG-1:0] written_q;
  logic                             flush_q;
  logic           [NFB-1:0]         fb_valid_q;
  ogv_pkg::slot_t [NFB-1:0]         fb_slot_q;
  logic           [NFB-1:0]         fb_par_q;
  logic                             mb_valid_q;
  ogv_pkg::slot_t                   mb_slot_q;
  ogv_pkg::gen_t                    mb_par_q;

  assign take   = req && gnt;
  // A request refused in a flush cycle is orphaned until its grant.
  assign orph_d = (orph_q || (flush && req)) && !gnt;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      wait_q     <= 1'b0;
      orph_q     <= 1'b0;
      orphan_q   <= 1'b0;
      live_q     <= 1'b0;
      flush_q    <= 1'b0;
      fb_valid_q <= '0;
      mb_valid_q <= 1'b0;
    end else begin
      wait_q     <= req && !gnt;
      orph_q     <= orph_d;
      orphan_q   <= orphan;
      live_q     <= take && !flush && !orph_q;
      flush_q    <= flush;
      fb_valid_q <= BUS_TAKE && !flush ? fb_valid : '0;
      mb_valid_q <= BUS_TAKE && !flush && mb_valid;
    end
  end

  always_ff @(posedge clk) begin
    slot_q      <= slot;
    tag_q       <= tag;
    take_slot_q <= slot;
    written_q   <= written;
    fb_slot_q   <= fb_slot;
    fb_par_q    <= fb_par;
    mb_slot_q   <= mb_slot;
    mb_par_q    <= mb_par;
  end

  // The event's beat: taken from the VRF last cycle, with its generation
  // written then, or (store data) on a result bus last cycle.
  logic vrf_src;
  logic bus_src;
  assign vrf_src = live_q && (evt_slot == take_slot_q) && written_q[evt_slot][evt_par];
  always_comb begin
    bus_src = mb_valid_q && (mb_slot_q == evt_slot) && (mb_par_q == evt_par);
    for (int unsigned b = 0; b < NFB; b++) begin
      if (fb_valid_q[b] && (fb_slot_q[b] == evt_slot) && (fb_par_q[b] == evt_par[0])) begin
        bus_src = 1'b1;
      end
    end
  end

  a_req_hold :
  assert property (@(posedge clk) disable iff (chk_off) wait_q |-> req && (slot == slot_q))
  else $error("ogv_top: shared read client %0d dropped or changed a refused request", CLIENT);

  a_tag_hold :
  assert property (@(posedge clk) disable iff (chk_off) wait_q |-> (tag == tag_q))
  else $error("ogv_top: shared read client %0d changed the tag of a refused request", CLIENT);

  // Orphan: set the cycle after a flush that found the request refused, held
  // until the grant (its grant cycle included), and only then.
  a_orphan_set :
  assert property (@(posedge clk) disable iff (chk_off) flush_q && wait_q |-> orphan)
  else $error("ogv_top: shared read client %0d request held across a flush not orphaned", CLIENT);

  a_orphan_hold :
  assert property (@(posedge clk) disable iff (chk_off) orphan_q && wait_q |-> orphan)
  else $error("ogv_top: shared read client %0d orphan fell before the grant", CLIENT);

  a_orphan_only :
  assert property (@(posedge clk) disable iff (chk_off) orphan |-> req && orph_q)
  else
    $error(
        "ogv_top: shared read client %0d orphan set on a request %s",
        CLIENT,
        "not held across a flush"
    );

  a_req_after_flush :
  assert property (@(posedge clk) disable iff (chk_off) flush_q && req |-> wait_q)
  else $error("ogv_top: shared read client %0d new request in the cycle after a flush", CLIENT);

  a_evt_after_take :
  assert property (@(posedge clk) disable iff (chk_off) evt_valid |-> vrf_src || bus_src)
  else
    $error(
        "ogv_top: shared read client %0d read event (slot %0d, generation %0d) without a take %s",
        CLIENT,
        evt_slot,
        evt_par,
        "of that written beat in the cycle before"
    );

  a_evt_not_after_flush :
  assert property (@(posedge clk) disable iff (chk_off) evt_valid |-> !flush_q)
  else $error("ogv_top: shared read client %0d read event in the cycle after a flush", CLIENT);

endmodule
