==================================
Heuchera-NVMe Host Master Mux
==================================

1. Structure
============

The host master mux (``hn_axi_master_mux``) joins the read sources (SQE
fetch, PRP list reads, data reads) and the write sources (data writes, CQE
writes) onto the one AXI4 master. It is always on. Size is fixed at 32 bytes
and burst at INCR.

The unit is built from the three blocks below, which meet only in the top
module.

.. list-table:: Blocks
   :header-rows: 1
   :widths: 32 68

   * - Module
     - Function
   * - ``hn_axi_master_mux_rd``
     - AR arbitration and port stage, R slice and routing, local read
       answers (sections 2 and 3)
   * - ``hn_axi_master_mux_wr``
     - AW arbitration and port stage, write order FIFO (``hn_fifo``), W
       steering, B slice and routing, local write answers (sections 3
       and 4)
   * - ``hn_axi_master_mux_outst``
     - ID tables, outstanding counters and ``dma_busy_o`` (section 5)
   * - ``hn_axi_master_mux_fence``
     - Unit and port fence assertions of one address channel (section 6),
       in simulation only

2. Read path
============

The three AR sources are granted in round robin after the last source taken,
into a registered output stage. A source is taken only when the stage is
empty, and the address is presented from the stage in the next cycle. A
source's ready therefore never follows ARREADY, and ARs flow at one every
two cycles, far above the rate of 512-byte reads. The AW stage works the
same way.

R beats pass through one register slice and go to the consumer named by ID
bits 6:5. RREADY is gated by a register that is low in reset and rises on the
first clock edge after it, so no beat is taken in reset or in the first
cycle after it. The host's ports are reset with the block (interface
specification, section 11.1), so no response of an earlier transaction can
arrive later. BREADY is gated in the same way. Every consumer reserves its landing space before its AR, so the
slice drains at once. A consumer that is not ready still holds the slice,
and RREADY then falls.

3. Fence
========

The fence is checked where a request moves into its port stage. A request
of a fenced function is still accepted from its unit, so no unit ever has to
withdraw a presented valid, but it does not enter the port stage and the mux
answers it itself. The only address of a fenced function that can reach the
host is the one that was already in the port stage when the fence rose.

A fenced read is answered with ARLEN + 1 beats with RRESP = SLVERR, zero data
and the request's ID, with RLAST on the last beat. The beats are loaded into
the R slice between host bursts, at one a cycle as the unit takes them, and
RREADY is low while they are loaded. A fenced write takes a place in the
write order FIFO like any other. When it reaches the head, its W beats are
taken from the unit and dropped, and after WLAST the mux loads one B with
BRESP = SLVERR and the request's ID into the B slice. BREADY is low in that
cycle.

One local read and one local write answer can be in progress at a time.
While one is, the mux accepts no further address on that side, which holds
every unit for at most the length of one burst. The units treat an error
response of a fenced function as a drop, as listed below.

.. list-table:: Error responses under the fence
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Action
   * - SQ fetch
     - Drops the read's SQEs and gives back their reservations. Neither
       ``fatal`` nor ``EVT_SQE_FETCH_ERROR`` is raised when the function was
       fenced at the error beat.
   * - Completion engine
     - Frees the tag. Neither ``fatal`` nor ``EVT_CQE_WRITE_ERROR`` is
       raised when the function is fenced at the B response.
   * - PRP engine, data mover
     - End the chunk with the error flag, as for any host error.

4. Write path
=============

The two AW sources are granted in round robin into a registered output stage.
Every grant pushes its source into a four-entry FIFO, and W beats are taken
only from the source at the FIFO head until its WLAST, so W follows AW order
and every burst is sent whole. A W beat can reach the master before its AW,
as AXI allows. The FIFO stops AW grants when full. B responses pass through
one register slice and go to the data mover (``MID_DATA``) or the completion
engine (``MID_CPL``).

5. Outstanding transactions
===========================

Responses carry no function, so the mux keeps the function and an
outstanding count of every read and every write ID (128 each, in flops),
written at the AR or AW handshake. Each response with RLAST, and each B, is
registered before the table lookup, and the per-function counter is decreased
a cycle later. ``dma_busy_o`` of a function is high while its read or write
counter is not zero, while its address sits in an output stage, while its
last response is on its way to the counter, or while a local answer of the
function has not yet been taken by its unit. The counters are 8 bits wide.

6. Checks
==========

Units still check the fence when they first present a request, and may hold
the valid after the fence rises. The mux asserts the unit rule on the first
cycle of each valid and its own rule at the port. The assertions are listed
below.

.. list-table:: Assertions
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - Unit fence
     - First cycle of every unit AR and AW valid names an unfenced function
   * - Port fence
     - An address enters the port stage only in a cycle in which its
       function is not fenced, so a fenced function at the port handshake
       was already in the stage when the fence rose
   * - Local answers
     - One local read and one local write at a time, local beats only
       between host bursts, ``dma_busy`` high for the function while its
       answer is pending, and no dropped W beat at the port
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
   * - Readies in reset
     - RREADY and BREADY are low while ``rst_ni`` is low and in the first
       cycle after it rises. These two assertions are not disabled in reset.

7. Not built
============

Every function of the unit is built.
