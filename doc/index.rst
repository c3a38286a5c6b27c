Ogive-VFU specification
=======================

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
   units/regs
   units/safety
   testplan
   testplan_fma_lane
   testplan_divsqrt
   testplan_misc_cvt
