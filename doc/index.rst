Idaho-NFC NAND flash controller
===============================

.. toctree::
   :maxdepth: 2

   architecture
   interfaces
   registers
   common
   codec_lane
   codec
   buf
   dma
   sched
   rec
   seq
   phy
   axi
   fe
   xor
   copyback
   protection
   integration
   testplan
   testplan_nand
   testplan_codec
   testplan_top
   testplan_xor
