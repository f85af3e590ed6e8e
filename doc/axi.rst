AXI bridge and AXI master
=========================

The host side of the block is one AXI4 master port in the host clock domain. The AXI master
(``idn_axi_master``, core clock) serves the memory clients of the specification's interface
chapter and drives the core side of the clock-domain bridge (``idn_axi_bridge``), whose host
half holds only FIFO write and read sides.

Clock-domain bridge
-------------------

One asynchronous FIFO (``idn_fifo_async``, Gray pointers through two-flop synchronizers)
per channel: AW, W and AR from the core to the host clock, B and R back. The bridge adds no
ordering, splitting or ID change; each channel's payload crosses as one vector. W and R
(577 and 520 bits per entry at 512 bits, 16 entries) keep their entries in the two-clock RAM
wrapper (``idn_ram_2clk``, the FIFO's ``USE_RAM`` option), AW, AR and B in flops; the RAM
option has the same latency and the same full and empty behaviour as the flop storage
(common cells chapter). An integrator maps the wrapper to a dual-clock macro; the ASAP7
platform has none, so there the wrapper stays a flop array.

======  =====  ==============================================================================
FIFO    Depth  Reason
======  =====  ==============================================================================
W, R    16     The pointer round trip is about four cycles of each clock (two synchronizer
               flops, the registered pointer and the registered full or empty flag), under
               ten host cycles; 16 entries keep a burst streaming at one beat per cycle of
               the slower clock.
AW, AR  8      One address per burst; the shortest burst (one beat) is rare on these paths
               and the AXI master's outstanding limits (32 reads, 16 writes) are kept by its
               ID pools, not by the bridge.
B       8      One response per write burst; the master takes B every cycle it can.
======  =====  ==============================================================================

Both resets are asserted together and released in their own domains. The host port carries
handshake-stability assertions on all five channels; the FIFOs check their own sides.

AXI master
----------

Structure:

* ``idn_axi_split`` (one for AR, one for AW): round-robin arbiter over the clients, the
  current request register, the burst splitter, the ID pool and the registered address
  output.
* ``idn_axi_rresp``: read ID table, read request records, R routing into a two-entry output
  FIFO per client.
* ``idn_axi_wpath``: write-order FIFO and W multiplexer, write request records, B collection
  and a two-entry response FIFO per client.

Splitting
~~~~~~~~~

A request names a bus-aligned address and 1 to ``4096 / (AXI_DW/8)`` beats. Each cycle the
splitter issues one burst from the current request: ``min(beats left, beats to the next
4 KiB boundary, 256)`` beats, INCR, full bus width. The next address is either the start of
the next 4 KiB page (the page increment is computed in parallel with the burst size) or the
same page plus the burst; so no full-width add sits on the path. A new request is accepted in
the cycle the previous one issues its last burst: one address per cycle is sustained. A
request crosses at most one 4 KiB boundary; at 64 bits the 256-beat limit can add a third
burst.

ID pools
~~~~~~~~

Reads use IDs ``0 .. AXI_MAX_RD-1`` (32), writes ``0 .. AXI_MAX_WR-1`` (16). A free bit per
ID; a burst takes the lowest free ID (a priority encoder over the registered free vector) and
returns it on its RLAST or its B. Every outstanding burst therefore has its own ID, and the
pool size is the outstanding limit.

Read data
~~~~~~~~~

Per ID the table holds the client, the context, the beat index of the next beat within the
request and the request record. The record (one per accepted request, ``AXI_MAX_RD`` of them)
counts the beats not yet delivered. An R beat is registered, looked up by its ID and pushed
into its client's FIFO as ``mem_rdat_t`` with the beat index, ``err`` for SLVERR or DECERR,
and ``last`` when it is the request's final beat to be delivered. Beats of one burst arrive in
order (AXI ordering per ID); the bursts of a split request carry different IDs, so the slave
may answer them in either order. The beat index is always exact, so a client places data by
index; ``last`` marks the completion of the request. ``r_ready`` depends only on registered
state and the output FIFO's registered ready, so it has no path from the client's ready.

Write data and responses
~~~~~~~~~~~~~~~~~~~~~~~~

A write request owns a record (client, context, bursts outstanding, all bursts issued,
error OR) from acceptance to its last B. Each issued burst enters the write-order FIFO
(client, beats, last burst of the request); the W multiplexer takes the client at the FIFO
head, one beat per cycle, with WLAST at each burst end, so the data of a request follows its
AWs in order and bursts of consecutive requests follow each other without a bubble. B is
registered, its ID names the record; when the last outstanding burst of a request whose
bursts are all issued answers, one ``mem_wrsp_t`` (``err`` = OR over its bursts) enters the
client's response FIFO and the record is freed. A same-cycle issue of another burst of the
same record keeps it open.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

Request to AR/AW valid 2 cycles; R to client 2 cycles; client W beat to AXI 1 cycle; B to
client response 2 cycles. Measured with ``tb_idn_axi_master +test=tput`` (whole-page reads,
then writes, no back-pressure, 4-cycle slave latency): R 1.000 and W 1.000 beats per cycle in
both configurations. Through the bridge (``tb_idn_axi_bridge +test=tput``, host 2.0 ns, core
2.5 ns): 0.800 beats per host cycle on R and W, the core clock's full rate.

Assertions
~~~~~~~~~~

Handshake stability of every client port (requests and write data in, read data and write
responses out), of AR, AW and W (outputs) and R and B (inputs), and in the bridge of the
host port and of B and R on the core port;
no ID issued while outstanding and none freed while free; outstanding reads and writes within
the pools; every burst within 4 KiB and at most 256 beats; R and B only for outstanding IDs;
records busy when used; WLAST where the client's last beat ends its last burst; request
addresses aligned and lengths in range.

Tests
~~~~~

``tb_idn_axi_master`` (slave model with random latency and ready on all channels, R beats of
different IDs interleaved, B out of order, error pages answering SLVERR or DECERR; two read
and two write clients checking every beat against the model memory, each beat index once and
in burst order, ``last``, ``err``, write responses and the final memory image; reference
burst counts from an independent implementation of the split rule): ``axi_master_rand``
(with a reset under traffic), ``axi_master_pool`` (300-cycle latency: the pools reach
exactly 32 and 16 outstanding), ``axi_master_split``, ``axi_master_tput``.
``tb_idn_axi_bridge`` (the master and the bridge, slave model on the host clock):
``axi_bridge_rand`` (both resets under traffic), ``axi_bridge_tput``. All in both
configurations.
