==================================
Heuchera-NVMe Host Master Mux
==================================

1. Structure
============

The host master mux (``hn_axi_master_mux``) joins the read sources (SQE
fetch, PRP list reads, data reads) and the write sources (data writes, CQE
writes) onto the one AXI4 master. It is always on. Size is fixed at 32 bytes
and burst at INCR.

2. Read path
============

The three AR sources are granted in round robin after the last source taken,
into a registered output stage. A source is taken only when the stage is
empty, and the address is presented from the stage in the next cycle. A
source's ready therefore never follows ARREADY, and ARs flow at one every
two cycles, far above the rate of 512-byte reads. No more than one address
waits in the stage, so a fence that rises meets at most one accepted read
there. The AW stage works the same way.

R beats pass through one register slice and go to the consumer named by ID
bits 6:5. Every consumer reserves its landing space before its AR, so the
slice drains at once. A consumer that is not ready still holds the slice,
and RREADY then falls.

3. Write path
=============

The two AW sources are granted in round robin into a registered output stage.
Every grant pushes its source into a four-entry FIFO, and W beats are taken
only from the source at the FIFO head until its WLAST, so W follows AW order
and every burst is sent whole. A W beat can reach the master before its AW,
as AXI allows. The FIFO stops AW grants when full. B responses pass through
one register slice and go to the data mover (``MID_DATA``) or the completion
engine (``MID_CPL``).

4. Outstanding transactions
===========================

Responses carry no function, so the mux keeps the function and an
outstanding count of every read and every write ID (128 each, in flops),
written at the AR or AW handshake. Each response with RLAST, and each B, is
registered before the table lookup, and the per-function counter is decreased
a cycle later. ``dma_busy_o`` of a function is high while its read or write
counter is not zero, while its address sits in an output stage, or while its
last response is on its way to the counter. The counters are 8 bits wide.

5. Checks
=========

The fence is the presenting unit's check. A unit may see the fence rise
while its valid is already up, and must then hold the valid until it is
taken. The mux therefore asserts that no AR or AW is presented for a fenced
function in the first cycle of each valid, and not in the cycles after. The
assertions are listed below.

.. list-table:: Assertions
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - Fence
     - First cycle of every AR and AW valid names an unfenced function
   * - Length
     - ARLEN and AWLEN at most 15
   * - 4 KiB
     - No burst crosses a 4 KiB boundary
   * - Response ID
     - Every R and B names an ID with a transaction in flight and a used
       source field
   * - One function per ID
     - An ID in flight is not reissued for another function
   * - Counters
     - No counter wraps or underflows
   * - Write FIFO
     - No overflow or underflow
   * - Handshakes
     - Every valid driven by the mux holds with its payload until ready

6. Not built
============

Every function of the unit is built.
