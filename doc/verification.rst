Verification
============

We check the block against one transaction-level C++ model written from ``doc/interface.rst`` by
engineers who did not read the RTL. The model lives in ``dv/model/``: the link source model
(``link_phy``), the receiver and FIFO (``frontend_model``), the references and their outcomes
(``decision_model``), and the timeline, lanes and records (``sched_model``, ``record_model``).
Expected values come from the model or from zlib for the CRC, never from the design.

Three Verilator benches drive the RTL from C++. Every bench compiles with ``--assert``, so the bound
checkers in ``dv/checkers/`` run in every test, and starts from random initial state
(``+verilator+rand+reset+2``). Each test ends with ``PASS`` or with the first mismatch as stimulus,
expected and observed, and has a cycle watchdog.

Benches
-------

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Bench
     - Design under test
     - What it drives and checks
   * - ``frontend``
     - one ``sgt_link_rx`` and its ``sgt_skew_fifo``
     - Link words from the source model with every error kind, the FIFO read side and capture port.
       Every entry, commit, error pulse, watermark and gap is compared with the model.
   * - ``decision``
     - sixteen ``sgt_skew_fifo``, ``sgt_horizon``, ``sgt_merge``, ``sgt_coinc``, ``sgt_cond``
     - Frames written straight into the FIFOs. Every reference's time, order, flags, masks, ranges and
       outcome and the per-condition counts are compared with the model.
   * - ``top``
     - ``sgt_central``
     - Sixteen links, an APB master through ``sw/sgt_regs.h``, a DAQ sink with backpressure, strobe,
       lane and record monitors. Strobe cycles, lane frames, records field by field and counters are
       compared with the model, and the targets are measured.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Bench
     - Tests
   * - ``frontend``
     - ``worked_example``, ``clean_random``, ``clean_burst``, ``err_crc``, ``err_malformed``,
       ``err_order``, ``err_range``, ``range_edge``, ``err_overflow``, ``err_overflow_hold``,
       ``err_sequence``, ``err_mixed``, ``rollback``, ``link_down``, ``offset_limits``,
       ``run_start_old``, ``reset_midframe``, ``random_init``, ``wm_invalid``, ``gap_queue``,
       ``burst_lag``
   * - ``decision``
     - ``burst9_ref``, ``burst64_ref``, ``burst9_other``, ``burst64_other``, ``hw_pending``,
       ``quiet_ref``, ``backlog``, ``edge_hw0``, ``edge_hw1``, ``edge_hw768``, ``wrap``, ``gaps``,
       ``late``, ``late_invalid``, ``dead_ref``, ``ref_late_catchup``, ``ref_late_rejoin``,
       ``random``, ``random_inhibit``, ``random_all``
   * - ``top``
     - ``latency_192``, ``latency_9600``, ``latency_9600_arrival``, ``bursts``, ``bursts_9600``,
       ``bursts_equal``, ``bursts_link_rate``, ``bursts_apart``, ``min_latency``, ``reset``,
       ``run_start``, ``accept_all_free``, ``accept_all_choke``, ``latency_change``, ``record_close``,
       ``apb``, ``apb_limits``, ``counters``, ``inhibit``, ``efficiency``

``dv/tests.list`` gives the seed of every run, and ``dv/known_issues.list`` names the tests that fail
for a listed reason. The README gives the measured figures.

Other checks
------------

- ``make model`` runs the Murphi model of the watermark protocol (``doc/model.rst``).
- The planted faults of ``dv/mutants/`` run in ``make check`` (``doc/mutants.rst``).
- No coverage run and no formal proof exist yet.
