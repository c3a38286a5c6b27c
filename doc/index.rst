Ogive-VFU specification
=======================

This specification describes release 2.0 of Ogive-VFU (the VERSION register
reads 0x00020000: major 2, minor 0; registers chapter). Release 2.0 has the
whole unit of release 1.0 (command front end, scoreboard and issue, register
file, FMA pipes, forwarding and writeback, divide and square root, misc and
convert pipe, load-store unit with memory protection, commit and exceptions,
safety manager with the lane-compare diagnostic, residue checking and the
register block) and the second-release features: FP8 E4M3 and E5M2 with the
four-way dot product and the FP8 conversions, ordered and tree reductions,
segmented and fault-only-first accesses, the register-file ECC scrubber, and
clock gating with the quiesce handshake. Release 1.0 read 0x00010000.
Third-release work (element masking, ECC on the load-store buffers,
coalesced indexed accesses, the overlapped divide unit) is specified and
built after release 2.0; the README says what of it is on main, and what of
the release 2.0 sign-off has not run.

.. toctree::
   :maxdepth: 2

   architecture
   programming_model
   registers
   integration
   units/common
   units/cmd
   units/issue
   units/vrf
   units/wb
   units/fma_pipe
   units/fma_lane
   units/rounder
   units/divsqrt
   units/lsu
   units/misc
   units/commit
   units/cg
   units/regs
   units/safety
   testplan
   testplan_fma_lane
   testplan_divsqrt
   testplan_misc_cvt
   results
