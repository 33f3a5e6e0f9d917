Known issues
============

These items are open in the current state of the project. A release has none of the
missing features and no known data corruption or hang. Figures name the make target that
measured them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - 533 MHz not met
     - ``make synth`` estimates a miss of 72 ps after layout (best of two rounds of
       restructuring, from 252 ps). Before repair buffering the worst paths are -542 ps in
       the port unit and -526 ps in the arbitration stage into the tag pipes' T1 registers,
       because the slot and hazard checks of the queue heads are still formed in the
       arbitration cycle (DR8 is only partly done: claims and credit are registered a cycle
       ahead). The data unit's accumulate lane is at -335 ps and the register file's 64-bit
       counter at -137 ps. The store-data read plan of the port unit adds up to -330 ps when
       that unit is synthesized alone.
   * - layout
     - No place-and-route target exists yet, so there are no routed figures, no
       equivalence check of a netlist and no gate-level test.
   * - walker does not park
     - A line in the range with an active MSHR entry is retried every eight cycles until
       the entry retires, as the specification requires, but new requests to that line are
       not parked meanwhile. A line that keeps missing can delay the walk without bound.
   * - device-bias and flip tests
     - The flip sequencer and the AXI4 paths are checked by the ``mem`` unit test only. No
       top-level test flips a page, misses under device bias or injects AXI errors yet, so
       the device-bias miss target (0.9 sectors per cycle with a 120-cycle memory) has not
       been measured, and the flip cases of the host protocol model
       (``host_flip_error_grant``, ``host_flip_memory``, ``host_release_race``,
       ``host_release_after_axi``) have no directed test.
   * - maintenance tests
     - The walker has no unit test and no top-level flush or invalidate test
       (``maint_flush``). The register header is not checked against the RTL by a test.
   * - tag pipeline counterexamples
     - The nine ``pipe_*.case`` inputs of the tag pipeline model are not replayed by a
       directed top-level test. The cases they stand for are reached by ``dr1_order``,
       ``dr3_snoop_capture``, ``dr4_victim_taken``, ``dr10_rsp_stall`` and the random
       tests.
   * - multi-sector stores under contention
     - A store that parks as a whole waits until all its sectors can be served in one
       pass, so on lines that both instances write it was seen to wait about 3,700 cycles
       (``share_xfer``). This is inside the completion bound but not starvation-free by
       construction.
   * - ``perf_scatter`` runs too long
     - The test measures and passes its figure, but its end-of-test drain (final snoops of
       every line the adds touched, checked by the reference model) has run past the
       wall-clock limit in some runs, so it is listed in ``dv/known_failing.txt``.
   * - coverage and formal
     - ``make coverage`` has not been run over the whole suite, and no formal target
       exists yet, so the 90 % line and branch goal and the formal properties are not
       shown.
   * - waived mutants
     - ``make mutants`` kills 28 of the 30 mutants. m06 (victim buffer pick) and m29 (host
       snoop response) change only the reset value of a register that is reloaded before
       any use. They are waived in ``dv/mutants/waived.txt`` because their equivalence
       proofs did not finish (the checker could not read the host RTL).
   * - model run time
     - ``make model`` runs the host protocol model in about 220 s on eight threads. On a
       two-core machine it may pass the five-minute limit that the target enforces.
   * - random start state
     - The random register start state of ``rand_init`` is applied to the whole bench,
       not only to the two instances.
   * - reduced configuration
     - With ``BK_CFG_SMALL`` the pages of the window alias in the bias table, and a flip
       parks only requests to the exact page it flips.
