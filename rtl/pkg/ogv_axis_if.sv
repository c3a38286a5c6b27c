// ogv_axis_if: AXI4-Stream channel (TVALID/TREADY/TDATA/TLAST).
// Function : one stream between the top-level ports and a unit.
// Latency  : none (wires).
// Handshake: a beat moves when tvalid and tready are both high; the source
//            holds tvalid and the payload stable until then.
interface ogv_axis_if #(
    parameter int unsigned DATA_W = 64
);
  logic              tvalid;
  logic              tready;
  logic [DATA_W-1:0] tdata;
  logic              tlast;

  modport src(output tvalid, output tdata, output tlast, input tready);
  modport dst(input tvalid, input tdata, input tlast, output tready);
  modport mon(input tvalid, input tdata, input tlast, input tready);
endinterface
