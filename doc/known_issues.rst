Known issues
============

These items are open in the current state of the project. A release has none of the
missing features and no known data corruption or hang.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - range flush and invalidate
     - The maintenance walker is not built, so MAINT_CMD has no effect yet.
   * - bias flips
     - The bias-flip sequencer is not built, so no page can reach device bias and the
       device-memory paths are not exercised from the ports.
   * - device-bias tests
     - ``perf_miss_dev``, the flip tests and ``axi_err`` need the flip sequencer.
   * - tag pipeline model
     - The Murphi model of the tag pipeline, which covers DR1, is not written yet.
   * - mutant table
     - The 30 mutants are not drawn yet.
   * - coverage and formal targets
     - ``make coverage`` and ``make formal`` have no results yet.
   * - layout
     - ``make pnr`` has not been run.
