==========================
Heuchera-NVMe Coverage
==========================

1. Measurement
==============

Coverage is measured with Verilator on the rows of ``dv/tests.txt``. Each
testbench and file list is built once with ``--coverage-line
--coverage-user --assert --timing``, every row is run from that build on its
own seed, known-fail rows included, and the data of all runs is merged with
``verilator_coverage``. The command is ``make coverage``, and its work folder
is ``build/cov``. ``make coverage TESTS="..."`` runs the named rows only.

Three kinds of coverage are taken from the merged data.

- Lines and branches. A line is a source line that Verilator counts in a
  statement block, and a branch is one arm of an ``if``, ``case`` or
  conditional operator. Either is covered when at least one test executes
  it. The figures count every file under ``rtl/``, less the exclusions of
  section 3, summed over all instances of a module and over the large and
  small builds. Testbench code and the cover-point module are outside the
  figures, and toggle coverage is off.
- Test-plan cover points. These are the cover properties of
  ``dv/coverage/hn_cov_points.sv``, bound into ``hn_nvme_fe`` by
  ``dv/coverage/hn_cov_bind.sv`` (section 4). They read unit ports and a few
  internal signals of the units, and the product RTL is not changed.
- Design cover points. These are the ``HN_COVER`` properties in the RTL of
  the units (section 5). They are counted in the unit testbenches as well as
  at the top level.

A run ends at the first ``$error`` or failed assertion, as in the simulator.
The simulation loop of ``dv/coverage/coverage_main.cpp`` still runs the final
blocks and writes the coverage data of such a run, so a failing test adds the
coverage it reached before its first error and is reported as failed.

The script prints the figures per module, each test-plan cover point with
its hit count and the tests that hit it, and every design cover point that
no test hit. It sets its exit status as listed below. Make reports every
failing recipe as its own status 2, so the script's status is also written to
``build/cov/exit_status``.

.. list-table:: Exit status of the coverage script
   :header-rows: 1
   :widths: 10 90

   * - Status
     - Meaning
   * - 0
     - Every test outside known-fail passed and the target is met
   * - 1
     - Coverage could not be measured: a testbench did not build, a test left
       no data, the merge failed, a cover point is absent from the data, or
       an exclusion is malformed or matches nothing
   * - 2
     - A test outside known-fail failed. The figures are still printed
   * - 3
     - Every test ran and every test outside known-fail passed, but a figure
       or a cover point missed the target

A run on a subset of the list leaves parts of the design unexercised, so it
does not check for absent cover points or stale exclusions, and its line
and branch figures are not those of the block.

2. Targets and results
======================

The targets are given below with the figures that ``make coverage`` printed
over the whole test list. Design cover points are not part of the target,
but each one must be hit by a test or shown to be unreachable.

.. list-table:: Targets
   :header-rows: 1
   :widths: 30 30 40

   * - Measure
     - Target
     - Measured by ``make coverage``
   * - Lines
     - 90%
     - 98.8%
   * - Branches
     - 90%
     - 98.3%
   * - Test-plan cover points
     - every point hit
     - 60 of 60 over the whole list
   * - Design cover points
     - each hit, or argued unreachable
     - 231 of 233 over the whole list, ``c_wr_two_sweeps`` of the
       register decode and ``c_step_owed`` of the resource pool not hit
       (section 5)

The table below gives the line and branch figures per module, from the same run.

.. list-table:: Coverage per module
   :header-rows: 1
   :widths: 40 30 30

   * - Module
     - Lines
     - Branches
   * - hn_axi_master_mux_fence
     - 9/9 (100.0%)
     - 10/10 (100.0%)
   * - hn_axi_master_mux_outst
     - 45/45 (100.0%)
     - 52/52 (100.0%)
   * - hn_axi_master_mux_rd
     - 77/78 (98.7%)
     - 91/93 (97.8%)
   * - hn_axi_master_mux_wr
     - 62/62 (100.0%)
     - 77/77 (100.0%)
   * - hn_clock_gate
     - 3/3 (100.0%)
     - 2/2 (100.0%)
   * - hn_cmd_tracker_count
     - 73/74 (98.6%)
     - 83/85 (97.6%)
   * - hn_cmd_tracker_decide
     - 266/268 (99.3%)
     - 304/307 (99.0%)
   * - hn_cmd_tracker_disp
     - 50/50 (100.0%)
     - 56/56 (100.0%)
   * - hn_cmd_tracker_event
     - 196/196 (100.0%)
     - 222/222 (100.0%)
   * - hn_cmd_tracker_gen
     - 9/9 (100.0%)
     - 11/11 (100.0%)
   * - hn_cmd_tracker_inbuf
     - 108/108 (100.0%)
     - 129/129 (100.0%)
   * - hn_cmd_tracker_join
     - 106/106 (100.0%)
     - 123/123 (100.0%)
   * - hn_cmd_tracker_prp
     - 34/34 (100.0%)
     - 42/42 (100.0%)
   * - hn_cmd_tracker_room
     - 51/51 (100.0%)
     - 60/60 (100.0%)
   * - hn_cmd_tracker_state
     - 39/39 (100.0%)
     - 51/51 (100.0%)
   * - hn_cmd_tracker_sweep
     - 93/93 (100.0%)
     - 113/113 (100.0%)
   * - hn_cmd_tracker_tagq
     - 31/31 (100.0%)
     - 41/41 (100.0%)
   * - hn_cmd_tracker_xfer
     - 28/28 (100.0%)
     - 36/36 (100.0%)
   * - hn_cpl_engine
     - 111/113 (98.2%)
     - 131/134 (97.8%)
   * - hn_cpl_engine_charge
     - 104/108 (96.3%)
     - 131/139 (94.2%)
   * - hn_cpl_engine_coal
     - 115/115 (100.0%)
     - 143/143 (100.0%)
   * - hn_cpl_engine_cq
     - 273/285 (95.8%)
     - 334/349 (95.7%)
   * - hn_cpl_engine_gen
     - 76/76 (100.0%)
     - 95/95 (100.0%)
   * - hn_cpl_engine_wake
     - 72/72 (100.0%)
     - 86/86 (100.0%)
   * - hn_cpl_engine_walk
     - 39/39 (100.0%)
     - 44/45 (97.8%)
   * - hn_cpl_engine_write
     - 65/65 (100.0%)
     - 78/78 (100.0%)
   * - hn_ctrl_state
     - 310/313 (99.0%)
     - 368/373 (98.7%)
   * - hn_data_mover
     - 155/155 (100.0%)
     - 193/193 (100.0%)
   * - hn_data_mover_align
     - 70/70 (100.0%)
     - 85/85 (100.0%)
   * - hn_data_mover_rd
     - 205/206 (99.5%)
     - 256/258 (99.2%)
   * - hn_data_mover_wr
     - 141/141 (100.0%)
     - 180/180 (100.0%)
   * - hn_fifo
     - 22/23 (95.7%)
     - 28/30 (93.3%)
   * - hn_fw_regs
     - 114/114 (100.0%)
     - 129/129 (100.0%)
   * - hn_fw_regs_cfg
     - 93/94 (98.9%)
     - 96/98 (98.0%)
   * - hn_fw_regs_cmd
     - 217/219 (99.1%)
     - 34/36 (94.4%)
   * - hn_fw_regs_dec
     - 72/72 (100.0%)
     - 4/4 (100.0%)
   * - hn_fw_regs_evt
     - 47/47 (100.0%)
     - 25/25 (100.0%)
   * - hn_fw_regs_mbox
     - 21/21 (100.0%)
     - 14/14 (100.0%)
   * - hn_msix
     - 350/352 (99.4%)
     - 414/418 (99.0%)
   * - hn_nvme_fe
     - 16/16 (100.0%)
     - 19/19 (100.0%)
   * - hn_power_mgr
     - 77/77 (100.0%)
     - 92/92 (100.0%)
   * - hn_prp_engine
     - 62/63 (98.4%)
     - 76/78 (97.4%)
   * - hn_prp_engine_ctx
     - 106/106 (100.0%)
     - 119/119 (100.0%)
   * - hn_prp_engine_desc
     - 88/90 (97.8%)
     - 108/111 (97.3%)
   * - hn_prp_engine_func_order
     - 92/92 (100.0%)
     - 118/118 (100.0%)
   * - hn_prp_engine_geom
     - 61/61 (100.0%)
     - 66/66 (100.0%)
   * - hn_prp_engine_line
     - 93/95 (97.9%)
     - 117/123 (95.1%)
   * - hn_prp_engine_lines
     - 107/110 (97.3%)
     - 125/131 (95.4%)
   * - hn_prp_engine_order
     - 56/56 (100.0%)
     - 72/72 (100.0%)
   * - hn_prp_engine_out
     - 48/49 (98.0%)
     - 58/60 (96.7%)
   * - hn_prp_engine_park
     - 128/132 (97.0%)
     - 148/155 (95.5%)
   * - hn_prp_engine_port
     - 77/79 (97.5%)
     - 93/96 (96.9%)
   * - hn_prp_engine_read_order
     - 61/61 (100.0%)
     - 71/71 (100.0%)
   * - hn_prp_engine_seg
     - 101/101 (100.0%)
     - 129/129 (100.0%)
   * - hn_prp_engine_sgl
     - 244/245 (99.6%)
     - 287/289 (99.3%)
   * - hn_queue_ctx
     - 53/53 (100.0%)
     - 70/70 (100.0%)
   * - hn_queue_ctx_bank
     - 19/19 (100.0%)
     - 21/21 (100.0%)
   * - hn_queue_ctx_db
     - 83/83 (100.0%)
     - 99/99 (100.0%)
   * - hn_queue_ctx_eng
     - 282/293 (96.2%)
     - 317/333 (95.2%)
   * - hn_ram_1r1w
     - 5/5 (100.0%)
     - 7/7 (100.0%)
   * - hn_ram_sp
     - 6/6 (100.0%)
     - 8/8 (100.0%)
   * - hn_ram_tiles
     - 12/12 (100.0%)
     - 16/16 (100.0%)
   * - hn_reg_decode
     - 45/45 (100.0%)
     - 48/48 (100.0%)
   * - hn_reg_decode_msix
     - 91/95 (95.8%)
     - 43/45 (95.6%)
   * - hn_reg_decode_read
     - 65/67 (97.0%)
     - 76/84 (90.5%)
   * - hn_reg_decode_write
     - 166/172 (96.5%)
     - 187/203 (92.1%)
   * - hn_resource_mgr
     - 177/190 (93.2%)
     - 198/214 (92.5%)
   * - hn_resource_mgr_pool
     - 186/189 (98.4%)
     - 224/228 (98.2%)
   * - hn_sq_arbiter
     - 57/57 (100.0%)
     - 63/63 (100.0%)
   * - hn_sq_arbiter_hold
     - 68/68 (100.0%)
     - 87/87 (100.0%)
   * - hn_sq_arbiter_limit
     - 58/58 (100.0%)
     - 73/73 (100.0%)
   * - hn_sq_arbiter_lists
     - 30/30 (100.0%)
     - 39/39 (100.0%)
   * - hn_sq_arbiter_out
     - 50/50 (100.0%)
     - 57/57 (100.0%)
   * - hn_sq_arbiter_rams
     - 15/15 (100.0%)
     - 18/18 (100.0%)
   * - hn_sq_arbiter_select
     - 165/165 (100.0%)
     - 197/198 (99.5%)
   * - hn_sq_arbiter_stage2
     - 154/154 (100.0%)
     - 187/187 (100.0%)
   * - hn_sq_arbiter_unlink
     - 24/24 (100.0%)
     - 33/33 (100.0%)
   * - hn_sq_fetch
     - 350/352 (99.4%)
     - 419/423 (99.1%)
   * - Overall
     - 7530/7619 (98.8%)
     - 8556/8705 (98.3%)

3. Exclusions
=============

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line with its
reason. An exclusion names a file pattern and, optionally, a line range, a
source text, or a block from one text to the next line holding a second text.
An exclusion that matches nothing stops a run of the whole list with status
1, so a stale exclusion cannot hide new code. The exclusions in force are listed below.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 35 65

   * - Code
     - Reason
   * - ``rtl/sim/*``
     - Simulation models of the PDK memory macros. The layout uses the macros
       themselves.
   * - ``kind_depth``, ``kind_width``, ``kind_area`` and ``best_kind`` in
       ``hn_ram_sp`` and ``hn_ram_1r1w``
     - Constant functions that choose and size the macro banks. They are
       evaluated at elaboration only, so no simulation can count them.

4. Test-plan cover points
=========================

The test-plan cover points stand for the cases of the design review, the
collision table of the interface specification (section 13), the
isolation and parking-cap cases that the ``top_iso_*``, ``top_park_cap_*``
and ``top_cap_*`` tests are written for, and the SGL walk and room bits of
sections 6.5 and 8.5 (section 4.3). A collision of two requests is
covered when both are seen within four cycles of each other, which includes
the same cycle.

The table below gives each point with the tests that hit it in
``make coverage`` over the whole list, at most six of them in the order of
the list. The tests of the ``cov_sgl_*`` and ``cov_room_*`` points are
those of a run of the ``top_sgl_*``, ``top_mix_sgl*`` and trk_room rows
alone, in which top_mix_sgl and top_mix_sgl_small_collide failed and
contributed the coverage they reached before their first error.

.. list-table:: Test-plan cover points
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Case
     - Tests that hit it
   * - ``cov_r1_read_lands_before_older``
     - R1. An SQE read lands while an older read of the same SQ is still held
     - top_pf_vf1, top_pf_vf1_small, top_invalid_db, top_reset_traffic,
       top_dma_error, top_r1_sq_head and 108 more
   * - ``cov_r2_tail_meets_grant``
     - R2, collision. A tail update and a grant of the same SQ
     - top_pf_vf1, top_pf_vf1_small, top_invalid_db, top_reset_traffic,
       top_dma_error, top_r1_sq_head and 113 more
   * - ``cov_r2_tail_back_to_back``
     - R2, collision. Tail updates of one SQ on consecutive cycles
     - top_r2_doorbells, top_timeout_abort, top_flr_aer, top_trk_timeout,
       top_trk_gen_edge, top_trk_timeout_small and 6 more
   * - ``cov_r3_head_meets_park``
     - R3, collision. A CQ head update and a CQE parked on that CQ
     - top_r3_shared_cq, top_wake_sq_delete, top_wake_sq_delete_s11,
       top_wake_cq_recreate, top_wake_cq_recreate_s21
   * - ``cov_r3_parked_cqe_released``
     - R3. A parked CQE is posted by a release
     - top_r3_shared_cq, top_queue_delete, top_cap_return,
       top_cap_return_small, top_cap_charge, top_cap_charge_reap and 34
       more
   * - ``cov_r4_sqe_beats_while_backend_refuses``
     - R4. SQE beats are accepted while the back end refuses a command
     - top_pf_vf1, top_r4_refuse, top_pf_vf1_rand, top_cap_charge_busy,
       top_cap_multi_busy, top_mix_busy and 2 more
   * - ``cov_r5_doorbell_four_cycles``
     - R5. Doorbells are accepted on four consecutive cycles
     - top_r2_doorbells, top_r5_db_storm, top_ctrl_reset,
       top_timeout_abort, top_flr_aer, top_cap_delete and 18 more
   * - ``cov_r6_flr_with_tags``
     - R6. FLR of a function that holds tags
     - top_flr_traffic, top_flr_aer, top_review_stale_write,
       top_review_restore, top_flr_many, top_cap_flr and 20 more
   * - ``cov_r6_cc_disable_with_tags``
     - R6. CC.EN cleared for a function that holds tags
     - top_ctrl_reset, top_shutdown, top_flr_aer, top_cov_fence,
       top_cov_shutdown, top_mix_a and 5 more
   * - ``cov_r6_fence_flushes_parked``
     - R6. The fence walk finds parked CQEs of a fenced function
     - top_flr_aer, top_cap_flr, top_wake_flr
   * - ``cov_r7_abort_meets_cpl``
     - R7, collision. A single-tag abort and a back-end completion of that tag
     - top_timeout_abort, top_cov_fence, top_trk_timeout,
       top_trk_timeout_small, top_mix_a, top_mix_busy and 4 more
   * - ``cov_r7_whole_func_abort``
     - R7. A whole-function abort is sent to the back end
     - top_flr_traffic, top_ctrl_reset, top_shutdown, top_offline,
       top_flr_aer, top_errors and 32 more
   * - ``cov_r8_read_beats_eight_cycles``
     - R8. The data mover accepts read beats on eight consecutive cycles
     - top_smoke, top_pf_vf1, top_pf_vf1_small, top_admin, top_admin_poll,
       top_invalid_db and 75 more
   * - ``cov_r9_full_chunk_unaligned``
     - R9. A 512-byte segment at a host address that is not 32-byte aligned
     - top_smoke, top_pf_vf1, top_pf_vf1_small, top_admin, top_admin_poll,
       top_invalid_db and 95 more
   * - ``cov_s1_gen_check_fails``
     - S1. A generation check fails
     - top_quarantine, top_cov_gen, top_trk_gen_edge
   * - ``cov_s1_fw_xfer_refused``
     - S1. A firmware transfer is refused
     - top_flr_aer, top_quarantine, top_cov_gen, top_trk_gen_edge,
       top_mix_a, top_mix_small and 1 more
   * - ``cov_s2_clear_with_busy_arbiter``
     - S2. A function clear reaches the arbiter while it is busy
     - top_flr_aer, top_errors, top_review_lists, top_review_stale_write,
       top_flr_many, top_cap_flr and 12 more
   * - ``cov_s3_chunk_fenced``
     - S3. A chunk ends with the fenced status
     - top_flr_traffic, top_ctrl_reset, top_offline,
       top_review_stale_write, top_flr_many, top_trk_flr and 12 more
   * - ``cov_s4_shutdown_with_held_admin``
     - S4. Shutdown of a function whose only tags are outside the drain
     - top_shutdown
   * - ``cov_s5_parked_cqe_of_deleted_sq``
     - S5. A release drops a parked CQE whose SQ was deleted
     - top_queue_delete, top_review_admin_reserve, top_cap_delete,
       top_park_cap_delete, top_wake_sq_delete, top_wake_sq_delete_s11 and
       2 more
   * - ``cov_s6_primary_restore_ok``
     - S6, collision. ``RSC_PRIMARY_RESTORE`` is accepted
     - top_review_restore, top_pf_flex, top_pf_flex_wide
   * - ``cov_s6_primary_restore_refused``
     - S6, collision. ``RSC_PRIMARY_RESTORE`` is refused with
       ``RSC_ERR_SEQUENCE``
     - top_review_restore
   * - ``cov_col_doorbell_fenced_func``
     - Collision of a doorbell and an FLR or CC.EN 1 to 0. A doorbell reaches
       the queue contexts for a fenced function
     - top_wake_flr, top_pf_many_queues, top_cov_fence, top_trk_flr,
       top_trk_flr_busy_small
   * - ``cov_col_two_cqes_one_cq``
     - Collision of two CQEs to one CQ. Two CQEs of one CQ in consecutive
       stages, the second posted
     - top_pf_vf1, top_pf_vf1_small, top_invalid_db, top_reset_traffic,
       top_dma_error, top_r2_doorbells and 105 more
   * - ``cov_col_online_waits_set_count``
     - Collision of ``RSC_SET_COUNT`` and ``RSC_ONLINE``. ``RSC_ONLINE`` waits,
       or a ``FW_RSC_GO`` is refused, while ``RSC_SET_COUNT`` runs (section
       4.2)
     - top_cov_msix
   * - ``cov_col_rsc_meets_msix_bar``
     - Collision of a resource change and an MSI-X BAR access of the function
     - top_cov_msix, top_cov_rsc_msix
   * - ``cov_col_unmask_meets_vector``
     - Collision of an entry unmask write and a vector event of the function
     - top_cap_late_return, top_wake_stale_giveback,
       top_wake_stale_giveback_twelve, top_cov_msix, top_mix_small
   * - ``cov_col_fmask_meets_vector``
     - Collision of a vector event and a Function Mask or MSI-X Enable change
       of its function
     - top_cov_msix
   * - ``cov_col_fw_cpl_during_fence``
     - Collision of a firmware completion and a reclaim. A firmware completion
       while a function is fenced
     - top_cov_fence, top_cov_queue, top_trk_flr, top_trk_flr_s2,
       top_trk_flr_rand, top_trk_flr_small and 7 more
   * - ``cov_col_qcmd_fenced_func``
     - Collision of a firmware queue command and a reclaim. A queue command for
       a fenced function
     - top_cov_fence, top_cov_queue
   * - ``cov_col_apb_meets_host_write``
     - Collision of an APB write and a host register write in one cycle
     - top_pf_vf1, top_pf_vf1_small, top_admin_poll, top_invalid_db,
       top_reset_traffic, top_r4_refuse and 72 more
   * - ``cov_col_sq_delete_meets_doorbell``
     - Collision of a queue deletion and a doorbell. A tail doorbell to an SQ
       taken or held after its deletion command (section 4.2)
     - top_cov_queue
   * - ``cov_col_doorbell_during_create``
     - Collision of a queue creation and a doorbell. A doorbell to a queue
       taken or held while its creation runs (section 4.2)
     - top_cov_queue
   * - ``cov_col_flr_during_create``
     - Collision of a queue creation and an FLR of its function
     - top_cov_queue
   * - ``cov_col_timeout_meets_cpl``
     - Collision of a timeout event and a back-end completion
     - top_timeout_abort, top_trk_timeout, top_trk_timeout_small,
       top_mix_a, top_mix_busy, top_mix_slow and 3 more
   * - ``cov_col_timeout_during_reset``
     - Collision of a timeout and a function reset. A timeout event of a fenced
       function
     - top_cov_fence, top_mix_a
   * - ``cov_col_flr_joins_reset``
     - FLR of a function that is already fenced by a controller reset or
       shutdown
     - top_cov_fence
   * - ``cov_col_cc_disable_during_shutdown``
     - CC.EN cleared while CSTS.SHST is 01b
     - top_cov_shutdown
   * - ``cov_col_primary_set_applied``
     - Collision of ``RSC_PRIMARY_SET`` and a primary FLR. The primary
       allocation is applied after an ``RSC_PRIMARY_SET``
     - top_review_restore, top_pf_many_queues
   * - ``cov_col_tag_free_meets_gen_check``
     - A tag is freed and checked in the same cycle
     - top_cov_gen
   * - ``cov_col_vector_of_fenced_func``
     - Collision of a vector event and a function reset. A vector event of a
       fenced function
     - top_ctrl_reset, top_review_restore, top_wake_flr,
       top_pf_many_queues, top_trk_flr, top_trk_flr_busy and 3 more
   * - ``cov_col_delete_meets_cap_hold``
     - Collision of an SQ deletion and the SQ held aside by the parking cap.
       The deletion reaches a slot held at its CQ's cap
     - top_review_admin_reserve, top_cap_delete, top_park_cap_delete,
       top_wake_sq_delete, top_wake_sq_delete_s11, top_wake_cq_recreate and
       1 more
   * - ``cov_iso_sq_limit_put_back``
     - Isolation. An SQ held aside at FETCH_SQ is put back onto its ready list
       after one of its fetch slots is freed
     - top_pf_vf1, top_pf_vf1_small, top_reset_traffic, top_dma_error,
       top_r1_sq_head, top_r2_doorbells and 67 more
   * - ``cov_iso_read_limit_other_passes``
     - Isolation. The oldest data read waits at its function's READ_FUNC limit
       while a read of another function takes a read slot past it
     - top_flr_traffic, top_perf_write, top_ctrl_reset,
       top_review_stale_write, top_flr_msix, top_trk_collide and 14 more
   * - ``cov_cap_held_other_granted``
     - Parking cap. An SQ is held aside at its CQ's cap while another SQ is
       granted
     - top_fairness, top_review_admin_reserve, top_flr_many,
       top_cap_return, top_cap_return_small, top_cap_charge and 34 more
   * - ``cov_cap_held_put_back``
     - Parking cap. An SQ held aside at its CQ's cap is put back by the wake of
       the CQ
     - top_fairness, top_review_admin_reserve, top_flr_many,
       top_cap_return, top_cap_return_small, top_cap_charge and 39 more
   * - ``cov_cap_admin_held``
     - Parking cap. An admin SQ is held aside at the fixed cap of its CQ
     - top_cap_admin, top_park_cap_admin, top_trk_gen_edge
   * - ``cov_sgl_ctx_write``
     - SGL. A command context with the SGL flag set is written to the PRP engine
     - top_sgl_shapes, top_sgl_shapes_small, top_sgl_pf_vf1,
       top_sgl_pf_vf1_small, top_sgl_type, top_sgl_type_small and 30 more
   * - ``cov_sgl_three_segments``
     - SGL. The third or a later segment of one chunk
     - top_sgl_shapes, top_sgl_shapes_small, top_sgl_pf_vf1,
       top_sgl_pf_vf1_small, top_sgl_len, top_sgl_len_small and 20 more
   * - ``cov_sgl_bucket_segment``
     - SGL. A Bit Bucket segment, which moves no data
     - top_sgl_shapes, top_sgl_shapes_small, top_sgl_pf_vf1,
       top_sgl_pf_vf1_small, top_sgl_len, top_sgl_len_small and 10 more
   * - ``cov_sgl_closing_segment``
     - SGL. The last segment of a chunk carries a fault after an earlier
       segment of the chunk
     - top_sgl_len, top_sgl_len_small, top_sgl_g5, top_sgl_g5_small
   * - ``cov_sgl_split_4k``
     - SGL. A segment ends at a 4 KiB host boundary and the next segment of
       the chunk starts there
     - top_sgl_shapes, top_sgl_shapes_small, top_sgl_pf_vf1,
       top_sgl_pf_vf1_small, top_sgl_type, top_sgl_type_small and 28 more
   * - ``cov_sgl_status_type``
     - SGL. A chunk ends with ``CHUNK_SGL_TYPE``
     - top_sgl_type, top_sgl_type_small
   * - ``cov_sgl_status_seg``
     - SGL. A chunk ends with ``CHUNK_SGL_SEG``
     - top_sgl_seg, top_sgl_seg_small
   * - ``cov_sgl_status_num``
     - SGL. A chunk ends with ``CHUNK_SGL_NUM``
     - top_sgl_num, top_sgl_num_small
   * - ``cov_sgl_status_len``
     - SGL. A chunk ends with ``CHUNK_SGL_LEN``
     - top_sgl_len, top_sgl_len_small
   * - ``cov_sgl_status_gran``
     - SGL. A chunk ends with ``CHUNK_SGL_GRAN``
     - top_sgl_gran, top_sgl_gran_small
   * - ``cov_room_one_func_low``
     - Room. The bit of one function is low while another bit is high
     - top_sgl_shapes, top_sgl_shapes_small, top_sgl_pf_vf1,
       top_sgl_pf_vf1_small, top_sgl_type, top_sgl_type_small and 31 more
   * - ``cov_room_all_low``
     - Room. Every bit is low after initialization
     - top_sgl_g4, top_sgl_g4_small, top_mix_sgl, top_mix_sgl_busy,
       top_mix_sgl_small, top_mix_sgl_small_collide and 2 more
   * - ``cov_room_request_on_rise``
     - Room. A request is first presented in the cycle its function's bit
       rises
     - top_sgl_shapes_small, top_sgl_pf_vf1, top_sgl_pf_vf1_small,
       top_sgl_g4_reset, top_mix_sgl, top_mix_sgl_small and 1 more

4.1 Directed collision tests
----------------------------

The tests below set up the cases that the rest of the list does not reach.
Each runs on the small build and a fixed seed in ``make test``, and checks
the outcome that the interface specification gives for its case. Where a
collision depends on the cycle two requests meet, the test sweeps the delay
of one request over a range of cycles. The table gives each test with its
set-up and the points it is written for.

.. list-table:: Directed collision tests
   :header-rows: 1
   :widths: 20 55 25

   * - Test
     - Set-up and checks
     - Points
   * - top_cov_gen
     - A Get Features is completed by firmware while the host memory model
       holds the B response of its CQE. A queue command on its tag and
       generation starts from 40 cycles before to 60 cycles after the B
       response. The command stopped being live when its completion was
       taken, so every one must be refused. A queue command on the tag of a
       request firmware still holds must pass and fail its QID check. A late
       transfer on the freed tag must be refused, and a late completion must
       write no CQE.
     - ``cov_s1_gen_check_fails``, ``cov_s1_fw_xfer_refused``,
       ``cov_col_tag_free_meets_gen_check``
   * - top_cov_fence
     - Controller reset of VF 1 with the back end stopped, so the reset
       waits for its whole-function abort. During the wait a doorbell of
       VF 1 must be dropped with ``EVT_INVALID_DB_REG``, a queue command for
       VF 1 on a live tag of the primary must end with Invalid Queue
       Identifier or success and leave no queue, firmware completes a held
       request of VF 1 and an admin command of the primary, CSTS.RDY must
       stay 1, and a held command of VF 1 passes the timeout. An FLR then
       joins the reset, and ``flr_done_o`` must pulse exactly once, after the
       back end runs again, with CC, AQA and CSTS at their reset values. No
       command of VF 1 may complete to the host.
     - ``cov_col_doorbell_fenced_func``, ``cov_col_qcmd_fenced_func``,
       ``cov_col_fw_cpl_during_fence``, ``cov_col_timeout_during_reset``,
       ``cov_col_flr_joins_reset``
   * - top_cov_shutdown
     - A command held by the back end keeps CSTS.SHST of VF 1 at 01b after
       CC.SHN is written, with no ``EVT_SHUTDOWN``. CC.EN is then cleared, and
       CSTS must read 0 when CSTS.RDY falls, with the controller reset events
       posted and the held command never completed to the host.
     - ``cov_col_cc_disable_during_shutdown``
   * - top_cov_queue
     - A doorbell to the primary's SQ 1 is swept across its creation and
       across its deletion, and an FLR of VF 1 is strobed 0 to 5 cycles after
       the go of its SQ creation. A doorbell 8 or more cycles ahead of the
       creation's go must be dropped, and one after the creation's CQE must
       be taken. No command rung after a deletion started may complete to the
       host. No queue of VF 1 may survive the FLR.
     - ``cov_col_flr_during_create``, and the two doorbell points of
       section 4.2
   * - top_cov_msix
     - An entry unmask and a Function Mask change are swept across the
       vector event of a CQE, and each event must give exactly one message
       with the pending bit clear afterwards. Reads of VF 2's table start 0 to
       5 cycles after the go of a change of its VI count between 2 and 4,
       and must return the entry either absent or masked with address and
       data 0. A second ``FW_RSC_GO`` is written while a resource command
       runs.
     - ``cov_col_unmask_meets_vector``, ``cov_col_fmask_meets_vector``,
       ``cov_col_rsc_meets_msix_bar``, and
       ``cov_col_online_waits_set_count`` of section 4.2
   * - top_cov_rsc_msix
     - The reads of top_cov_msix start 0 to 8 cycles after the
       ``FW_RSC_CMD`` write, so they also reach the MSI-X unit before and
       with the command. Both the command and the read must end, with the
       outcomes of top_cov_msix.
     - ``cov_col_rsc_meets_msix_bar``

4.2 Collisions resolved ahead of the unit
-----------------------------------------

Three points watch a collision that the block resolves before it reaches
the unit the point was first bound to. Each is bound so that it sees the two
requests meet where the block resolves them, and its tests check the outcome
the interface specification gives there.

``cov_col_online_waits_set_count`` sees a second resource command meet a
running ``RSC_SET_COUNT``, either as ``RSC_ONLINE`` waiting at the resource
manager or as a ``FW_RSC_GO`` written while the status shows busy. Firmware
starts a resource command only by ``FW_RSC_GO``, and a go while busy ends
with PSLVERR and changes nothing (interface specification, section 9.8), so
one resource command is offered at a time. top_cov_msix writes the second go
while the first runs and checks the PSLVERR.

``cov_col_doorbell_during_create`` and ``cov_col_sq_delete_meets_doorbell``
see a doorbell to the queue taken or held by the queue contexts while its
creation runs, or within four cycles after its deletion is accepted. The
doorbell path holds doorbells while a queue command changes the contexts,
and a doorbell that arrives while a creation runs waits and then updates the
new queue (interface specification, section 13). In top_cov_queue the
doorbell channel's ready is low from the acceptance of each queue command to
its done. The test sweeps a doorbell across each creation and deletion and
checks, at each offset, the outcomes that section 13 allows.

4.3 Scatter gather lists and room bits
--------------------------------------

The SGL points watch the context write to the PRP engine, the segment
stream from the PRP engine to the data mover and the chunk status on
``chunk_done``. A tag counts as SGL from the context write that carries
its SGL flag until the next context write of the tag. The segments of one
chunk leave the PRP engine back to back, so a segment belongs to the chunk
of the segment before it when its ``first`` flag is clear and it carries the
same tag and handle. The three-segment, closing and 4 KiB points count
segments of SGL tags only, although a PRP chunk never has more than two
segments.

``cov_sgl_split_4k`` is hit by two data segments of one chunk, the first
ending at a multiple of 4096 and the second starting at that address.
Because the segment stream does not mark descriptor ends, the point also
counts a Data Block that ends at a 4 KiB boundary followed by one that
starts there.

The room points read ``be_xfer_room_o`` and the ``be_xfer`` port. The bits
are held low through reset and initialization, so ``cov_room_all_low``
counts only after a bit has been high. The function of a request is taken
from its tag's command on ``be_cmd``, as in the testbench's check of the
room rule. A request is first presented when it is valid and was not held
in the cycle before. The unit row trk_room runs the tracker alone, outside
``hn_nvme_fe``, and so hits none of these points.

5. Design cover points
======================

The RTL holds 233 design cover points (``HN_COVER``) that the coverage run
counts, and two are hit by no row. ``c_wr_two_sweeps`` of the register
decode marks a write that sees two sweep requests and is checked only by the
assertions of the turns. ``c_step_owed`` of the resource pool marks a move
step taken on its owed turn while a doorbell or queue-creation lookup asks.
No simulation row makes a lookup ask in that cycle, and the pool's formal
cover runs reach it (``c_port_wait`` of ``vq_cover`` ends a wait of one cycle
behind such a step). The points of the MSI-X unit's turns, which mark a BAR
request behind a step of a walk or a slot take and a scan step without
message room, are reached by the rows of its unit testbench
(``dv/unit/msix``): ``msix_clear_turn``, ``msix_scan_turn``,
``msix_scan_room`` and ``msix_slot_turn``. That testbench also counts each of
them from the terms of its property and fails the row that should reach it
when it is not hit. ``c_park_full`` of the PRP engine is
hit in its unit testbench, where firmware transfers fill the slot kept for
firmware, but not in ``hn_nvme_fe``, where it cannot be reached. It counts all 24 park
slots in use. A park slot holds a back-end chunk from its request to its
last segment, and the room bits of interface section 8.5 keep those
requests at 20 (``ROOM_TOTAL``). Firmware starts a transfer only when its
last one is done, so it holds at most one slot. At most 21 of the 24 slots
are therefore in use in ``hn_nvme_fe``. The unit testbench of the engine has
no room bits, so its back-end chunks fill up to 23 and a firmware transfer
the last. The four below
are hit by tests written for them, each of which checks the outcome in the
cycle of the case.

.. list-table:: Design cover points with tests of their own
   :header-rows: 1
   :widths: 24 36 40

   * - Cover point
     - Case
     - Test and checks
   * - ``c_two_free`` (``hn_sq_fetch``)
     - The last SQE of a read is handed off and a give-back of the same
       function is loaded in one cycle, so the function's slot count falls
       by two
     - sqf_two_free: function 5 at a limit of two slots. Both slots must show
       free in the cycle that both outputs take their new values, and the
       room of the function must return in the cycle after. The model of the
       slot limit checks the counts and rooms in every cycle.
   * - ``c_two_falls`` (``hn_sq_arbiter_limit``)
     - The arbiter sees two fetch slots freed in one cycle
     - sqa_limit_meet: a hand-off of SQ 1 and the give-back of the deleted
       SQ 2, both of function 1, at a limit of two slots. Both slots must
       show free together and the room must return in the cycle after. The
       same case also hits ``c_two_free``.
   * - ``c_hold_release_meet`` (``hn_sq_arbiter_limit``)
     - A pop holds an SQ aside at FETCH_SQ in the cycle a fetch slot of the
       same SQ is seen freed
     - sqa_limit_meet: SQ 6 holds four slots when FETCH_SQ falls to one, and
       the SQE register is taken twice, the gap swept until the meet. In the
       cycle after the meet the SQ must still be held aside with no put-back
       pending, so that it waits for its next release, and every entry of
       the SQ must still be handed off in order.
   * - ``c_del_clear`` (``hn_queue_ctx``)
     - A function clear while an SQ deletion waits for its drain
     - top_cov3_del_clear: the back end holds two commands of VF 1 SQ 1 while
       that SQ is deleted, and VF 2 is reset by FLR. ``flr_done_o`` of VF 2
       must pulse while the deletion still waits. The deletion must end with
       success only after the back end completes the held commands, whose
       CQEs must not reach the host, and VF 1 SQ 2 and VF 2 must run again.

A clear of the deleted SQ's own function also stands for the unlink of the
SQ (``hn_queue_ctx.sv``, line 337). That case needs the deletion to be still
waiting for the arbiter's unlink when the function's reset reaches its
clear. The arbiter pops a deleted SQ that is still listed as soon as a pop
can start, and a pop waits only while the grant, reservation or charge of
the last grant is not taken. top_cov3_del_clear clears another function,
and top_cov3_unlink_clear is written for this case.

In top_cov3_unlink_clear the host parks every SQE read of VFs 2 and 3, which
then hold all 16 fetch slots at the reset slot limits, and a grant of VF 4
waits for a slot. VF 1 SQ 1 is listed with three commands at a tag limit of
2, which leaves VF 1 only its admin reserve, and firmware deletes the SQ. The
checks are listed below.

- The deletion has not ended 500 cycles after its start, while SQ 1 holds no
  tag, so it waits for its unlink.
- The FLR of VF 1 ends, and the deletion then ends with success before the
  host answers the 16 reads, with VF 4 SQ 1 still unread.
- No command of the deleted SQ reaches the back end, and no tag of VF 1 is
  left after the FLR.
- Every parked command and the waiting command of VF 4 complete once the
  host answers, and VFs 1 to 4 then run traffic again.

In the test the arbiter sends no unlink report for the slot while the
deletion is pending (the branch at line 334 is not taken), so the clear is
the only unlink. The arbiter also marks the dead, listed slot at the same
clear and reports its unlink some cycles later, so the outcome alone would
be the same without the branch at line 337. That the branch is taken is
shown by the coverage data of the row, with ``c_del_clear`` and the branch
each hit once.

6. Limits and known issues
==========================

Verilator draws other random numbers than the simulator for the same seed, so
a test can take another path under coverage than in ``make test`` and fail in
one and pass in the other. Toggle, expression and FSM coverage are not
measured. The data of a test that exceeds the script's time limit (1,800 s)
is lost, and the run then exits with status 1.

The known issues are listed below.

- The three points of section 4.2 see their collisions where the block
  resolves them, ahead of the unit they were first bound to. No stimulus at
  the ports can make the two requests meet inside that unit.
- Several points read internal signals of the arbiter, the command tracker,
  the completion engine and the data mover (``hn_cov_bind.sv``). A change of
  those units can leave such a binding on a signal that no longer exists,
  which stops the build, or on one whose meaning has changed, which a review
  of the binding must catch.
- No test-plan point covers a PRP list read held at its function's bound of
  two while another function's list read issues. top_sgl_iso_list holds a
  list read at the top level, without a point that counts the case. The case
  is checked by the unit rows prp_held and prp_held_busy.
- No test-plan point covers a function at its FETCH_FUNC limit while
  another function is granted, or two grants of SQs of one CQ within four
  cycles. Each isolation row has one SQ per function, which stops at
  FETCH_SQ first, and the parking-cap rows grant the SQs of a capped CQ
  further apart. top_cov3_unlink_clear holds VFs 2 and 3 at FETCH_FUNC
  while VF 4 is granted, but without a point that counts it. The fetch
  limit case is checked by the unit rows sqa_limit and sqf_limits.
