// ogv_uop_if: micro-instruction channel (front end -> issue, issue -> unit queue).
// Function : carries one ogv_pkg::uop_t per transfer.
// Latency  : none (wires).
// Handshake: valid/ready; a transfer happens when both are high; the source
//            holds valid and uop stable until then.
interface ogv_uop_if;
  logic          valid;
  logic          ready;
  ogv_pkg::uop_t uop;

  modport src(output valid, output uop, input ready);
  modport dst(input valid, input uop, output ready);
  modport mon(input valid, input uop, input ready);
endinterface
