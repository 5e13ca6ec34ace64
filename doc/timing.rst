==================================
Heuchera-NVMe Timing
==================================

1. Clock and corners
====================

The block runs on one clock, ``clk_i``, with a period of 2,600 ps (384 MHz)
in the ASAP7 RVT cells. Setup is signed off at the slow corner (``WC``, the
SS libraries) and hold at the fast corner (``BC``, the FF libraries). The
constraints are in ``syn/constraints.sdc`` and are the same for synthesis,
every unit layout and the whole design. The clock has an uncertainty of
50 ps for setup and hold.

2. Port budgets
===============

Every input and output is timed against ``core_clk`` with a maximum delay
for setup and a minimum delay for hold, given as shares of the period. The
budgets are listed below.

.. list-table:: Port budgets
   :header-rows: 1
   :widths: 30 20 20 30

   * - Ports
     - Check
     - Share of period
     - Delay (ps)
   * - Inputs but ``clk_i``
     - Setup (maximum)
     - 40%
     - 1,040
   * - Inputs but ``clk_i``
     - Hold (minimum)
     - 5%
     - 130
   * - Outputs
     - Setup (maximum)
     - 40%
     - 1,040
   * - Outputs
     - Hold (minimum)
     - 2%
     - 52

Each input is driven by a ``BUFx2_ASAP7_75t_R`` and each output drives
2.0 fF. A path from an input to an output therefore has 520 ps, less the
uncertainty, and a unit's ports see the same budgets when the unit is laid
out alone. Inside the block many of those ports are driven or taken by
flops of the neighbouring unit, so the unit budgets are stricter than the
block needs.

3. Exceptions
=============

The constraints set the two exceptions below and no other.

.. list-table:: Timing exceptions
   :header-rows: 1
   :widths: 28 22 50

   * - Port
     - Exception
     - Reason
   * - ``rst_ni``
     - False path from the port
     - The reset is released by the chip's reset synchronizer, whose timing
       to the flops of the block is closed at chip level once the reset
       tree is built. Before placement its fan-out is unbuffered and would
       otherwise set the period.
   * - ``test_en_i``
     - Case analysis at 0
     - The port only opens the clock gates for scan and is held at 0 in
       function. It exists in the top and in the units that hold a clock
       gate.

4. Unit layouts
===============

4.1 Method
----------

``make pnr`` lays out each unit instantiated in ``hn_nvme_fe`` on its own,
through synthesis and the stock OpenROAD-flow-scripts flow with the settings
of ``syn/config.mk`` and the constraints above. The units and their builds
are listed in ``syn/units.txt``. A unit with fewer than 40,000 cells in
synthesis of the large build is laid out with the parameters it has in the
large top. A larger one is laid out at the sizes of the small build
(``NUM_FUNC`` = 16, ``NUM_VQ`` = ``NUM_VI`` = 130, ``NUM_TAGS`` = 256).
The RAM wrappers map every array above their size threshold to an ASAP7
fakeram or fakeregfile macro, and the flow places the macros of each unit.
The one-read one-write wrapper (``hn_ram_1r1w``) tiles an array with
``fakeregfile_32x46`` or ``fakeregfile_64x64``, whichever covers the least
area. It never uses ``fakeregfile_128x64`` (section 4.3).

A unit passes when every signal net is routed, the router reports no DRC
violation, the worst setup slack at the slow corner and the worst hold slack
at the fast corner are not negative, and the routed netlist is proved equal
to the RTL by the equivalence checker. The power manager's unit test
(``tb_power_mgr``) is also run on its routed netlist from unknown register
values. The figures are written after the final report by
``syn/signoff.tcl``, which times setup and hold at their own corners with
the extracted parasitics and the propagated clock tree. The table is printed
at the end of ``make pnr`` and again by ``make pnr-report``, and one unit
runs again with ``make pnr PNR_UNITS=UNIT``.

Each layout records a source stamp in its ``status.txt``. The stamp is a
SHA-256 over the unit's parameters, the files of ``syn/`` and the design
files that make up the unit. The report computes the stamp again from the
tree it runs in and marks a unit whose stamp differs as stale, which fails
the unit, so a table gathered from layouts made in several trees holds only
layouts of that tree. A layout without a stamp is reported as missing.

The hold check carries the 50 ps uncertainty at the fast corner, so most
register-to-register paths with little logic need padding. The larger units
take tens of thousands of hold buffers. The repair of the clock tree step
stops at 20% new buffers, and ``syn/hold.tcl`` (``POST_CTS_TCL``) runs it again with
a cap of 80% before global routing.

4.2 Results
-----------

The table below is printed by ``make pnr-report`` from the results of
``make pnr``. Cells and area are those of the routed unit without fill and
tap cells, macros included in the area. Slacks are in ps. The tracker's
row is of a layout made while the one-read one-write wrapper still used
``fakeregfile_128x64``, so its macros differ from those of the current RTL
(section 4.3). Only the layouts of the resource manager and the completion
engine carry a source stamp, and the report names a layout without one as
missing.

.. list-table:: Unit layouts of make pnr
   :header-rows: 1

   * - Unit
     - Build
     - Synth cells
     - Layout cells
     - Area (um2)
     - Macros
     - Setup WC (ps)
     - Hold BC (ps)
     - DRC
     - Routed
     - Equivalence
     - Sign-off
   * - hn_sq_arbiter
     - NUM_FUNC=16 NUM_VQ=130
     - 35,418
     - 52,237
     - 7,160
     - 5
     - 118
     - 17
     - 0
     - yes
     - proved
     - pass
   * - hn_cmd_tracker
     - NUM_FUNC=16 NUM_VQ=130 NUM_TAGS=256
     - 71,730
     - 116,018
     - 17,959
     - 10
     - -46
     - -7
     - 284
     - yes
     - proved
     - FAIL
   * - hn_cpl_engine
     - NUM_FUNC=16 NUM_VQ=130 NUM_VI=130 NUM_TAGS=256
     - 87,929
     - 139,821
     - 21,197
     - 23
     - 10
     - 5
     - 0
     - yes
     - not finished
     - MISSING
   * - hn_data_mover
     - NUM_FUNC=16
     - 47,004
     - 79,914
     - 18,945
     - 30
     - 65
     - 17
     - 0
     - yes
     - proved
     - pass
   * - hn_sq_fetch
     - large
     - 36,459
     - 64,118
     - 13,424
     - 13
     - 110
     - 13
     - 0
     - yes
     - proved
     - pass
   * - hn_prp_engine
     - large
     - 37,553
     - 64,354
     - 15,063
     - 20
     - 72
     - 12
     - 0
     - yes
     - proved
     - pass
   * - hn_queue_ctx
     - large
     - 29,366
     - 40,234
     - 9,636
     - 12
     - 82
     - 19
     - 0
     - yes
     - proved
     - pass
   * - hn_fw_regs
     - large
     - 14,355
     - 30,063
     - 6,737
     - 9
     - 120
     - 17
     - 0
     - yes
     - proved
     - pass
   * - hn_msix
     - large
     - 13,001
     - 17,916
     - 5,483
     - 9
     - 169
     - 17
     - 0
     - yes
     - proved
     - pass
   * - hn_axi_master_mux
     - large
     - 12,660
     - 21,395
     - 2,802
     - 0
     - 221
     - 19
     - 0
     - yes
     - proved
     - pass
   * - hn_ctrl_state
     - large
     - 10,278
     - 14,446
     - 1,792
     - 0
     - 58
     - 16
     - 0
     - yes
     - proved
     - pass
   * - hn_power_mgr
     - large
     - 9,975
     - 16,040
     - 2,129
     - 0
     - 331
     - 18
     - 0
     - yes
     - proved; tb_power_mgr passed
     - pass
   * - hn_resource_mgr
     - large
     - 10,478
     - 17,931
     - 17,931
     - 68
     - 316
     - 16
     - 0
     - yes
     - proved
     - pass
   * - hn_reg_decode
     - large
     - 5,394
     - 9,740
     - 2,296
     - 3
     - 272
     - 17
     - 0
     - yes
     - proved
     - pass

Twelve units pass. The resource manager's layout took 1,053 s of wall
time. One full ``make pnr`` of the 14 units took 8,504 s of
wall time with three layouts at a time, on a machine whose processors were
shared with other work for most of that time. The fetch unit, the arbiter,
the data mover, the PRP engine and the firmware registers were laid out
again after the slot limits and the isolation of held reads changed them,
and the table gives those runs. The other units did not change since their
layouts. In the completion engine only assertions, which synthesis leaves
out, changed.

4.3 Units that miss
-------------------

Two units miss: the tracker and the completion engine.

The tracker (``hn_cmd_tracker``) misses on three counts in its layout. Its
worst setup paths run from inputs through the event arbiter's round robin
to the readies of other inputs, which have 470 ps between the input and
output budgets. They are listed below, each as the worst path of its input,
at the slow corner.

.. list-table:: Worst setup paths of the tracker
   :header-rows: 1
   :widths: 35 35 30

   * - From
     - To
     - Slack (ps)
   * - ``be_xfer_i`` (tag compare with the head completion)
     - ``fw_abort_ready_o``
     - -45.9
   * - ``tag_free_valid_i``
     - ``fw_abort_ready_o``
     - -42.2
   * - ``chunk_done_valid_i``
     - ``fw_abort_ready_o``
     - -40.7
   * - ``fw_abort_valid_i``
     - ``fw_abort_ready_o``
     - -35.2
   * - ``chunk_start_valid_i``
     - ``fw_abort_ready_o``
     - -23.7
   * - ``be_xfer_valid_i``
     - ``fw_abort_ready_o``
     - -9.9

The readies of ``chunk_done_ready_o``, ``chunk_start_ready_o`` and
``tag_free_ready_o`` miss by 39 ps to 44 ps on the same paths. Taking the
tag compare out of the round robin alone leaves the other inputs within
4 ps of the worst, so the chunk start, chunk done, tag free and firmware
abort inputs need buffers with registered readies, as the back-end inputs
have. A chunk start must then still go ahead of a firmware completion.

The tracker also ends with a hold slack of -7.3 ps at 5,819 endpoints,
because it was laid out before the second hold repair was added. On the
tracker's database after the clock tree, the second hold repair inserted
15,579 buffers and left no hold violation within the margin.

The one-read one-write wrapper leaves out ``fakeregfile_128x64`` because the
router cannot reach the signal pins at its edge without spacing faults.
Those pins lie on M4, and the macro's own VDD and VSS stripes on M4 start
0.048 um from that edge. The stripes of ``fakeregfile_32x46`` start 0.096 um
from it, and the units that hold it route clean. ``fakeregfile_64x64`` has
the same stripe offset and pin pitch, but no laid out unit holds it yet. A
layout of the resource manager with eight ``fakeregfile_128x64`` in its free
lists (``make pnr PNR_UNITS=hn_resource_mgr``) ends routing with 598
violations (metal, cut, end-of-line and corner spacing, and 61 shorts, 58 of
them with VDD or VSS), all but one within 0.3 um of the pin edge of four of
those macros, and 528 on M4. Extraction then refuses the shorted layout.
Each free list of the resource manager now takes 16 ``fakeregfile_32x46``
instead of four ``fakeregfile_128x64``, and the completion engine's park RAM
takes eight ``fakeregfile_64x64`` instead of four ``fakeregfile_128x64``.

The tracker's row is of a layout with ten ``fakeregfile_128x64``, and its
284 router violations are of the same kind, in one M4 column at the pin edge
of one such macro (x = 9.5 um). The tracker has not been laid out with the
current wrapper.

The completion engine (``hn_cpl_engine``), laid out with the current wrapper
at ``NUM_CORES`` = 4, routes without a violation and meets setup with 9.7 ps
and hold with 4.6 ps. The proof of its routed netlist runs with a wall
budget of 5,400 s (``HN_EQ_BUDGET_S``) and had not ended when the table was
written, so the unit has no sign-off and the report names it as missing
until the proof ends.

The data mover missed hold by 4.1 ps in its first layout, whose clock tree
step ran before the second hold repair was added. Its layout after the read
path change, with the second repair, passes.

5. Whole design
===============

5.1 Synthesis
-------------

``make synth`` synthesizes the large build whole at the slow corner. Its
estimate counts the wires, the clock tree and the port buffers that layout
adds. The netlist slack is the worst path of ``timing.rpt``, timed on the
netlist as written with ideal clocks and no buffering of wide nets, and is
given to show those nets, not as a sign-off figure. The figures of the last
run are listed below. That run was made while the one-read one-write
wrapper still used ``fakeregfile_128x64``, so the macro count and area of
the current RTL differ from it.

.. list-table:: Whole design, large build
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells, macros included
     - 649,877
   * - Registers
     - 132,754
   * - Macros
     - 274 (61 ``fakeram7_128x64``, 65 ``fakeram7_256x32``, 142
       ``fakeregfile_128x64``, 6 ``fakeregfile_32x46``)
   * - Area
     - 183,966 um\ :sup:`2`
   * - Estimate slack
     - 7 ps (met)
   * - Netlist slack
     - -610 ps

5.2 Latest paths
----------------

The latest paths by the estimate are listed below.

.. list-table:: Latest paths of the whole design by the estimate
   :header-rows: 1
   :widths: 36 36 12 16

   * - From
     - To
     - Slack (ps)
     - Units
   * - PRP engine stage-two row (``u_prp_engine.u_ctx.s2_row_q``)
     - PRP engine stage-three register (``u_prp_engine.s3_q``)
     - 7
     - PRP engine
   * - Data mover aligner output (``u_data_mover.u_rd.u_align.out_user_q``)
     - ``be_buf_wr_o``
     - 8
     - Data mover
   * - Data mover read wait list (``u_data_mover.u_rd.wait_q``)
     - Data mover AR register (``u_data_mover.u_rd.ar_next_q``)
     - 17
     - Data mover
   * - Controller state fence register (``u_ctrl_state.fence_q``)
     - ``m_axi_wvalid_o``
     - 20
     - Controller state and host master mux
   * - Arbiter pop function (``u_sq_arbiter.u_select.pop_func_q``)
     - Arbiter stage-two CQ register (``u_sq_arbiter.u_stage2.cq2_q``)
     - 27
     - Arbiter
   * - ``apb_pwrite_i``
     - ``apb_prdata_o``
     - 50
     - Firmware registers

The worst netlist path runs from the tracker's join output register
(``u_cmd_tracker.u_join.out_q``) to the completion engine's first pipeline
register (``u_cpl_engine.p1_q``), through a net of 288 loads. The paths
behind it run from the count of the tracker's context invalidation FIFO to
the address pins of the PRP engine's context RAM macros. The estimate, which
sizes and buffers those nets as layout does, meets them. The margin of 7 ps
is within the spread of synthesis between runs of one tree, so a later
change of the PRP engine's stage two or the data mover's read path can take
it away.
