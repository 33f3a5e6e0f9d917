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
   * - 533 MHz not met before repair buffering
     - ``make synth`` reports negative slack at the slow corner before repair buffering in
       several unit groups (figures in the README). The synthesis estimate after layout
       meets the 1876 ps clock with a small margin, and figures of identical RTL move by up
       to about 250 ps between runs. Two rounds of restructuring were made (arbitration
       checks formed a cycle ahead with registered queue heads, a four-stage accumulate
       lane, split counters). The remaining worst paths are the pick into the tag RAM
       address and the T1 registers, which is mostly fan-out, and the bias-table column
       select at the end of the same pick path.
   * - device-bias miss target missed
     - ``perf_miss_dev`` measures 0.858 sectors per cycle against the 0.9 of the
       specification after two rounds (an entry released in the install of its last fill,
       new misses admitted while free entries exceed the waiters, the request sent from the
       allocation cycle). About 122 of 128 entries are busy and an entry's whole cycle is
       about 149 cycles, where 0.9 needs about 142. The test is listed in
       ``dv/known_failing.txt``.
   * - completion bound not guaranteed by construction
     - The specification's bound holds in every test, but three patterns can exceed it:
       an MSHR entry kept active by continual merges while another request waits for an
       entry, a full set whose freed way is taken by another miss at every release (review
       case F6), and a claimed replay refused again by other ports' adds to its sector.
       Waits behind a flip or a walker hold are not in the bound's derivation either. Tests
       that throttle the response ready check the bound only from the last release.
   * - walker hold
     - While the walker holds a set, requests to lines of the range in that set wait up
       to one walk of the set. An AXI write error of a walk's write-back can be recorded a
       cycle or two after done is set.
   * - top-level bench under Verilator
     - The top-level bench passes Verilator's elaboration, but its C++ compile did not
       finish in 25 minutes, so no top-level test has run under Verilator and line and
       branch coverage of the top level is not measured.
   * - counter and error checks
     - ``counters`` checks hits, misses, memory fills, victim hits and AXI read errors
       against bounds and the other counters exactly. The CNT_HI snapshot is only seen with
       a zero high half. ERR_COUNT saturation, an error in the cycle of a clearing write and
       several errors in one cycle are not tested. The specification does not say whether
       hits are counted per pass or per request sector, whether unrequested beats of an
       AXI burst count as memory fills, whether an upgrade grant without data counts as a
       host fill, or whether an AXI read error counts per beat.
   * - AXI write errors
     - A failed AXI write leaves the data in the testbench memory, because the reference
       model cannot express a lost write. Only the error record and the counters are
       checked.
   * - tag pipeline counterexamples
     - ``pipe_cases`` replays the nine counterexamples of the tag pipeline model from the
       ports, sweeping each collision over the cycles around it. For ``pipe_dr1``,
       ``pipe_park_forward``, ``pipe_park_window`` and ``pipe_release_race`` the exact
       collision cycle cannot be observed at the ports, so only the outcome is checked.
   * - bank reads of missed sectors
     - The bank address comes from the slot bookings, so a booked sector that missed still
       reads its bank. The data is dropped, at a cost in power.
   * - coverage and formal
     - ``make coverage`` has not been run over the whole suite, and no formal target
       exists yet, so the 90 % line and branch goal and the formal properties are not
       shown.
   * - layout
     - No place-and-route target exists yet, so there are no routed figures, no
       equivalence check of a netlist and no gate-level test.
   * - waived mutants
     - m06 (victim buffer pick) and m29 (host snoop response) change only the reset value
       of a register that is reloaded before any use. They are waived in
       ``dv/mutants/waived.txt`` because their equivalence proofs did not finish (the
       checker could not read the host RTL).
   * - model run time
     - ``make model`` runs the host protocol model in about 220 s on eight threads, and
       the tag pipeline model, which now includes per-sector service, took 338 s on two
       threads. On a two-core machine both may pass the five-minute limit that the target
       enforces.
   * - random start state
     - The random register start state of ``rand_init`` is applied to the whole bench,
       not only to the two instances.
   * - reduced configuration
     - With ``BK_CFG_SMALL`` the pages of the window alias in the bias table, and a flip
       parks only requests to the exact page it flips.
