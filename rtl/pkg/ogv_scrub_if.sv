// ogv_scrub_if: register block <-> VRF scrubber (clk domain).
// Function : the applied (shadowed) scrubber configuration into the VRF, and
//            the scrubber's status (position, passes, counters, last
//            uncorrectable slot) back to the register block.
// Latency  : cfg changes only at a shadow apply (safe point); status is
//            driven from the scrubber's flops.
// Handshake: none.
interface ogv_scrub_if;
  ogv_pkg::scrub_cfg_t    cfg;
  ogv_pkg::scrub_status_t status;

  modport regs(output cfg, input status);
  modport vrf(input cfg, output status);
endinterface
