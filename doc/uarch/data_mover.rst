==================================
Heuchera-NVMe Data Mover
==================================

1. Structure
============

The data mover (``hn_data_mover``) takes segments from the PRP engine into an
input register and keeps one chunk queue per direction. The write path
(``hn_data_mover_wr``) moves buffer data to the host, and the read path
(``hn_data_mover_rd``) moves host data into back-end buffers through the
reorder buffer. Both paths shift data with the same aligner
(``hn_data_mover_align``), which rotates by whole dwords between two
consecutive beats.

Each chunk queue holds 32 chunks and retires them in arrival order. A chunk
record holds the tag, handle, ``from_fw``, status, a count of DMA jobs still
open, a closed flag (last segment seen) and a tag error flag. A chunk retires
when it is closed and has no open job. Retirement loads ``chunk_done`` and,
by ``from_fw``, ``be_done`` or ``fw_done`` in the same cycle, and alternates
between the two queues when both have a finished head.

2. Write path
=============

A segment is split at the 512-byte host window into at most two bursts, so
no burst exceeds 16 beats or crosses 4 KiB. A burst is issued when a write
slot is free and its buffer beats fit in the 32-beat data queue. Issue
reserves the beats, queues one ``buf_rd`` per beat and queues the burst for
AW. Buffer data returns in request order and is always taken.

The AW of a burst is presented once all of its buffer beats have landed, so W
never waits on the back end. The W beats of a burst follow in AW order
through the aligner. A B response frees the slot and closes one job of the
chunk, with ``CHUNK_DATA_ERR`` on an error response.

.. list-table:: Write path resources
   :header-rows: 1
   :widths: 35 15 50

   * - Resource
     - Size
     - Use
   * - Write slots
     - 32
     - One per burst from issue to B, AXI ID ``{MID_DATA, slot}``
   * - Data queue
     - 32 x 256 bits
     - Buffer beats in ``hn_ram_1r1w``, reserved before ``buf_rd``, with two
       read-ahead registers in front of the aligner
   * - Burst queue
     - 4
     - Bursts between issue and AW

3. Read path
============

A segment takes one read slot of 17 rows for its whole life. It is split at
the 512-byte host window into at most two ARs on the slot's ID, so their
beats land in order in rows 0 to 16 of the slot. Row r of slot s is global
row 17s + r of the reorder buffer. Even global rows sit in bank 0 and odd
rows in bank 1, at address (17s + r) / 2. A slot's rows therefore alternate
between the banks.

.. list-table:: Reorder buffer
   :header-rows: 1
   :widths: 35 15 50

   * - Array
     - Size
     - Wrapper
   * - Bank 0
     - 272 x 256
     - ``hn_ram_sp``
   * - Bank 1
     - 272 x 256
     - ``hn_ram_sp``

An R beat is written in the cycle it arrives, and ``r_ready_o`` is always
high. The drain reads the slots in the order their ARs were issued. It reads
the head slot's next row once that row has landed, when the landing beat of
the same cycle uses the other bank and the 4-entry row queue has room. The
aligner turns host-aligned rows into buffer beats with strobes, and each
beat goes out on ``buf_wr``. The slot closes one job of its chunk when its
last buffer beat has been accepted.

4. Pipeline and throughput
==========================

Both directions move one 32-byte beat a cycle. The aligner spends one extra
cycle on a job whose data starts later in the input beat than in the output
beat. A 512-byte chunk at a dword host offset is 17 beats in two bursts.

.. list-table:: Latencies
   :header-rows: 1
   :widths: 55 45

   * - Step
     - Cycles
   * - Segment input register to write burst issue
     - 2
   * - Last buffer beat landed to AW valid
     - 1
   * - Segment input register to AR valid
     - 2
   * - Last row landed to its ``buf_wr`` valid
     - 3 to 4
   * - Last job closed to ``chunk_done`` valid
     - 2

5. Errors, fence and the tag error flag
=======================================

A segment does no DMA when its ``skip`` is not ``CHUNK_OK``, when its
function is fenced as it leaves the input register, or when its tag is
flagged. The chunk then records that status, and a chunk's status is the
first error recorded for it.

The fence is checked again when an AR or AW is first presented. A fenced
write burst is dropped once all of its buffer beats have landed, and its
data is discarded, with ``CHUNK_FENCED``. Waiting for the beats keeps every
buffer read of a chunk ahead of its Transfer done. A fenced read is not issued. The slot then waits only for
the beats of a read already issued and ends with ``CHUNK_FENCED``.

An error response on a data read or write sets the tag error flag of every
chunk of that tag held in either queue, and a new chunk of a tag with a
flagged chunk is flagged and skips its DMA with ``CHUNK_DATA_ERR``. The flag
ends with the tag's last held chunk. It can never reach the next command on
the tag, because that command starts only after every chunk of this one has
retired. Beats of a read slot with an error response are not written to the
buffer unless already presented.

The tag error flag covers chunks that were already past the tracker when the
error happened. A chunk requested after the tracker has recorded the error
arrives with ``skip`` set by the PRP engine and needs no flag.

6. Idle
=======

``idle_o`` is high when the input register and both chunk queues are empty,
no done report waits to leave, no slot is in use, no buffer beat is reserved
or queued, and the aligners hold nothing.

7. Not built
============

A chunk that the tracker forwarded before the error was recorded, and that
reaches the data mover after every earlier chunk of the tag has retired, is
not flagged and does its DMA. The window is the few cycles between the
retirement of the failing chunk and the tracker taking its ``chunk_done``,
plus the PRP engine's pipeline.
