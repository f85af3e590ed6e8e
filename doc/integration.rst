Integration
===========

Tops
----

``idn_top_datacenter`` and ``idn_top_boot`` are the shipped tops, each a thin wrapper with
flat ports around ``idn_top_flat``, which declares the configuration's struct types with
``IDN_TYPEDEFS`` and instantiates ``idn_top``. An SoC that prefers struct ports instantiates
``idn_top`` directly with the types of ``IDN_TYPEDEFS(CFG)``.

Ports
-----

============================  ===========  ==================================================
Port group                    Clock        Notes
============================  ===========  ==================================================
``clk_host_i``                             500 MHz in the reference flow
``rst_host_ni``               async        active low; released synchronously inside
``clk_core_i``                             400 MHz in the reference flow
``rst_core_ni``               async        active low; released synchronously inside
``m_axi_*``                   clk_host     AXI4 master: INCR bursts of the full bus width,
                                           never across 4 KiB, up to 32 reads and 16 writes
                                           outstanding on distinct IDs
``apb_*``                     clk_host     APB4 slave, 16-bit address, 32-bit data
``phy_*_o``, ``phy_*_i``      clk_core     one NAND PHY interface per channel, see the
                                           interface chapter; ``phy_rb_n_i`` is asynchronous
``irq_cpl_o``, ``irq_err_o``  clk_host     levels, synchronized inside
============================  ===========  ==================================================

The two clocks are asynchronous to each other. Every crossing is inside the block: the AXI
bridge (asynchronous FIFOs with Gray pointers), the APB bridge (handshake synchronizers),
the interrupt synchronizers and the R/B# synchronizers. Constraints treat the clocks as
asynchronous groups; the synchronizer first stages need no further exception.

File lists
----------

``rtl/rtl.f`` lists every RTL source in compile order (paths relative to the repository
root, include directory ``rtl/common``); ``rtl/top/top.f`` adds the tops. Each unit folder
has its own list. The define ``SYNTHESIS`` removes the assertions; ``IDN_ASAP7_MACROS``
maps RAM arrays over 4,096 bits to the ASAP7 platform macros.
