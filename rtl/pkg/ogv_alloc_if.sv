// ogv_alloc_if: completion-queue allocation (issue -> commit).
// Function : issue writes the micro-instruction of every command, in program
//            order, into the completion queue entry named by tag.
// Latency  : the entry is valid in commit the cycle after the transfer.
// Handshake: commit drives ready (queue not full) and the tag the next
//            allocation receives; the entry is allocated when valid and ready.
//            mon: an observer of allocations (the VRF clears its record of
//            the tag's ECC report).
interface ogv_alloc_if;
  logic          valid;
  logic          ready;
  ogv_pkg::tag_t tag;  // tag of the next allocation (from commit)
  ogv_pkg::uop_t uop;  // uop.tag equals tag

  modport issue(output valid, output uop, input ready, input tag);
  modport commit(input valid, input uop, output ready, output tag);
  modport mon(input valid, input ready, input tag);
endinterface
