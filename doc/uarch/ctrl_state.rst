==================================
Heuchera-NVMe Controller State
==================================

1. Structure
============

``hn_ctrl_state`` is always on and keeps one state machine per function in
flops, next to flags for CSTS, the fence, shutdown, the online state, the
kind of reset in progress and the jobs waiting for the sequencer. Every
action that uses a shared channel (``qctl``, ``msix_reset``, ``regs_reset``,
``pf_alloc_apply`` and the firmware event) goes through one sequencer, which
serves one function at a time in round robin order. Admin queue creation
waits in a single creation register.

The function states are listed below.

.. list-table:: Function states
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - ``FS_IDLE``
     - Not enabled, or an enable was ignored because the secondary is offline
   * - ``FS_ENABLING``
     - Admin queue creation is waiting or in the sequencer
   * - ``FS_ACTIVE``
     - Enabled. CSTS.RDY is 1, or CSTS.CFS is 1 after a failed enable.
   * - ``FS_QUIESCE``
     - Fenced, waiting for the busy levels to fall
   * - ``FS_CLEAR``
     - Quiet, waiting for the sequencer to clear the function

2. Sequences
============

A CC write that clears CC.EN while ``en_q`` is 1 starts a controller reset
in ``FS_IDLE``, ``FS_ENABLING`` and ``FS_ACTIVE`` alike. ``FS_IDLE`` with
``en_q`` set follows a secondary offline, which keeps CC, and an enable
ignored while the secondary was offline. A creation still waiting in
``FS_ENABLING`` is cancelled by the reset.

An enable whose CC.CSS, CC.MPS, CC.AMS, AQA.ASQS or AQA.ACQS is not
supported sets CSTS.CFS at once. Otherwise the sequencer issues
``QCTL_CREATE_ADMIN`` and sets CSTS.RDY on success, followed by
``EVT_CC_ENABLE``, or CSTS.CFS on failure.

A reset raises the fence in the cycle it starts and samples ``trk_busy`` and
``dma_busy`` only after 7 fenced cycles, so that work already in flight
toward a holder has raised its level. Once both are low the function enters
``FS_CLEAR``. The sequencer then runs the steps below for that function.

.. list-table:: Clear steps
   :header-rows: 1
   :widths: 10 90

   * - Step
     - Action
   * - 1
     - ``pf_alloc_apply`` pulse, for an FLR of function 0 only
   * - 2
     - ``QCTL_CLEAR_FUNC`` and its done
   * - 3
     - ``msix_reset`` handshake
   * - 4
     - ``regs_reset`` handshake, for an FLR only
   * - 5
     - Fence, CSTS.RDY, CSTS.CFS and CSTS.SHST drop together, ``flr_done_o``
       or ``online_done_o`` pulses, and ``EVT_RESET_DONE`` is posted

A shutdown sets CSTS.SHST to 01b and clears ``func_fetch_en`` in the cycle
after the CC write. After the settling cycles the function waits for
``trk_drain_busy`` and ``dma_busy`` low, then posts ``EVT_SHUTDOWN`` with
CC.SHN, and CSTS.SHST becomes 10b at ``shn_ack``.

The events and their info fields are listed below.

.. list-table:: Events
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Posted
   * - ``EVT_CC_ENABLE``
     - When CSTS.RDY becomes 1, info 0
   * - ``EVT_CC_DISABLE``
     - At the start of a controller reset, info 0
   * - ``EVT_FLR``
     - At the start of an FLR, or when an FLR joins a reset, info 0
   * - ``EVT_SHUTDOWN``
     - When the shutdown drain ends, info CC.SHN
   * - ``EVT_RESET_DONE``
     - At the end of a reset, info 0 (controller), 1 (FLR) or 2 (offline)

3. Deferred CC writes
=====================

``cc_evt_ready_o`` is always high, so the register decode never waits on
this unit and the host slave keeps serving every function. A CC event is
deferred when its function is busy (fenced, an FLR pending, or served by the
sequencer), or when it raises EN while the creation register holds another
function's creation. A deferred event only sets the function's bit in
``defer_q``. An applied event of the function clears the bit, and so does
the ``regs_reset`` handshake of an FLR, which discards the writes made before
the register reset.

The replay register picks the lowest function whose bit is set and which is
no longer busy, while the creation register is empty. It presents the
function on ``cc_replay`` until the register decode takes it, and waits for
the next CC event, which is the replay because the write path of the
register decode is serial. The register decode reads the function's row and
sends it as a CC event with the current CC, AQA, ASQ and ACQ. The event is
applied like a host write, or deferred again if the function has become
busy meanwhile. Since the row holds the last write, the last write wins.

The replay port is listed below.

.. list-table:: Replay port
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Dir
     - Meaning
   * - ``cc_replay_func_o``
     - out
     - Function whose row is to be sent again
   * - ``cc_replay_valid_o``
     - out
     - Replay requested, held until ready
   * - ``cc_replay_ready_i``
     - in
     - The write engine of the register decode is idle and takes it

4. Memories
===========

The unit holds no RAM. Each function keeps about 26 bits of state in flops.

5. Ordering and collisions
==========================

The outcomes below hold inside the unit.

.. list-table:: Collisions
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - CC write for a function that is being reset or served by the
       sequencer
     - Taken at once and deferred. The row is replayed when the reset or step
       ends.
   * - Online request for a function that is being reset or served by the
       sequencer
     - Held with ready low until the reset or step ends
   * - Enable while another creation is waiting
     - Taken at once and deferred until the creation register is free
   * - FLR of a function with a deferred CC write
     - The write is dropped at the register reset. A write taken after it is
       replayed when the FLR ends.
   * - FLR during a controller reset or offline that is not yet in the
       sequencer
     - Joins it. The reset ends as an FLR with one ``flr_done_o`` pulse.
   * - FLR while the sequencer clears the function
     - Runs as a new reset after the current one ends
   * - CC.EN cleared while creation waits
     - The creation is cancelled and a controller reset runs
   * - Several functions quiet at once
     - Cleared one after another in round robin order. Their quiesce waits run
       in parallel.

6. Not built
============

A primary controller-level reset does not reset or take offline the
secondaries. Only one online or offline request is outstanding at a time.
