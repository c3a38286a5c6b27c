// ogv_cpl_if: completion report (execution unit -> commit).
// Function : one ogv_pkg::cpl_t per finished instruction: tag, flags, trap or
//            machine check, cause, lowest faulting element, scalar result.
// Latency  : commit records it the cycle it is valid.
// Handshake: valid only; commit always accepts (the entry exists since issue).
interface ogv_cpl_if;
  logic          valid;
  ogv_pkg::cpl_t cpl;

  modport unit(output valid, output cpl);
  modport commit(input valid, input cpl);
endinterface
