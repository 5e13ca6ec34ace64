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
for setup and a minimum delay for hold. The same budgets apply to the ports
of the block and to the ports of each unit laid out alone (section 4). They
are listed below.

.. list-table:: Port budgets
   :header-rows: 1
   :widths: 30 20 15 35

   * - Ports
     - Check
     - Delay (ps)
     - Basis
   * - Inputs but ``clk_i``
     - Setup (maximum)
     - 1,040
     - 40% of the period
   * - Inputs but ``clk_i``
     - Hold (minimum)
     - 78
     - Credited to every input
   * - Outputs
     - Setup (maximum)
     - 1,040
     - 40% of the period
   * - Outputs
     - Hold (minimum)
     - -78
     - Output held 128 ps after its own clock edge

Each input is driven by a ``BUFx2_ASAP7_75t_R`` and each output drives
2.0 fF. A path from an input to an output therefore has 520 ps, less the
uncertainty.

2.1 Hold across unit ports
--------------------------

The six unit clock gates sit in ``hn_nvme_fe``, which no unit layout
contains, so the clocks of two units reach their ``clk_i`` pins at
different times. The budgets allow a skew of 50 ps between the ``clk_i``
pins of any two units at the fast corner. The top's clock tree must keep
to it, and no unit layout can check it.

With the output minimum delay of -78 ps and the 50 ps uncertainty, each
output is checked to hold its value until 128 ps after the clock edge at
its own unit's ``clk_i``. A neighbouring unit whose clock arrives up to
50 ps later still sees the value held for 78 ps after its own edge, which
is what its input is credited. The hold checks of two units laid out alone
therefore cover the path between them, and the capturing unit keeps its
own 50 ps of uncertainty.

At the ports of the block the budgets are taken at the ``clk_i`` pin of the
unit behind the port. The chip must hold each input for 78 ps after the
clock edge at the unit that takes it, and each output is held for 128 ps
after the edge at the unit that drives it.

2.2 Setup across unit ports
---------------------------

The setup budgets do not compose. An output is checked to arrive by
1,510 ps after its unit's clock edge (the period less 1,040 ps and the
uncertainty), while the unit that takes it credits its input with an
arrival at 1,040 ps. A path through two units can therefore pass both unit
layouts and still miss the period by up to 470 ps, plus the skew between
the units and the wire between them. Budgets that composed would need the
input and output maximum delays to add up to the period, the uncertainty
and the skew, which the present 40% shares do not.

Paths across units are timed only by the estimate of ``make synth``, which
times the whole design flat with the clock tree, wires and port buffers
that layout adds (section 5.1). No routed layout of the whole design has
been timed.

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
     - False path from the port, in synthesis and placement only
     - Before placement the reset fan-out is unbuffered and would otherwise
       set the period. The false path is lifted before the clock tree is
       built (``syn/cts.tcl``, run as ``PRE_CTS_TCL``), so every later step
       and the sign-off time recovery and removal.
   * - ``test_en_i``
     - Case analysis at 0
     - The port only opens the clock gates for scan and is held at 0 in
       function. It exists in the top and in the units that hold a clock
       gate.

The release of ``rst_ni`` carries the input delays of section 2. The chip's
reset synchronizer must release it at the block's pins no later than
1,040 ps and no earlier than 78 ps after the clock edge. Recovery is
checked at the slow corner and removal at the fast corner, through the
reset tree that placement builds. The assertion of ``rst_ni`` is
asynchronous and is not timed.

4. Unit layouts
===============

4.1 Method
----------

``make pnr`` lays out each unit instantiated in ``hn_nvme_fe`` on its own,
through synthesis and the stock OpenROAD-flow-scripts flow with the settings
of ``syn/config.mk`` and the constraints above. The units and their builds
are listed in ``syn/units.txt``. The arbiter, tracker, completion engine
and data mover, which pass 40,000 cells in synthesis of the large build,
are laid out at the sizes of the small build (``NUM_FUNC`` = 16,
``NUM_VQ`` = ``NUM_VI`` = 130, ``NUM_TAGS`` = 256). Every other unit is laid
out with the parameters it has in the large top, the PRP engine included,
whose 76,094 cells at the large build routed whole.
The RAM wrappers map every array above their size threshold to an ASAP7
fakeram or fakeregfile macro, and the flow places the macros of each unit.
The one-read one-write wrapper (``hn_ram_1r1w``) tiles an array with
``fakeregfile_32x46`` or ``fakeregfile_64x64``, whichever covers the least
area. It never uses ``fakeregfile_128x64`` (section 4.3).

A unit passes when every signal net is routed, the router reports no DRC
violation, the worst setup and recovery slacks at the slow corner and the
worst hold and removal slacks at the fast corner are not negative, and the
routed netlist is proved equal to the RTL by the equivalence checker. The power manager's unit test
(``tb_power_mgr``) is also run on its routed netlist from unknown register
values. The figures are written after the final report by
``syn/signoff.tcl``, which times setup and recovery at the slow corner and
hold and removal at the fast corner with the extracted parasitics and the
propagated clock tree. Recovery and removal make up the asynchronous path
group, which is read apart from setup and hold. A unit in which the reset
reaches no recovery check cannot be reported and fails. The table is printed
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

The table below was printed by ``make pnr-report`` from the results of
``make pnr``, with the budgets of section 2. The rows of ``hn_msix`` and
``hn_resource_mgr`` come from their layouts on this tree, whose source
stamps the report found equal to it. The sources and settings of the other
units are unchanged since their layouts. Cells and area are
those of the routed unit without fill and tap cells, macros included in the
area. Slacks are in ps, setup and recovery at the slow corner and hold and
removal at the fast corner.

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
     - Recovery WC (ps)
     - Removal BC (ps)
     - DRC
     - Routed
     - Equivalence
     - Sign-off
   * - hn_sq_arbiter
     - NUM_FUNC=16 NUM_VQ=130
     - 35,553
     - 54,630
     - 7,386
     - 5
     - 126
     - 18
     - 630
     - 61
     - 0
     - yes
     - proved
     - pass
   * - hn_cmd_tracker
     - NUM_FUNC=16 NUM_VQ=130 NUM_TAGS=256
     - 79,163
     - 162,807
     - 23,980
     - 36
     - 35
     - 15
     - 318
     - 95
     - 0
     - yes
     - proved
     - pass
   * - hn_cpl_engine
     - NUM_FUNC=16 NUM_VQ=130 NUM_VI=130 NUM_TAGS=256
     - 87,929
     - 139,771
     - 21,095
     - 23
     - 7
     - 16
     - 443
     - 99
     - 0
     - yes
     - proved
     - pass
   * - hn_data_mover
     - NUM_FUNC=16
     - 50,493
     - 92,374
     - 20,261
     - 30
     - 41
     - 16
     - 612
     - 103
     - 0
     - yes
     - proved
     - pass
   * - hn_sq_fetch
     - large
     - 36,441
     - 72,055
     - 14,197
     - 13
     - 32
     - 15
     - 373
     - 100
     - 0
     - yes
     - proved
     - pass
   * - hn_prp_engine
     - large
     - 82,420
     - 152,773
     - 29,689
     - 4
     - 20
     - 11
     - 340
     - 94
     - 0
     - yes
     - proved
     - pass
   * - hn_queue_ctx
     - large
     - 29,366
     - 41,963
     - 9,798
     - 12
     - 10
     - 19
     - 565
     - 54
     - 0
     - yes
     - proved
     - pass
   * - hn_fw_regs
     - large
     - 14,355
     - 33,996
     - 7,152
     - 9
     - 73
     - 17
     - 498
     - 73
     - 0
     - yes
     - proved
     - pass
   * - hn_msix
     - large
     - 13,278
     - 19,009
     - 5,577
     - 9
     - 73
     - 16
     - 890
     - 46
     - 0
     - yes
     - proved
     - pass
   * - hn_axi_master_mux
     - large
     - 12,636
     - 23,877
     - 3,004
     - 0
     - 171
     - 13
     - 975
     - 46
     - 0
     - yes
     - proved
     - pass
   * - hn_ctrl_state
     - large
     - 10,337
     - 16,358
     - 1,992
     - 0
     - 114
     - 11
     - 695
     - 52
     - 0
     - yes
     - proved
     - pass
   * - hn_power_mgr
     - large
     - 9,975
     - 16,499
     - 2,175
     - 0
     - 315
     - 17
     - 966
     - 23
     - 0
     - yes
     - proved; tb_power_mgr passed
     - pass
   * - hn_resource_mgr
     - large
     - 9,811
     - 18,882
     - 18,043
     - 68
     - 54
     - 18
     - 759
     - 146
     - 0
     - yes
     - proved
     - pass
   * - hn_reg_decode
     - large
     - 5,441
     - 11,496
     - 2,443
     - 3
     - 92
     - 16
     - 1,018
     - 37
     - 0
     - yes
     - proved
     - pass

Every unit met every check. The 14 units were laid out three at a time with
three threads each, in 509 s in all, on a machine shared with simulation
runs.

4.3 Macros
----------

The one-read one-write wrapper leaves out ``fakeregfile_128x64`` because the
router cannot reach the signal pins at its edge without spacing faults.
Those pins lie on M4, and the macro's own VDD and VSS stripes on M4 start
0.048 um from that edge. The stripes of ``fakeregfile_32x46`` and
``fakeregfile_64x64`` start 0.096 um from it, and the units that hold them
route without a violation. A layout of the resource manager with
``fakeregfile_128x64`` in its free lists ends routing with 598 violations,
all but one within 0.3 um of the pin edge of those macros, and extraction
refuses the shorted layout. Each free list of the resource manager takes 16
``fakeregfile_32x46``, and the completion engine's park RAM takes eight
``fakeregfile_64x64``.

5. Whole design
===============

5.1 Synthesis
-------------

``make synth`` synthesizes the large build whole at the slow corner. Its
estimate counts the wires, the clock tree and the port buffers that layout
adds. The netlist slack is the worst path of ``timing.rpt``, timed on the
netlist as written with ideal clocks and no buffering of wide nets, and is
given to show those nets, not as a sign-off figure. The figures of
``make synth`` on this tree are listed below.

.. list-table:: Whole design, large build
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells, macros included
     - 718,563
   * - Registers
     - 145,885
   * - Macros
     - 618 (61 ``fakeram7_128x64``, 4 ``fakeram7_256x256``, 45
       ``fakeram7_256x32``, 460 ``fakeregfile_32x46``, 48
       ``fakeregfile_64x64``)
   * - Area
     - 207,958 um\ :sup:`2`
   * - Estimate slack
     - 5 ps (met)
   * - Netlist slack
     - -5,156 ps

The netlist of ``make synth`` runs ``top_pf_vf1`` under the simulator
(``make netlist-test``). Started from X, it raises each port's ready at
exactly its initialization figure, holds every valid output low and keeps
every control output known for 1,536 cycles after reset, past the back
end's 1,024 (``make netlist-reset``). The figures of this tree are listed
below, each the number of rising edges of ``clk_i`` with ``rst_ni`` high
after which the ready is first high.

.. list-table:: Initialization of the netlist, large build
   :header-rows: 1
   :widths: 40 30 30

   * - Port
     - Rule
     - Edges
   * - Host slave (``s_axi_awready_o``, ``s_axi_arready_o``)
     - ``NUM_FUNC``
     - 64
   * - APB (``apb_pready_o`` of a held read)
     - ``NUM_VQ``
     - 514
   * - Back end (``be_xfer_ready_o``, ``be_cpl_ready_o``,
       ``be_abort_ack_ready_o``)
     - ``NUM_TAGS``
     - 1,024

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
   * - Data mover read wait list (``u_data_mover.u_rd.wait_q``)
     - Data mover next read address (``u_data_mover.u_rd.ar_next_q``)
     - 7
     - Data mover
   * - Controller state fence register (``u_ctrl_state.fence_q``)
     - ``m_axi_wvalid_o``
     - 28
     - Controller state and host master mux
   * - Completion engine walk pointer (``u_cpl_engine.u_walk.walk_ptr_q``)
     - Tracker SQ count (``u_cmd_tracker.u_count.sq_count_q``)
     - 33
     - Completion engine and tracker
   * - Data mover read aligner (``u_data_mover.u_rd.u_align.out_user_q``)
     - ``be_buf_wr_o``
     - 35
     - Data mover
   * - Data mover write job queue (``u_data_mover.u_wr.jq_rd_q``)
     - Data mover write reservation (``u_data_mover.u_wr.reserved_q``)
     - 42
     - Data mover
   * - ``apb_penable_i``
     - ``apb_prdata_o``
     - 57
     - Firmware registers

The latest path runs inside the data mover's read path, from its wait list
through the address adder of the next read, and the data mover's own layout
met setup with 41 ps (section 4.2). The latest path between units runs from
the fence register of the controller state manager through the host master
mux's fence check to the write valid. The estimate moves by some tens of ps
between runs of unchanged units. The worst netlist paths run from the tracker's decide register
(``u_cmd_tracker.u_decide.wr_q``) to the hit registers of its state pipeline
and to the write address pins of the ``fakeregfile_32x46`` tiles of its main
state RAM, through nets that the netlist leaves unbuffered. The estimate,
which sizes and buffers those nets as layout does, meets them, and the
tracker's own layout met setup with 35 ps (section 4.2).
