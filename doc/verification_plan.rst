Balikesir-ACC verification plan
===============================

The block is verified at the top level against a transaction-level reference model
written from the interface specification, by engineers who do not read the RTL. Units
that are hard to reach from the ports also have testbenches of their own. Where the
model and the RTL disagree, the specification decides which of them is fixed.

Reference model
---------------

The reference model is written in C and called from the testbench over DPI. It keeps,
for every sector that a test touches, the global value history and the ownership
history: the value in each agent's copy (the two instances and the host model's own
agent) and in memory, and which agent holds the sector in which state as seen in grants
and snoop responses at the host ports. Every engine read beat is checked against it.

The specification leaves some orders free, so the model keeps per sector the bounded
set of values a read may legally return, and narrows it as completions are observed.
Requests of one port on one sector are applied in acceptance order. Requests of
different ports or agents are applied in any order, each sector of a request atomically,
and a multi-sector write may be seen partly. FP32 adds are computed with the host's
binary32 addition in round-to-nearest-even, with flush-to-zero and denormals-are-zero
off (checked at start) and NaN results replaced by 0x7FC00000. INT32 adds wrap.

Top-level bench
---------------

``tb_top`` holds two ``bk_cache`` instances (``AGENT_ID`` 0 and 1), default
configuration, or ``BK_CFG_SMALL`` by plusarg for quick runs. Around them:

* Four engine drivers per instance issue random mixes of reads, writes and adds over a
  configurable footprint, so that hits, misses, evictions and sharing between the
  instances all happen. Request valid and response ready are throttled at random.
* The host model is the home of every host-bias sector. It keeps a directory per
  sector, handles one transaction per sector at a time, sends no snoop to a granted
  sector before its acknowledge, and answers after a configurable round trip (200
  cycles by default) at the full link rate. It also acts as a third agent that issues
  random snoops and competing ownership requests. It checks every message it receives
  against the protocol (flit counts, masks, expected messages) and keeps the device
  ownership and release rules.
* The device memory model serves AXI4 with a 120-cycle latency, one beat per cycle,
  out of order across ids, and read and write errors injected at random or on chosen
  sectors and lines. It takes W beats ahead of their AW. It checks that every burst
  lies in a page the test gave device bias, that no sector is read twice at a time or
  read while a write of it is open, and the W strobes. It shares the backing store with
  the host model for the addresses of the device window.
* An APB driver per instance.
* Interface monitors with concurrent assertions on every port: valid held and payload
  stable until ready, no X on valid, and no transfer accepted during reset or
  initialization.

Invariants
~~~~~~~~~~

Every run checks three invariants:

1. A sector is held by one writer (E or M) or by readers only (S), across all agents,
   as seen from the grants and snoop responses at the host ports.
2. Every dirty sector value is written back exactly once or is still held. At the end
   of a test the host model snoops every sector an agent may hold and compares the data
   with the model. A second write-back of one value is an error.
3. Every accepted engine request completes within the completion bound of the
   specification. A monitor on every engine port counts each request from the handshake of
   its first flit, or from the last release of backpressure if that is later, to the beat
   with ``last``, and fails the test past the bound taken at the largest host round trip the
   test has used. Every test prints the worst figure, and also the worst count of the cycles
   in which the engine's response ready was high. The engine drivers keep a watchdog of
   (2 x ``mshrs`` + 44) host round trips besides, which names a request that never
   completes.

Tests
-----

Test names are those of ``dv/tests.mk``. Every test runs on a fixed seed with
assertions on and prints ``PASS`` as its last line.

Directed tests
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checks
   * - ``basic_rw``
     - read, write and add hits and misses on one instance, all lengths and alignments
   * - ``share_xfer``
     - sharing and ownership transfer of sectors between the two instances
   * - ``eng_err``
     - every engine request error, with the flits consumed and no side effect
   * - ``order_port``
     - same-sector order from one port, write then read, merged stores
   * - ``race_inv_rdown``
     - snoop-invalidate while a read-own for the sector is in flight
   * - ``race_upgrade``
     - one-sector upgrade racing snoops to the line's shared sectors, and a
       snoop-invalidate of the upgraded sector itself
   * - ``store_victim``
     - store to a line whose other sectors sit in the victim buffer
   * - ``victim_wait``
     - request to a sector held by the victim buffer and then by the tracker
   * - ``mshr_full``
     - all MSHR entries busy while all four ports replay
   * - ``dr1_order``
     - write parked as secondary then read of the same sector, and the same behind a
       full MSHR file
   * - ``dr2_rmw``
     - back-to-back adds and writes to one sector from one and from several ports
   * - ``dr3_snoop_capture``
     - snoop between eviction and capture of a dirty sector
   * - ``dr4_victim_taken``
     - snoops take every sector of a victim entry, more than eight times in a row
   * - ``dr9_sdb_mix``
     - store hits and store-miss fills on one port, random mix
   * - ``dr10_rsp_stall``
     - long response backpressure on one port while the others miss, deferred
       primaries and their acknowledges
   * - ``grant_err``
     - grants with status ERR, request completion with ERR, error recorded
   * - ``unexpected``
     - every unexpected host message is dropped, recorded and counted
   * - ``host_cases``
     - replays the counterexamples of the host protocol model (``dv/tests/cases/host_*.case``)
       that need no bias flip. The four flip cases are replayed by ``flip_device_owner``
       (``host_flip_error_grant``, ``host_release_race``) and ``flip_device_data``
       (``host_flip_memory``, ``host_release_after_axi``).
   * - ``pipe_cases``
     - replays every counterexample of the tag pipeline model (``dv/tests/cases/pipe_*.case``),
       each swept over the cycles of its collision, and prints each case with its outcome
   * - ``contention``
     - both instances and the third agent write and add whole lines of four lines while the host
       snoops them, at a 200-cycle and (``contention_slow_host``) a 600-cycle round trip,
       worst request latency against the completion bound
   * - ``flip_misses``
     - bias flips to device bias and back with misses outstanding to the page and engine
       traffic to it during the flip
   * - ``flip_device_owner``
     - device-bias owner kept by the host, other agent answered with an error grant (also
       for its own flip of the page), release at the flip back, and a snoop to a clean
       device-bias line answered with the error bit and error 5
   * - ``flip_device_data``
     - newest data in device memory before the no-data grant, write-back acknowledge
       after the data is in device memory
   * - ``flip_host_wb``
     - flip to host bias with device write-backs in flight, followed by a host snoop
   * - ``flip_refused``
     - flip command while a flip is busy and while the window is disabled, and a flip to the
       bias the page already has
   * - ``flip_race``
     - flips racing host snoops, a flush of a range containing the page and engine requests
       to it
   * - ``bias_init``
     - every page in host bias after reset, a reset during a flip and with device-bias lines
       dirty, and a flip issued right after initialization
   * - ``axi_err``
     - AXI read and write errors on chosen sectors and at random under traffic, errors on
       dropped beats, and R or B beats for idle ids
   * - ``rand_dev``
     - random traffic over a footprint half in device bias, with flips and flushes under
       traffic
   * - ``maint_flush``
     - flush of a range, quiet and under traffic into the range, with misses of the range
       outstanding when the walk starts, a device-bias page, an empty range and a command while
       busy. Every dirty sector of the range is written back once, nothing outside it, and done
       follows the last acknowledge.
   * - ``maint_inval``
     - the same for invalidate, which drops the dirty sectors of the device-bias page without a
       write-back
   * - ``regs_top``
     - reset values, access types, address decoding, PSLVERR, W1C, the range registers while
       busy, first-error capture, ERR_COUNT, every interrupt cause, the copy of FLIP_PAGE
   * - ``regs_header``
     - a register test in C through the macros of ``sw/bk_cache_regs.h``, which is also built
       as strict C11
   * - ``counters``
     - every counter against the traffic at the ports after a random mix with victims, snoops,
       grant and AXI errors and flips
   * - ``reset_mid``
     - reset asserted in mid-traffic, then normal traffic
   * - ``reset_walk``, ``reset_flip``
     - reset in mid-walk and in mid-flip, then every register at its reset value, the first APB
       transfer and engine request in the first cycle after initialization, and normal traffic
   * - ``apb_first``
     - APB transfers queued during reset: STATUS reads complete during initialization, the
       others after it
   * - ``reset_first``
     - request presented in the first cycle after initialization, STATUS read during it
   * - ``rand_init``
     - random initial state of both instances, then random traffic

Random tests
~~~~~~~~~~~~

``rand_small`` (reduced configuration, high contention), ``rand_share`` (two instances
on a small shared footprint) and ``rand_long`` (default configuration, large footprint,
all opcodes, backpressure and host snoops) run on several fixed seeds each.

Performance tests
~~~~~~~~~~~~~~~~~

Each prints its figure and fails below the target of the specification's Performance
section.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Measures
   * - ``perf_hit_latency``
     - read-hit latency
   * - ``perf_rd_hit``
     - random single-sector read hits from four ports
   * - ``perf_stream``
     - full-line streaming reads
   * - ``perf_miss_host``
     - host-bias misses with the 200-cycle round trip
   * - ``perf_miss_dev``
     - device-bias misses with the 120-cycle memory
   * - ``perf_store_miss_dev``
     - device-bias store-miss throughput (reported, no target)
   * - ``perf_scatter``
     - scatter-add link data per stored sector, per direction and total, host and
       device bias
   * - ``perf_store_miss``
     - store-miss throughput (reported, no target)
   * - ``perf_snoop_idle``
     - snoop latency to a clean sector on an idle block
   * - ``perf_snoop_load``
     - snoop latency under full-line streaming on four ports and under a burst of fills
       to one bank

Unit tests
~~~~~~~~~~

``ram``, ``fifo``, ``rr_arb`` and ``rst_sync`` check the shared primitives. ``port``
checks the arbiter and reservation table (slot conflicts, the read-modify-write hazard,
claims, responses, merged stores, hit latency), ``tag_pipe`` the outcome rules against a
behavioural pipe model, ``data`` the banks and fill pass against an array model,
``fpadd`` the accumulate lanes against the host's floating point, and ``evict`` the
victim buffer and tracker against a message model.

Cover points
------------

Each of these must be hit in the test suite:

* every snoop outcome row of the specification, for both snoop kinds
* every wait reason of the tag pipes (order, sector, victim, flip, walker hold, MSHR, ways)
* a deferred primary, and a fill that waited behind a snoop claim
* a victim entry freed by snoops alone, and a capture cancelled by a snoop
* MSHR file full, victim buffer full, tracker over half full, response buffer full
* a grant split into several grants, and a grant with data for a sector still held
* every error code
* every register and counter read and written
* a reset during each kind of outstanding transaction

Netlist checks
--------------

``make eqcheck`` proves synthesized netlists equal to the RTL at the default
configuration. The fakeram and fakeregfile macros are black boxes on both sides and are
compared at their pins. Registers need not pair one to one, but synthesis keeps the
polarity of each register, and the check runs from any power-up state of the netlist that
the RTL can also take. It passes only on a proof of equivalence: a difference, an
undecided result, a time-out or a missing report fails the target.

The whole netlist of about 946,000 cells did not finish within the check's budget, so
``make eqcheck`` works unit by unit: the reset synchronizer, the port unit, both tag
pipes, and the data, MSHR, host, eviction, memory, maintenance and register units. Each
unit is synthesized alone with the same script, constraints and parameters that
``bk_cache`` gives it, and its netlist is proved against its RTL. The top level of
``bk_cache`` holds only the wiring between the units. Note that the cells of a unit built
alone are not those of the whole netlist, which synthesis optimizes across the unit
borders, so the unit proofs cover the logic of each unit rather than the delivered netlist
itself. ``make eqcheck-design`` runs the check on the whole netlist of ``make synth``,
and ``make eqcheck-routed`` on the routed netlist of ``make layout``, against the RTL of
the layout's top and guided by the synthesis run that the layout started from.

``make gls`` runs ``smoke`` and a 2,000-cycle ``basic_rw`` on the netlists of both
instances (``AGENT_ID`` 0 and 1, default configuration), with the macros' simulation
models and the kit's cell models at zero delay. Every register and macro word starts
unknown. The reference model checks every read as in RTL simulation, and the bench fails
a run in which any valid, ready or other control output of ``bk_cache`` is unknown while
``rst_n`` is high.

Runs
----

CI runs ``make lint`` (Verilator and slang on each shipped build), ``make test`` (every
unit and top-level test on fixed seeds) and ``make elab`` (synthesis lint: no latch,
combinational loop, undriven or multiply driven net). Outside CI, ``make model`` runs the
Murphi models of the host protocol and the tag pipeline, ``make coverage`` measures line
and branch coverage in Verilator against a 90 % goal, ``make formal`` runs the SymbiYosys
proofs at reduced size, ``make mutants`` runs the 30 one-line faults of the mutant table
against their tests, ``make synth`` and ``make pnr`` build and time the netlist and the
layout, and ``make eqcheck`` and ``make gls`` check the netlist.

Formal proofs at the reduced configuration cover the wait-buffer order per port and
sector, exclusive ownership of a sector between the tag state and the host grants, no
MSHR target lost or duplicated, and completion within a bound. Each proof states its
depth when it is bounded, and each property also runs as concurrent SVA in simulation.

Formal proofs
-------------

``make formal`` runs one SymbiYosys proof per folder of ``dv/formal`` and passes only when every
proof ends in a pass. Each folder holds the ``.sby`` file and a harness module, which instantiates
the unit at a small size, holds the assumptions on its inputs and states the properties. The
proofs read the RTL through Yosys's SystemVerilog front end, which takes immediate assertions and
clocked assertions of one expression only. Every property is therefore stated again as a
concurrent assertion at the end of the RTL module, where the unit and top-level tests check it in
simulation. The harnesses also assert invariants of the unit's internal state through
hierarchical references, so that k-induction closes at a small depth. Every harness assumes reset
in the first cycle and nothing else unless its row says so. The run times are wall-clock times
of one ``make formal`` run with two proofs at a time on a loaded machine, which took 214 s in
all. On a less loaded machine ``slot_table`` took about 160 s and ``wait_order`` about 20 s, and
``slot_table`` peaks at about 0.7 GB.

.. list-table::
   :header-rows: 1
   :widths: 10 14 28 28 8 6 6

   * - Proof
     - Module and size
     - Properties
     - Assumptions
     - Mode
     - Run time
     - Result
   * - ``fifo``
     - ``bk_fifo``, 4-bit entries, ``DEPTH`` 1, 3 and 4
     - No push when full and no pop when empty. The level stays within ``DEPTH`` and equals the
       pushes less the pops. The head and its data stay while they are not taken. An item marked at a free choice of cycle leaves after exactly the
       items that were ahead of it, with its own data, so every item leaves once and in order.
     - none
     - prove (PDR)
     - 1 s
     - pass
   * - ``rr_arb``
     - ``bk_rr_arb``, ``N`` 3, 4 and 8
     - The grant is one-hot or zero, goes only to a requester and is given whenever a request is
       up. A requester that keeps its request up sees at most ``N`` - 1 taken grants of others, so
       it is granted within ``N`` grants.
     - none
     - prove (PDR)
     - 1 s
     - pass
   * - ``slot_table``
     - ``bk_data_sched`` with ``bk_port_arb`` (check, pick, claim and read-modify-write tracker),
       the full table of 12 resources, 32 slots and 4 claims
     - The two picks of a cycle book disjoint slots. No pick books a busy slot or a slot of the
       fill booked in the same cycle, and the fill books no busy slot. A slot of a valid claim is
       booked by no fill and by no pick but the claim's holder, so a slot claimed by a snoop is
       never taken by another class.
     - none. Every candidate, queue head, head prediction, credit, wait room and fill input is
       free, which covers every behaviour of the port's other parts.
     - prove (k-induction, depth 2)
     - 210 s
     - pass
   * - ``wait_order``
     - ``bk_mshr_wait``, ``wait_depth`` 4, 8 sets, with the replay slot of ``bk_mshr_replay``
       modelled in the harness
     - Every parked request is held until its replay ends, and a new one takes a free entry. The
       replay candidate and every grant name a held request that is not replaying, with its own
       line and open sectors. No request is offered or granted while an older request of its
       line still needs one of its sectors. The order lookup reports exactly the held requests
       of the line that share an open sector (for a replay, the older ones only).
     - The tag pipe parks a new request only when the buffer has a free entry, parks requests in
       acceptance order, and never both parks and ends one operation. A replay's outcome names a
       request that was granted and has not ended, carries its line and mask, serves no sector
       back, and still has an open sector when it parks again. A replay lookup names a request in
       flight. The replay slot takes the candidate while it is empty and not held by a deferred
       primary, and keeps it until granted. Wake-up events are free.
     - prove (k-induction, depth 3)
     - 68 s
     - pass
   * - ``replay_order``
     - ``bk_mshr_replay`` with its eight wait buffers, ``wait_depth`` 4, 2 MSHR entries, two
       buffers (pipe 0 port 0, pipe 1 port 2) checked
     - The ``wait_order`` properties through the unit's own routing and replay slots. A slot that
       is not a deferred primary holds a request of its own port that its buffer holds, that is
       not replaying and that no older request of its line holds back.
     - As for ``wait_order``, on the parks and lookups of the checked buffer's port. MSHR entries,
       deferred primaries and arbiter grants are free.
     - prove (k-induction, depth 3)
     - 104 s
     - pass
