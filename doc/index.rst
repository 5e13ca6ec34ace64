=============================
Heuchera-NVMe Documentation
=============================

Heuchera-NVMe is an SR-IOV NVMe controller front end with one physical
function, up to 63 virtual functions and a hardware I/O path from doorbell
to interrupt. The documents of the block are listed below.

.. list-table:: Documents
   :header-rows: 1
   :widths: 30 70

   * - Document
     - Content
   * - `Interface specification <interface.rst>`_
     - Ports, register maps, command flow, resets, errors, collisions and
       targets as seen at the block's boundary
   * - `Internal channels <internal_channels.rst>`_
     - Meaning of every channel between units
   * - `Design review <design_review.rst>`_
     - Every finding of the design reviews, with its fix and the test or run
       that covers it
   * - `Formal proofs <formal.rst>`_
     - Proofs and protocol models, their sizes, assumptions and results
   * - `Coverage <coverage.rst>`_
     - Line, branch and test-plan coverage, with exclusions
   * - `Timing <timing.rst>`_
     - Clock, port budgets, timing exceptions, and the synthesis and layout
       of the units and the whole design

The microarchitecture of each unit is described in the pages below.

.. list-table:: Unit pages
   :header-rows: 1
   :widths: 30 70

   * - Page
     - Unit
   * - `Register decode <uarch/reg_decode.rst>`_
     - ``hn_reg_decode``, the host slave of the register and MSI-X BARs
   * - `Controller state <uarch/ctrl_state.rst>`_
     - ``hn_ctrl_state``, controller enable, shutdown and function resets
   * - `Queue contexts <uarch/queue_ctx.rst>`_
     - ``hn_queue_ctx``, doorbell checks and SQ and CQ contexts
   * - `Resource manager <uarch/resource_mgr.rst>`_
     - ``hn_resource_mgr``, the VQ and VI pools and their maps
   * - `SQ arbiter <uarch/sq_arbiter.rst>`_
     - ``hn_sq_arbiter``, ready lists, grants and fetch slot limits
   * - `SQ fetch <uarch/sq_fetch.rst>`_
     - ``hn_sq_fetch``, SQE reads and their hand-off to the tracker
   * - `Command tracker <uarch/cmd_tracker.rst>`_
     - ``hn_cmd_tracker``, tags, dispatch, joins, aborts and timeouts
   * - `PRP engine <uarch/prp_engine.rst>`_
     - ``hn_prp_engine``, PRP lists and host segments of each chunk
   * - `Data mover <uarch/data_mover.rst>`_
     - ``hn_data_mover``, data reads and writes and the reorder buffer
   * - `Completion engine <uarch/cpl_engine.rst>`_
     - ``hn_cpl_engine``, CQE writes, wait lists, parking cap and coalescing
   * - `MSI-X unit <uarch/msix.rst>`_
     - ``hn_msix``, the MSI-X table, pending bits and messages
   * - `Host master mux <uarch/axi_master_mux.rst>`_
     - ``hn_axi_master_mux``, the AXI4 master and the function fences
   * - `Firmware registers <uarch/fw_regs.rst>`_
     - ``hn_fw_regs``, the APB registers, mailbox and event FIFO
