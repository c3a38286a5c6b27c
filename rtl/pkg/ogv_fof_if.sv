// ogv_fof_if: VL of a fault-only-first load (commit -> command front end).
// Function : one cycle after a fault-only-first load retires OK, commit gives
//            the VL after it (trimmed or not); the front end takes it into its
//            speculative and committed configurations and ends its decode
//            hold of VL-dependent commands.
// Latency  : valid is a registered one-cycle pulse.
// Handshake: none (valid only, at most one per cycle).
interface ogv_fof_if;
  logic                     valid;
  logic [ogv_pkg::VL_W-1:0] vl;

  modport commit(output valid, output vl);
  modport cmd(input valid, input vl);
endinterface
