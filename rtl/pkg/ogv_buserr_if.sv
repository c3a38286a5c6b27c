// ogv_buserr_if: asynchronous bus error (LSU -> commit).
// Function : a write response error (SLVERR/DECERR) for a store that already
//            committed; commit emits a BUS_ERROR response naming the store.
// Latency  : commit queues the response; it never drops one.
// Handshake: valid/ready; the LSU holds the report until ready.
interface ogv_buserr_if;
  logic             valid;
  logic             ready;
  ogv_pkg::buserr_t err;

  modport src(output valid, output err, input ready);
  modport dst(input valid, input err, output ready);
endinterface
