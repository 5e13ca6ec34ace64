==================================
Heuchera-NVMe Firmware Registers
==================================

1. Structure
============

The firmware register block (``hn_fw_regs``) is the APB4 completer of the
firmware map in ``hn_regs_pkg``. It holds the admin command mailbox and the
event FIFO, posts completions, aborts and settings, and runs firmware
transfers, resource commands and queue commands. It is always on. The parts
are listed below.

.. list-table:: Parts
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Content
   * - ``hn_fw_regs``
     - APB access, errors, read data, interrupt, completion, abort, vector
       and acknowledgement posts
   * - ``hn_fw_regs_pkg``
     - Register identifiers and access kinds
   * - ``hn_fw_regs_dec``
     - Address decode of the setup phase to a register and its access kind
   * - ``hn_fw_regs_cfg``
     - Settings registers, their read-back with the function state, and the
       apply channels
   * - ``hn_fw_regs_cmd``
     - Transfer, resource command and queue command registers and sequencers
   * - ``hn_fw_regs_mbox``
     - Mailbox of admin commands
   * - ``hn_fw_regs_evt``
     - Event round robin and event FIFO

The memories are listed below.

.. list-table:: Memories
   :header-rows: 1
   :widths: 25 35 40

   * - Array
     - Size
     - Wrapper
   * - Mailbox
     - 32 x 532
     - One-port RAM
   * - Event FIFO
     - 64 x 27
     - One-read one-write RAM

Both are guarded by pointers and counts in flops, so nothing is swept after
reset.

2. APB access
=============

The setup phase decodes the address, registers the read data, and starts the
RAM read of the mailbox head or the event head when one of those is
addressed. Every access then ends in its first access cycle, two cycles in
all, except a posting write, which holds PREADY low until the cycle after
its receiver has taken the request. The request of a posting write is valid
from the first access cycle until it is taken, and its payload comes from
the held PWDATA and the staged registers. A registered flag marks the
request as taken, so PREADY never follows the ready of another unit in the
same cycle. The posting writes are ``FW_CPL_STATUS``, ``FW_ABORT``,
``FW_COAL_VEC`` and ``FW_CFG_APPLY``. An apply with several bits sends each
group on its own channel, remembers the groups already taken, and ends when
the last is taken. The groups of an apply are registered from PWDATA in the
setup phase, so PREADY does not follow PWDATA either. ``FW_SHN_ACK`` is a one-cycle pulse.

PSLVERR ends, with no change, an access to an undefined address, a write to
a read-only register, a write whose PSTRB is not all ones, a pop of an empty
mailbox or event FIFO, a go while that command is busy, and a transfer go
with a length of 0 or above 128 or an offset that is not a multiple of 4.

No port shows the end of block initialization. The block holds PREADY low
until ``rsc_cmd_ready_i`` has been high once, because the resource manager
takes no command before its free lists are swept.

3. Mailbox and events
=====================

The mailbox takes one admin command per cycle while it has room. An APB
setup phase that reads the head takes the one-port RAM first. A command
accepted in that cycle waits in a hold register and is written in the next
cycle without a head read, and ``mbox_ready_o`` is low while the hold
register is full. The ready therefore depends on the count and the hold
register only, never on the APB inputs. The count and the push interrupt
follow the RAM write. The head registers show the entry read in the setup
phase of the same access, and read 0 when the mailbox was empty then.

Each of the five event sources hands its event to a register of its own.
The register's ready is high while it is empty or while its event is being
pushed, so it follows registered state only and never a source valid. The
FIFO takes one event per cycle from the full registers in round robin,
starting after the source taken last. While the FIFO is full the registers
stay full and every source's ready is low, so no event is lost. An event is
pushed at the earliest in the cycle after its handshake, and the events of
one source stay in order.

``FW_IRQ_STATUS`` bits are set by a mailbox push, an event push, and the end
of a transfer, a resource command or a queue command. A set in the cycle of
a write-1-to-clear wins. ``fw_irq_o`` is the OR of the status bits that are
enabled.

4. Commands
===========

A go latches the staged registers into a request register, so later writes
to the staged registers do not disturb a request in flight. The sequencers
are listed below.

.. list-table:: Command sequencers
   :header-rows: 1
   :widths: 22 78

   * - Command
     - Sequence
   * - Transfer
     - ``fw_xfer`` until taken. Refused if ``fw_xfer_refused_i`` comes with
       ready, else done with the error flag at ``fw_done``.
   * - Resource
     - ``rsc_cmd`` until taken, then done with the reason at ``rsc_rsp``.
       ``FW_RSC_DATA`` is updated by the query ops only.
   * - Queue
     - ``gen_chk`` until taken, the answer one cycle later. A mismatch ends
       with refused. A match sends ``qcmd`` and ends with done and the NVMe
       status at ``qcmd_done``.

A queue command refused here never reaches the queue contexts. A reset that
reclaims the tag after the check fences the function, and the queue contexts
then refuse the command with Invalid Queue Identifier.

5. Settings
===========

The per-function staging registers, the timeout, and the power registers
reset to the values of ``hn_regs_pkg``, with the tag limit at ``NUM_TAGS``.
``timeout_o`` and ``pwr_cfg_o`` follow their registers. The staged groups
reach the units only through ``FW_CFG_APPLY``.

``FW_SLOT_LIMIT`` is one register for every function and needs no apply.
Its fields leave the block as levels straight from the register, as listed
below, so a write reaches the units in the cycle after its access ends.

.. list-table:: Slot limit outputs
   :header-rows: 1
   :widths: 25 30 45

   * - Field
     - Output
     - Receiver
   * - FETCH_FUNC
     - ``cfg_fetch_func_limit_o``
     - Fetch unit
   * - FETCH_SQ
     - ``cfg_fetch_sq_limit_o``
     - Arbiter
   * - READ_FUNC
     - ``cfg_read_func_limit_o``
     - Data mover

6. Not built
============

Everything in the firmware map is built. Op 7 of ``FW_RSC_CMD`` is passed to
the resource manager as the raw code, since ``rsc_op_e`` does not name it.
