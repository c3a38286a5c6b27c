// ogv_fault_if: fault report (checker -> safety manager).
// Function : one ogv_pkg::fault_info_t per detected fault, registered by the
//            checker, so every report is seen exactly once.
// Latency  : the checker raises valid the cycle after it sees the fault.
// Handshake: valid only; the safety manager always accepts.
interface ogv_fault_if;
  logic                 valid;
  ogv_pkg::fault_info_t info;

  modport src(output valid, output info);
  modport dst(input valid, input info);
endinterface
