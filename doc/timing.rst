==================================
Heuchera-NVMe Timing
==================================

1. Method
=========

Each front and fetch unit is synthesized alone for the large build (the
default parameters of every unit) at the ASAP7 slow corner, with the clock
of 2,600 ps and the port budgets of ``syn/constraints.sdc``. The command is
the synthesis script of the flow with the unit as the top, run from the
repository with ``HN_ROOT`` and ``FLOW_HOME`` set:

.. code-block:: sh

   bash tools/synth.sh hn_sq_arbiter build/synth/hn_sq_arbiter

The whole design is synthesized with ``make synth``. The script writes
``estimate.rpt``, the latest paths behind the estimate of each kind (from a
port or a register, to a port or a register), and ``timing.rpt``.

Two slacks are given for every run. The estimate slack is the one that
synthesis reports at the end of its run, with the wires, the clock tree and
the buffers that layout adds. The netlist slack is the worst path of
``timing.rpt``, which the script times on the netlist as written, with ideal
clocks and no buffering of wide nets. It is lower wherever one net drives
hundreds of pins, and it is given to show those nets, not as the sign-off
figure. Flops are the register cells of the netlist. In sections 2 to 4
macros are not counted as cells or flops. In sections 5 and 6 the cells are
the count that synthesis reports, which includes the macros, and the macros
are also given on their own.

After the changes every unit meets 2,600 ps alone by the estimate. The
consumed head read of ``hn_sq_fetch``, which missed the generic port budgets
by 97 ps while it was combinational, is now registered in the fetch unit,
and the unit alone meets the clock with 50 ps to spare. The whole design meets the clock by the estimate
of ``make synth`` in its last run, with 79 ps to spare (section 6.2).

2. Results before the changes
=============================

The table below gives each unit as it stood before the timing work.

.. list-table:: Units before the changes
   :header-rows: 1
   :widths: 22 12 10 12 12 32

   * - Unit
     - Cells
     - Flops
     - Estimate slack (ps)
     - Netlist slack (ps)
     - Latest path by the estimate
   * - ``hn_reg_decode``
     - 5,366
     - 1,353
     - 157
     - 238
     - ``s_arvalid_i`` to ``db_wake_o``
   * - ``hn_ctrl_state``
     - 10,278
     - 1,901
     - 8
     - 41
     - ``cc_evt_i`` to ``cc_evt_ready_o``
   * - ``hn_msix``
     - 13,524
     - 2,141
     - 29
     - -81
     - ``func_fence_i`` to ``msg_valid_o``
   * - ``hn_resource_mgr``
     - 9,676
     - 1,672
     - 69
     - -265
     - ``vq_req_i`` to the enable of a map macro
   * - ``hn_queue_ctx``
     - 29,305
     - 4,958
     - 13
     - 169
     - Job register to ``vq_req_o``
   * - ``hn_fw_regs``
     - 12,213
     - 3,118
     - 0 (missed)
     - 38
     - ``paddr_i`` to ``mbox_ready_o``
   * - ``hn_sq_arbiter``
     - 129,260
     - 30,306
     - 17
     - -477
     - Static RAM read to the stage two slot state
   * - ``hn_sq_fetch``
     - 30,613
     - 8,861
     - -97
     - -17
     - ``chead_rd_slot_i`` to ``chead_rd_o``
   * - ``hn_axi_master_mux``
     - 12,252
     - 3,040
     - 0
     - 105
     - ``m_awready_i`` to ``dm_aw_ready_o``
   * - ``hn_power_mgr``
     - 9,975
     - 2,573
     - 4
     - 44
     - Time counter to the expiry register

Synthesis reported ``hn_fw_regs`` as missing the clock by 0 ps, which is a
miss of under 1 ps.

3. Changes
==========

The changes below were made. Each keeps the behaviour of every channel,
apart from wait cycles that its handshake allows.

.. list-table:: Changes
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Change
   * - ``hn_sq_arbiter``
     - The tail and fetch head of every slot moved from flops into one
       1R1W slot RAM with the size and qid, 514 x 46. Stage one reads the
       row, stage two writes it back, and a row written in the cycle of a
       read of the same slot is forwarded from a register. Only the
       function, class, valid, dead and listed bits stay in flops, because a
       function clear changes every slot of the function in one cycle. The
       size and qid are now written by the create in stage two, not at the
       context event, so the RAM has one writer. The slot RAM takes the
       macros of the former static RAM, so the macro count is unchanged.
   * - ``hn_sq_arbiter_select``
     - The class rotations used a modulo of a signal. They now wrap with a
       compare and a subtraction.
   * - ``hn_fw_regs_mbox``
     - ``mbox_ready_o`` depended on the APB address decode through the
       head read that takes the one-port RAM. A command accepted in the
       cycle of a head read now waits in a hold register and is written in
       the next cycle, so the ready comes from the count and the hold flag
       only. This costs 533 flops.
   * - ``hn_fw_regs``
     - PRDATA and PREADY followed the readies of the units that take the
       posting writes, and the tracker's completion ready follows
       ``be_cpl_valid_i`` in the same cycle. A registered flag now records
       that a posting request was taken, and the write ends in the next
       cycle, one cycle later than before. PRDATA is gated with the access,
       the read and the decode error only, which gives the same value
       because a read never waits and never takes a dynamic error. An
       assertion checks that a read never waits.
   * - ``hn_axi_master_mux``
     - A source is taken only into an empty AR or AW output stage, so the
       source readies no longer follow ARREADY and AWREADY. The address
       still leaves the stage in the cycle after it is taken, and one
       address can pass every two cycles. Two-entry stages were tried
       first, but they let a second accepted read wait in the mux while a
       function reset starts, and the reset tests then saw more reads start
       late in the reset.

The consumed head read of ``hn_sq_fetch`` was combinational in this round.
It was registered later, with one more cycle taken by the completion
engine's pipeline (``doc/internal_channels.rst``).

4. Results after the changes
============================

The table below gives the units whose RTL changed. The other units are as
in section 2.

.. list-table:: Changed units after the changes
   :header-rows: 1
   :widths: 22 12 10 12 12 32

   * - Unit
     - Cells
     - Flops
     - Estimate slack (ps)
     - Netlist slack (ps)
     - Latest path by the estimate
   * - ``hn_sq_arbiter``
     - 87,323
     - 18,039
     - 4
     - -340
     - Slot RAM read through the burst size to the stage one flags
   * - ``hn_fw_regs``
     - 13,758
     - 3,652
     - 2
     - -499
     - ``evt_valid_i`` to ``evt_ready_o``
   * - ``hn_axi_master_mux``
     - 12,321
     - 3,040
     - 7
     - 73
     - ``fetch_ar_valid_i`` to ``dm_ar_ready_o``

The arbiter lost 32% of its cells and 40% of its flops. Its estimate slack
fell from 17 ps to 4 ps, because the pointers now come from the RAM output
instead of a register. The netlist slack of ``hn_fw_regs`` is set by the
mailbox count, whose update depends on the APB decode through the head read,
and by an unbuffered net of the decode. The estimate meets it.

The consumed head read of ``hn_sq_fetch`` still misses the port budgets by
97 ps. Those budgets give 40% of the period to the input and 40% to the
output, which leaves 470 ps for a 514-to-1 selection. Inside the block the
completion engine drives ``chead_rd_slot_i`` from a register and registers
``chead_rd_o``, so the path has the whole period there. No timing exception
is set for it.

5. Second round
===============

5.1 Changes
-----------

A second round cut the paths that the whole-design run still showed in the
front units, and moved shared structure into common modules. The changes
are listed below. Each keeps the behaviour of every channel, apart from wait
cycles that its handshake allows.

.. list-table:: Changes of the second round
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Change
   * - ``hn_sq_arbiter``
     - Flags written by stage two to the slot that stage one reads, and a
       function clear in stage two, are registered and applied when the
       next operation reaches stage two, as the slot row already was. A pop
       of an empty list waits one cycle while stage two holds a tail event,
       because that event may push onto the list, and tail events wait with
       it. The pop formerly took the pushed slot from stage two as its head.
       No result computed from the slot RAM now reaches the stage one read.
   * - ``hn_fw_regs_evt``
     - Each event source hands its event to a holding register of its own.
       The source's ready follows that register and the push from it, so
       ``evt_valid_i`` no longer reaches ``evt_ready_o`` through the round
       robin. A source can still post one event a cycle.
   * - ``hn_fw_regs``
     - The groups of an ``FW_CFG_APPLY`` write are registered from PWDATA
       in the APB setup phase, so PREADY no longer follows PWDATA.
   * - ``hn_msix``
     - The message queue is an ``hn_fifo`` followed by a port register that
       drives the message port. A message of a fenced function is dropped
       at the FIFO head, or in the port register while it is not yet shown.
       The message valid no longer follows the FIFO read and the fence
       level of the head's function. A message reaches the port one cycle
       later than before.
   * - ``hn_reg_decode``, ``hn_axi_master_mux``
     - Structure only. The decode's AW, beat and B queues and the mux's
       write order FIFO are ``hn_fifo`` instances, and the mux is split into
       read, write and outstanding-count blocks.
   * - ``hn_ram_sp``, ``hn_ram_1r1w``
     - Structure only. Both wrappers take their address split, row enables
       and read hold from ``hn_ram_tiles``.

5.2 Results
-----------

The table below gives the units changed in the second round, each
synthesized alone as in section 1 with ``tools/synth.sh``.

.. list-table:: Units after the second round
   :header-rows: 1
   :widths: 22 12 10 12 12 32

   * - Unit
     - Cells
     - Flops
     - Estimate slack (ps)
     - Netlist slack (ps)
     - Latest path by the estimate
   * - ``hn_sq_arbiter``
     - 85,426
     - 18,062
     - 6
     - -298
     - Pop request through the list head and the slot flag read to stage
       one
   * - ``hn_fw_regs``
     - 14,211
     - 3,796
     - 57
     - -506
     - ``pwrite_i`` to ``pready_o``
   * - ``hn_msix``
     - 13,001
     - 2,244
     - 22
     - 5
     - ``vec_i`` to the pending summary register
   * - ``hn_axi_master_mux``
     - 12,660
     - 3,085
     - 20
     - -89
     - ``prp_ar_valid_i`` to ``fetch_ar_ready_o``
   * - ``hn_reg_decode``
     - 5,400
     - 1,353
     - 163
     - 237
     - ``s_arvalid_i`` to ``db_wake_o``

The arbiter was changed again after this table by the parking cap, which
holds slots aside and returns them. Synthesized alone on the merged tree of
the last run of section 6.2 it has 95,639 cells and 18,641 flops, meets the
clock by 1 ps by the estimate, with the latest path from the flag forward
register to a slot flag, and has a netlist slack of -377 ps.

Synthesis spends the time that a unit has to spare on area, so an estimate
slack of a few picoseconds on a unit alone is no sign of a near miss. The
figures that matter are those of the whole design (section 6), where the
slot RAM path of the arbiter, the event ready and the MSI-X valid no longer
appear among the latest paths. The arbiter's remaining stage one path runs
from the registered pop request through the list head selection and the
514-to-1 flag read. The netlist slack of ``hn_fw_regs`` is still set by the
mailbox count behind the APB decode, on nets that layout buffers.

6. Whole design
===============

6.1 First round
---------------

The whole design was synthesized with ``make synth`` several times while
the command-path units were being changed, so the runs below differ in those
units as well. No run was made before the arbiter change. One run on the
working tree stopped with errors in ``hn_prp_engine_lines``, which was being
edited, and the later runs were made on a copy of the tree taken while it
compiled, with the front units replaced by each version.

.. list-table:: Whole design, large build
   :header-rows: 1
   :widths: 30 12 12 12 34

   * - Front units
     - Cells
     - Flops
     - Estimate slack (ps)
     - Latest path by the estimate
   * - Arbiter slot RAM, first mailbox hold
     - 712,806
     - 158,665
     - -254
     - ``apb_penable_i`` to ``apb_prdata_o``
   * - Read data gating, two-entry mux stages
     - 707,969
     - 158,832
     - -202
     - ``be_cpl_valid_i`` to ``apb_pready_o``
   * - Posting flag, two-entry mux stages
     - 712,378
     - 158,833
     - -172
     - ``apb_psel_i`` to ``be_cpl_ready_o``
   * - Posting flag, one-entry mux stages taken when empty
     - 709,796
     - 158,666
     - -180
     - ``be_xfer_valid_i`` to ``be_abort_ack_ready_o``
   * - As above, with the tracker's same-tag hold of completions and the
       CQ wait-list rotation
     - 721,596
     - 159,059
     - -323
     - ``be_xfer_valid_i`` to ``be_abort_ack_ready_o``

The last row is the tree as it is handed over. Its latest path runs from a
back-end input valid through the tracker's event arbiter, which now compares
the tags of a transfer request and a completion offered together, to the
readies of the back-end inputs. Registering the back-end inputs of the
tracker in skid buffers would cut this path, with the same-tag hold looking
at both skid entries, but it has not been done. The clock is therefore
missed by 323 ps as handed over, and the best whole-design figure reached
was 180 ps short.

In the last run the latest path lies in the tracker alone, from the back-end
transfer request to the abort acknowledge ready. The netlist timing of that
run shows its worst paths inside the tracker's completion join. In the run
before it the latest path ran from the APB inputs through the combinational
valid of a firmware completion into the tracker, which picks between the
firmware and the back-end completion in the same cycle and drives
``be_cpl_ready_o`` from that choice. That path can still be cut in the
firmware registers by issuing the posting request from a register set in the
APB setup phase, or in the tracker by registering the firmware completion
before its arbitration. Neither is done yet. Differences of some 10 ps
between runs are within the spread of synthesis.

6.2 Second round
----------------

The runs of the second round are listed below, in order. The first two
were made by hand on the working tree with the settings of ``make synth``
and its estimate report, the others with ``make synth``. The cell report of
the first run was not kept, so its macros are not given. The estimate of
the base run on the tree of section 6.1, repeated at the start of this
round, was 727,964 cells, 159,145 flops and a miss of 200 ps, with the
same latest path as the last row of section 6.1.

.. list-table:: Whole design, large build, second round
   :header-rows: 1
   :widths: 30 12 10 8 10 30

   * - Tree
     - Cells
     - Flops
     - Macros
     - Estimate slack (ps)
     - Latest path by the estimate
   * - Arbiter and event ready changes
     - 727,261
     - 159,251
     - Not kept
     - -204
     - ``be_xfer_i`` to ``be_cpl_ready_o``
   * - All front unit changes but the apply groups, with the specification
       updates of the other units
     - 727,844
     - 159,354
     - 232
     - -230
     - ``be_xfer_i`` to ``be_xfer_ready_o``
   * - All front unit changes, with the coalescing and macro model changes
       of the other units
     - 739,599
     - 159,456
     - 237
     - -212
     - ``be_xfer_i`` to ``be_abort_ack_ready_o``
   * - As above, with the tracker's buffered back-end inputs and event
       pipeline, the completion engine's CQ RAM and parking cap, the
       registered consumed head read and the PRP engine pipeline
     - 685,045
     - 139,790
     - 250
     - 20
     - Tracker event register to a per-function tag count
   * - As above, with the later tracker, completion engine, resource pool
       and MSI-X changes of the other designers
     - 683,964
     - 139,723
     - 250
     - 61
     - ``apb_psel_i`` to the tracker's dispatch landing register
   * - As above, with the parking cap charge in the completion engine and
       the arbiter, the CQE write fence drop and the arbiter split
     - 744,252
     - 150,547
     - 250
     - 43
     - ``cfg_msix_fmask_i`` to the MSI-X unit's pending flag
   * - As above, with the tracker's per-tag state in RAMs behind its event
       pipeline, the admin CQ cap and the queue context, PRP engine, decode
       and firmware registers in parts (the tracker top was split after
       this run)
     - 624,774
     - 126,905
     - 274
     - 44
     - Controller state fence register to ``m_axi_wvalid_o``
   * - As above, with the wake of CQs by slot and the put-backs in turn in
       the arbiter, the charged and stale bits of grants, and the arbiter
       split along its stages
     - 638,181
     - 128,497
     - 274
     - 56
     - Queue context job register to the arbiter's stage-two flags
   * - As above, with the completion engine's SQ epoch and CQ generation
       RAMs, the bounded cap walk and the drop of completions of an SQ whose
       deletion has started
     - 632,391
     - 128,583
     - 274
     - 79
     - Controller state fence register to ``m_axi_wvalid_o``

In the third run only three paths missed the clock by the estimate, all
from the back-end transfer request ``be_xfer_i`` through the tracker's event
arbiter to the readies ``be_abort_ack_ready_o`` (-212 ps),
``be_cpl_ready_o`` (-210 ps) and ``be_xfer_ready_o`` (-203 ps). The paths of
the second run that lay in the front units were gone by then: the
completion engine's park RAM enable behind the context event (-73 ps)
changed with that unit, and ``apb_pwdata_i`` to ``apb_pready_o`` (-39 ps) was
cut by the apply groups. The worst netlist paths of the third run ran from
the queue contexts' job registers through the context event into the
completion engine's first pipeline register (-956 ps), past an unbuffered
net of 24 loads with a slew of about 1,600 ps.

The fourth run, on the merged tree with the tracker's buffered back-end
inputs, met the clock by the estimate with 20 ps to spare, and the last run,
with the later changes of the other units, met it with 61 ps. The run after
the parking cap charge meets it with 43 ps, with no path of the arbiter or
the completion engine among its latest. These
margins are a few times the spread between runs of one tree, so a later
change of any unit can take them away. The latest paths of the run before the
charge by the estimate are listed below.

.. list-table:: Latest paths of the last run by the estimate
   :header-rows: 1
   :widths: 36 36 12 16

   * - From
     - To
     - Slack (ps)
     - Unit
   * - ``apb_psel_i``
     - Dispatch landing register (``u_disp.land_q``)
     - 61
     - Firmware registers and tracker
   * - Controller state fence register
     - ``msix_valid_o``
     - 68
     - Controller state and MSI-X
   * - Data mover alignment register
     - ``be_buf_wr_o``
     - 71
     - Data mover
   * - ``apb_pwrite_i``
     - ``apb_prdata_o``
     - 79
     - Firmware registers
   * - Tracker event register (``u_event.ev_q``)
     - Per-function AER count (``u_count.aer_used_q``)
     - 87
     - Tracker

The last run moves the tracker's 24,576 flop bits of per-tag state into
24 RAM macros and adds the charges, rooms and admin marks of the completion
engine, so it has 23,642 fewer flops than the run before it. Its latest paths
by the estimate are the fence register to ``m_axi_wvalid_o`` (44 ps), the
mailbox RAM's read flag to ``apb_prdata_o`` (51 ps) and the PRP engine's
stage-two row to its stage-three register (86 ps).

Up to the run after the charge, the worst netlist path ran from the
tracker's time register ``u_join.now_q`` to the age register
``u_join.cmp_age_q``, through a 32-bit ripple subtraction, at -973 ps
(-1,019 ps in the fourth run, -1,006 ps in the run after the charge). The
subtraction now takes two cycles of 16 bits each. The worst netlist path of
the last run runs from the count of the tracker's context invalidation FIFO
through the PRP engine's context select to the address pins of its 20
context RAM macros, at -712 ps, behind single inverters that drive 20 macro
pins with a slew of about 1,500 ps. The estimate, which counts the sizing
and buffering that layout adds, meets it. It is the first path to check in a
layout of the PRP engine.
The two runs after it add the wake bits of the completion engine (514
flops) and the arbiter's held, turn and match bits (3 x 514 flops) with the
compare of a woken CQ against the CQ of every SQ slot, which the estimate
meets with 56 and 79 ps to spare. In the last run the worst netlist path
runs from the queue context's job register through the context event into
the completion engine's first pipeline register, at -630 ps, on the same
unbuffered context event net as in the third run. The estimate meets it.

No timing exception was added in either round, and the port budgets of
``syn/constraints.sdc`` are unchanged.

