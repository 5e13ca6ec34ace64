=============================
Heuchera-NVMe Documentation
=============================

Heuchera-NVMe is an SR-IOV NVMe controller front end with one physical
function, up to 63 virtual functions and a hardware I/O path from doorbell
to interrupt. The documents below describe it.

.. list-table:: Documents
   :header-rows: 1
   :widths: 30 70

   * - Document
     - Content
   * - `Interface specification <interface.rst>`_
     - Ports, register maps, command flow, resets, errors and collisions as
       seen at the block's boundary
   * - `Internal channels <internal_channels.rst>`_
     - Meaning of every channel between units
   * - `Design review <design_review.rst>`_
     - Findings of the plan and specification reviews with their fixes and
       tests
   * - `Formal proofs <formal.rst>`_
     - Properties proved with SymbiYosys, their sizes and results
   * - `Coverage <coverage.rst>`_
     - Line, branch and test-plan coverage, with exclusions
   * - `Timing <timing.rst>`_
     - Synthesis results per unit and for the whole design
