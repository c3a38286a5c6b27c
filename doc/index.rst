Ogive-VFU specification
=======================

This specification describes release 1.0 of Ogive-VFU (the VERSION register
reads 0x00010000: major 1, minor 0; registers chapter). Release 1.0 has the
whole unit: command front end, scoreboard and issue, register file, FMA
pipes, forwarding and writeback, divide and square root, misc and convert
pipe, load-store unit with memory protection, commit and exceptions, safety
manager with the lane-compare diagnostic, residue checking and the register
block. The second-release features (FP8 with the four-way dot product,
reductions, segmented and fault-only-first accesses, the register-file ECC
scrubber, clock gating with the quiesce handshake) are not part of it: they
are specified here and built after it, and the README's known issues say
what of them is not yet built or not yet passing.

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
