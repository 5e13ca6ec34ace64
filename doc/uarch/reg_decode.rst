==================================
Heuchera-NVMe Register Decode
==================================

1. Structure
============

``hn_reg_decode`` is the always-on AXI4 slave of the host BARs. It splits into
a write path, a read engine, the function register RAM and a single request
port toward the MSI-X unit. Every beat of a burst is reduced to the qword that
holds its address, and beat addresses advance as INCR for every burst type, so
FIXED and WRAP bursts are treated as INCR.

The unit is built from the modules below. The register row type
``regs_row_t`` is defined in ``hn_pkg`` because it crosses from the RAM to the
write path.

.. list-table:: Parts
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Content
   * - ``hn_reg_decode``
     - Initialization sweep, function register RAM and its port arbiter,
       register read data, and the parts below
   * - ``hn_reg_decode_write``
     - Write address FIFO, beat FIFO, B FIFO and write engine, with the
       doorbell and register address classification
   * - ``hn_reg_decode_read``
     - Read engine
   * - ``hn_reg_decode_msix``
     - MSI-X BAR request port and FLR sweep

The blocks of the unit are listed below.

.. list-table:: Blocks
   :header-rows: 1
   :widths: 26 74

   * - Block
     - Function
   * - Write address FIFO
     - Two entries of ID, address, length, size and AxUSER, in ``hn_fifo``
       with its bypass. An address that arrives at an empty FIFO is used by
       its first W beat in the same cycle.
   * - Beat FIFO
     - Two entries (``hn_fifo``), each one qword with its strobes, kind
       (doorbell, register, MSI-X or undefined) and the doorbell dword mask.
       Only dwords that start a doorbell at the stride of ``DSTRD`` are in
       the mask.
   * - Write engine
     - Sends doorbells, performs register read-modify-write, forwards MSI-X
       writes, holds B until each access has taken effect, and replays a
       function's CC row on request of the controller state.
   * - B FIFO
     - Four write IDs (``hn_fifo``). All responses are OKAY.
   * - Read engine
     - One read burst at a time, one qword per beat, placed at its byte lanes.
   * - FLR sweep
     - Resets the function register row and every MSI-X table entry the
       function can hold.

2. Pipeline
===========

A doorbell write is accepted in the cycle its AW and W handshakes complete,
at one per cycle, and ``db_wake_o`` pulses in the AW handshake cycle. The
latencies below are counted from the last handshake of the access with no
backpressure.

.. list-table:: Latencies
   :header-rows: 1
   :widths: 50 50

   * - Access
     - Cycles
   * - Doorbell write to ``db_valid_o``
     - 2
   * - Register write to ``s_axi_bvalid_o``
     - 5
   * - CC write that changes EN or SHN to ``cc_evt_valid_o``
     - 5, B follows in the next cycle, because ``cc_evt`` is always taken
   * - CC replay, from the ``cc_replay`` handshake to ``cc_evt_valid_o``
     - 3, with no beat consumed and no B
   * - Register read to ``s_axi_rvalid_o``
     - 5
   * - MSI-X BAR access
     - 4 plus the MSI-X unit response time

A replay is taken only while the write engine is idle, and goes ahead of
the beat at the head of the beat FIFO. The engine reads the function's row
(``WR_RP_RD``), loads the CC event from it (``WR_RP_LOAD``) and presents it in
``WR_CC_EVT`` like the event of a host write. The row is not written, so an
FLR row reset may fall between the read and the event. The controller state
then defers the event, because the function is busy.

A beat that holds two doorbells (an 8-byte write to an SQ tail and CQ head
pair) issues the SQ tail first and takes two cycles. A beat whose doorbell
dword has some but not all strobes set is dropped without a doorbell.

3. Memories
===========

The function register RAM is one ``hn_ram_sp`` of ``NUM_FUNC`` rows of 152
bits. A row holds CC bits 23:0, AQA.ASQS, AQA.ACQS and address bits 63:12 of
ASQ and ACQ. After block reset a sweep writes every row to zero in
``NUM_FUNC`` cycles, and the AW, W and AR readies and ``regs_reset_ready_o``
stay low until it ends. The single port is granted in the order sweep, FLR
row, write engine, read engine.

4. Ordering and collisions
==========================

The outcomes below hold inside the unit.

.. list-table:: Collisions
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Read arrives while writes are in flight
     - AWREADY falls until the write path drains, then the read is accepted.
       A read therefore reflects every write accepted before it.
   * - Two writes to one register row
     - Served in AW order, each read-modify-write completes before the next.
   * - FLR row reset against a host register write
     - The reset row is never written between the read and write back of a
       host access. A host write accepted after the reset sees the reset row.
   * - CC write while the function is being reset
     - ``cc_evt`` is taken at once and B follows. The controller state defers
       the change and requests a replay of the row when the reset ends.
   * - Replay request while a beat waits
     - The replay goes first. The beat waits for its 4 cycles, longer only
       while the FLR row reset holds the RAM port.
   * - MSI-X reads and writes
     - One request is outstanding toward the MSI-X unit. The FLR sweep and
       the host requests take turns, and reads and writes take turns among
       the host requests.
   * - Host MSI-X write to the function under FLR sweep
     - Answered OKAY without a request and dropped, from the start of the
       sweep until the FLR row reset.

An FLR sweep writes two qwords per vector (address 0, then data 0 with the
mask set) for vectors 0 to 63 of a secondary and 0 to 1023 of the primary.
Entries the function does not hold are dropped by the MSI-X unit. A request
holds the port for 8 cycles when the function holds the vector and for 5
when it does not, one cycle more when the VI lookup waits behind a queue
lookup. The sweep therefore takes about 650 cycles for a secondary and
10,300 for the primary, plus the host requests that take their turns.

A host write to the table of the function under sweep is answered at the
port and dropped, because the sweep may already have passed its entry and
every entry must read the reset state when the reset ends. The drop lasts
until the FLR row reset, so a write accepted after the row reset takes
effect like a register write. Host reads of that table are served in turn
and return the entry as it stands, which is the reset state once the sweep
has passed it.

5. Waits caused by a function reset
===================================

A reset of one function holds the host slave of other functions only for
the bounded waits below. Every other step of a reset leaves the write and
read paths alone. Doorbells of a function in reset are passed on and dropped
by the queue context unit without a wait.

.. list-table:: Waits of the host slave during a function reset
   :header-rows: 1
   :widths: 30 70

   * - Source
     - Wait
   * - FLR sweep
     - A host MSI-X request waits for at most three requests ahead of its
       own: two sweep requests and one host request of the other engine.
       With 8 cycles a request, 9 when the VI lookup waits, this is at most
       27 cycles. ``a_wr_sweeps_bound`` and ``a_rd_sweeps_bound`` check
       the two sweep grants, and ``a_fr_hosts_bound`` that the sweep waits
       for at most one host request.
   * - FLR row reset
     - One cycle of the RAM port, taken between two read-modify-writes.
   * - Deferred CC write
     - None at the write, because ``cc_evt`` is always taken. The replay
       at the end of the reset takes the write engine for 3 cycles.
   * - Pending-bit clear in the MSI-X unit (step 5 of the reset)
     - The clear and the BAR requests take turns, so each BAR request waits
       for at most one step of the clear, 2 cycles or 3 when its VI lookup
       waits. The total wait of a host MSI-X access is given in section 4
       of the interface specification. The clear ends before ``msix_reset``
       is acknowledged, so it never runs beside the FLR sweep.

A write path that waits for an MSI-X request also holds the register and
doorbell writes behind it, because writes take effect in AW order, and
reads, because AR waits for an empty write path.

6. Not built
============

A doorbell dword with partial strobes is dropped without the Invalid Doorbell
Write Value event, because ``db_req_t`` has no field to carry it to the queue
context unit. The path from ``s_axi_awvalid_i`` to ``s_axi_wready_o`` is
combinational through the empty-FIFO bypass.
