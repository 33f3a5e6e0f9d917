Balikesir-ACC verification plan
===============================

The block is verified at the top level against a transaction-level reference model
written from the interface specification, by engineers who do not read the RTL. Units
that are hard to reach from the ports also have testbenches of their own. Where the
model and the RTL disagree, the specification decides which of them is fixed.

Reference model
---------------

The reference model is written in C and called from the testbench over DPI. It keeps,
for every sector that a test touches, the global value history: the values each agent's
copy (the two instances and the host model's own agent) and memory may hold. Every engine
read beat is checked against it. The ownership history, which agent holds the sector in
which state as seen in grants and snoop responses at the host ports, is kept by the host
model of the bench, which checks the single-writer invariant at every grant and snoop
response.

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
configuration, or ``BK_CFG_SMALL`` through its ``SMALL`` parameter. A test that needs the
small configuration names the file list ``dv/tb/tb_small.f`` in ``dv/tests.mk``
(``NAME_LIST``), which sets that parameter. Around them:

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
   in which the engine's response ready was high. The engine drivers check the same bound
   while each request is open, counted from its acceptance or from the last cycle in which
   its port's response ready or the instance's host or AXI ready inputs were low, so a
   request that stays open past the bound after a release fails the test at once. They keep
   a watchdog of (2 x ``mshrs`` + 44) host round trips besides, which names a request that
   never completes.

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
   * - ``fill_count_dropped``
     - grants under an idle id and grants that name sectors not asked for, of one to four
       sectors: the error is recorded, nothing is installed and the host-fill counter rises by
       the installed sectors only
   * - ``error_count_burst``
     - four failed AXI writes of a flush answered in four consecutive cycles while one to four
       write-back acknowledges for free tracker entries arrive 2 cycles before to 4 after the
       first: ERR_COUNT and the error counter count every error, and ERR_ADDR holds the first
   * - ``victim_offer_phase``
     - ``BK_CFG_SMALL``: a dirty line and three clean lines fill a set and a fifth read must
       evict the dirty one, swept over 8 to 14 cycles of host reply delay and 0 to 5 cycles
       between the steps, on sets of both pipes at once as well; every request within the
       completion bound
   * - ``victim_offer_random``, ``victim_offer_random_long``, ``victim_offer_random_long_2``
     - ``BK_CFG_SMALL``: rounds of five to nine stores and reads on one set from random ports
       with a host reply delay drawn for every step, then random traffic, for 40,000, 60,000
       and 80,000 cycles on three seeds; every request within the completion bound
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
   * - ``fp_ways``
     - all four ports miss on fresh lines of one set, so that the set stays full and every
       freed way is wanted by parked and new misses
   * - ``fp_merge``
     - three ports read single sectors of as many lines as the set has ways while the third
       agent takes them away, so that their entries keep merging, and port 0 misses on other
       lines of the set
   * - ``fp_replay``
     - three ports add to one sector of two lines while port 0 reads it and the third agent
       snoops the lines, so that the reads replay among the adds
   * - ``snoop_storm``
     - the host keeps six snoops to clean sectors of pipe 0 outstanding, one per answered snoop,
       while three ports stream whole-line reads, and eight reads of port 0 must complete
       within the completion bound
   * - ``snoop_dirty``
     - seven snoop-invalidates to lines of pipe 0 with four M sectors, and one snoop to a clean
       sector, in consecutive cycles while four ports stream full-line reads. The clean snoop
       must be answered within 64 cycles of its first valid cycle.
   * - ``snoop_burst``
     - while four ports stream full-line reads that hit, the host sends bursts of eight snoops in
       consecutive cycles to clean sectors of lines of one pipe, one bank or all four, both kinds.
       Every snoop is answered within 64 cycles of its first valid cycle and of its acceptance.
   * - ``store_holdback``
     - a write and a read of port 0 wait behind its own miss of one sector while port 2 streams
       whole-line writes to the line, and the start of port 1's stream of whole-line writes to it
       is swept one cycle a round across the fill and the replays. Ports 1 and 3 also stream
       whole-line reads of the pipe in one pass, so that refused replays claim their slots, and
       port 3 streams writes to the line in the other. Every round ends within the completion
       bound, and the read returns the write's data.
   * - ``merge_bound``
     - in ``BK_CFG_SMALL``, every sector of eight lines (eight MSHR entries) is read, snooped away
       right after its acknowledge and read again, so each entry keeps merging new sector
       requests, while port 0 reads fresh lines that each need an entry. Every request of port 0
       completes within the completion bound.
   * - ``bound_throttle``, ``bound_throttle_small``
     - in the default configuration and in ``BK_CFG_SMALL``, every port of both instances turns its response ready off and on at random, first while
       the instances and the third agent write, add and read a few lines under host snoops, then
       while they miss over twice the cache. Every request completes within the completion bound
       counted from its acceptance or from the last rise of its port's ready, whichever is later.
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
   * - ``axi_decerr``
     - the same with every injected error answered DECERR instead of SLVERR
   * - ``error_fill_merge``
     - a failed device read of sector 0 while a write of another port to sector 1 of the line
       reaches the pipe at offsets from 8 cycles before the read data to the end of the fill
   * - ``cov_snoop_evict``
     - stores overfill one set of both instances while the third agent reads, owns and
       snoops the same lines with every snoop sent to both, and the request channel is held
       at random, so snoops of both kinds meet dirty sectors in the victim buffer, before and
       after capture, and in the write-back tracker
   * - ``cov_flip_storm``
     - two device-window pages flip back and forth every few hundred cycles under traffic
       from four ports, so flips in both directions start with misses and fills of the page
       in flight
   * - ``cov_device_snoop``
     - snoops of both kinds to device-bias lines with dirty, clean and absent sectors, each
       answered with the error bit and error 5, then reads and adds of the line see its data and
       the flip back to host bias writes the dirty sectors to device memory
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
   * - ``edge_evict_host``, ``edge_evict_device``
     - a read miss that must evict a line with two dirty sectors, and a read, write or add
       of an evicted or another sector placed one cycle later each round, from one port and
       from three, until past the write-back's release
   * - ``edge_snoop``, ``edge_stream_snoop``
     - the same eviction with a snoop of the sector or the line swept across it, without
       and with full-line streaming on all four ports
   * - ``edge_flip``
     - flips of the evicted line's page swept across the eviction and its write, both
       directions, with a host snoop after each flip to host bias
   * - ``order_fill_sweep``, ``order_hold_sweep``
     - requests of one port to a sector swept across the fill of an earlier miss to it,
       without and with the port's responses held
   * - ``order_mshr_sweep``
     - a new miss, store and read swept across the first retirement of a full MSHR file
   * - ``order_ar_sweep``
     - device-bias misses with the AR channel held and released at every offset, R beats
       back to back and out of order
   * - ``order_stream_sweep``
     - host and device fills at spacings of 1 to 8 cycles under full-line streaming
   * - ``order_flip_sweep``
     - flips of a page started at every offset from the acceptance of misses to it

The sweep tests fail when an offset of their window was never reached, so a timing change
cannot move them off their corner unnoticed. The ``edge_*`` tests also run in the reduced
configuration (``_small``).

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

Functional coverage
-------------------

Covergroups in ``dv/tb/bk_tb_cover.sv`` are sampled from the ports of each instance. A
monitor per instance keeps the history of every sector the agent has touched, as the host
port and the AXI channels show it. Grants install S or E, and memory fills install E (only
the first and last sector of a burst, because the sectors between them may be dropped
beats). Snoop responses, write-backs and W beats take the sector away. A store's move from E
to M is taken when the dirty data leaves the agent, because the response of a multi-sector
store does not tell when each sector took effect. A clean sector that the block drops
without a message is seen only when the agent requests it again or a snoop finds it absent,
and it is then counted as a drop. The reference model keeps values only, not states, so it
is not a source of these points.

Some bins need state that the ports cannot show, and for them ``dv/tb/bk_tb_cover_bind.sv``
binds a probe to the port list of a unit (never to its logic):

* ``bk_tag_decide``: the tag state, pending mask, victim-buffer and tracker lookups of each
  snoop as it passes the tag pipe. They tell a snoop-invalidate of an E or S sector from one
  to an absent sector, a dirty sector in the victim buffer from one in the array, and (with
  ``victim_take``) whether the victim was still to be captured.
* ``bk_tag_pipe``: the bank command and miss outputs, which give hit, miss and upgrade per
  operation.
* ``bk_mshr``: the replay requests of the wait buffers and the free-entry signal.

Bins are read from Verilator's coverage data: ``make coverage`` ends with ``dv/cover_bins.py``,
which lists every bin of the ``cg_cov_`` covergroups with its count from the merged
``coverage.dat`` (in ``bins.txt`` of the coverage folder) and fails on a bin that is neither
hit nor named in this section as not hit. The default simulator keeps no coverage database,
so for runs there ``+cover_trace`` makes the bench print every sample (``make test
TESTS=... TOP_ARGS=+cover_trace``), and ``dv/cover_trace.py`` maps the samples of the run
logs to the same bins, with the same names and the same check.

The specification gives no port event for the retirement of an MSHR entry, so an entry
counts as busy from its first request to the completion acknowledge of its last granted
sector, or to the last beat of its AXI reads. The clause of the victim-buffer row of the race
table about an entry that loses every sector to snoops and sends no write-back has no bin of
its own. ``dr4_victim_taken`` checks it.

The counts behind the table come from the default simulator: 27 top-level tests on their
fixed seeds, run with ``+cover_trace`` and read by ``dv/cover_trace.py``. All 153 bins
(crosses and the coverpoints under them) are hit there. In the Verilator run of ``make
coverage`` over every top-level test, 141 of the 153 bins are hit. These twelve are not,
although the traced runs of the same tests hit them, and the cause has not been found:

* the whole of ``cg_cov_mshr_full``, which samples through the probe bound to ``bk_mshr``:
  ``cg_cov_mshr_full.cp_full_replaying.ports[0]``,
  ``cg_cov_mshr_full.cp_full_replaying.ports[1]``,
  ``cg_cov_mshr_full.cp_full_replaying.ports[2]``,
  ``cg_cov_mshr_full.cp_full_replaying.ports[3]``,
  ``cg_cov_mshr_full.cp_full_replaying.ports[4]``,
  ``cg_cov_mshr_full.cp_no_entry_replaying.ports[0]``,
  ``cg_cov_mshr_full.cp_no_entry_replaying.ports[1]``,
  ``cg_cov_mshr_full.cp_no_entry_replaying.ports[2]``,
  ``cg_cov_mshr_full.cp_no_entry_replaying.ports[3]`` and
  ``cg_cov_mshr_full.cp_no_entry_replaying.ports[4]``
* ``cg_cov_miss_bias.x_op_bias.add_fp32_x_device`` and
  ``cg_cov_miss_bias.x_op_bias.add_int32_x_device``

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - Covergroup
     - Bins
     - Hit by
   * - ``cg_cov_state``
     - agent 0 and 1 crossed with 14 moves: grant I to S, I to E and S to E, memory fill I to
       E, store E to M, snoop M to S, E to S, M to I, E to I and S to I, write-back M to I,
       memory write M to I, drop S to I and E to I
     - ``rand_long``, ``rand_share``, ``mshr_full`` (host moves), ``rand_dev``,
       ``cov_flip_storm``, ``flip_misses`` (memory moves of agent 0) and
       ``flip_device_owner`` (memory moves of agent 1)
   * - ``cg_cov_snoop``
     - snoop kind crossed with where the sector was answered: tags M, E or S, absent,
       pending read-shared or read-own, S with an upgrade outstanding, victim buffer before
       and after capture, write-back tracker, device-bias line
     - ``cov_snoop_evict``, ``rand_share``, ``dr3_snoop_capture``, ``dr4_victim_taken``,
       ``cov_device_snoop``, ``flip_device_owner`` (device line)
   * - ``cg_cov_race``
     - each row of the race table, for each snoop kind that the row names (14 bins)
     - ``cov_snoop_evict`` hits every bin except the device line, which
       ``cov_device_snoop`` and ``flip_device_owner`` hit
   * - ``cg_cov_flip``
     - direction crossed with misses outstanding to the page at the command, and direction
       crossed with write-backs outstanding to the page
     - ``cov_flip_storm``, ``flip_misses``, ``flip_race``, ``rand_dev`` (misses),
       ``flip_host_wb`` (write-backs)
   * - ``cg_cov_axi_err``
     - read SLVERR, read DECERR, write SLVERR, write DECERR
     - ``axi_err``, ``axi_decerr``
   * - ``cg_cov_err_code``
     - every code of ERR_STATUS (1 to 10), seen set in an APB read of the register
     - ``unexpected``, ``regs_top``, ``flip_device_owner``, ``flip_refused``, ``axi_err``
   * - ``cg_cov_mshr_full``
     - the number of ports with a replay request (0 to 4) while the MSHR file is full (every
       entry busy as the host port and the AXI read channel show them), and the same while the
       file offers no entry for a new miss
     - ``mshr_full`` (full while four ports replay), ``pipe_cases``
   * - ``cg_cov_access``
     - read, write, add FP32 and add INT32 against hit, miss and upgrade (a read has no
       upgrade, 11 bins)
     - ``basic_rw``, ``rand_long``, ``rand_dev``
   * - ``cg_cov_miss_bias``
     - each operation's misses under host and under device bias
     - ``rand_long``, ``rand_dev``, ``axi_err``

Line and branch coverage
------------------------

``make coverage`` builds every unit bench and the top-level bench in Verilator with line and
branch coverage (``--coverage-line``) and with the covergroups of the top-level bench
(``--coverage-user``), runs every test of ``make test`` on its fixed seed, merges the coverage
files with ``verilator_coverage`` and prints line and branch coverage per unit with
``dv/coverage_report.py``. The testbenches are left out by ``dv/coverage.vlt``. A failed test,
a missing coverage file or a line the script cannot read fails the target. The uncovered lines
and branches are written to ``build/coverage/holes.txt``, and the annotated sources to
``build/coverage/annotated``.

A source line counts as covered when any point on it is hit in any instance and parameter set.
A branch is an if or else arm, an arm of a conditional operator or a case item, counted once
over all instances and parameter sets. Verilator places no point on continuous assignments, so
they are not measured. The goal is 90 % line and 90 % branch coverage in every unit. The
simulation models of the library memories (``rtl/asap7``) are reported but not held to it,
and ``bk_cache`` and the packages carry no points. Every unit meets the goal in the figures
below, measured by ``make coverage`` on the released RTL over the 18 unit tests and the 66
top-level tests under Verilator. Every test passed but ``perf_miss_dev``, which misses its
throughput target as it does in the default simulator.

.. list-table::
   :header-rows: 1
   :widths: 22 30 16 16

   * - Unit
     - Files
     - Line
     - Branch
   * - port
     - ``bk_port*``
     - 99.6 % (1158/1163)
     - 98.0 % (335/342)
   * - tag
     - ``bk_tag*``
     - 100.0 % (580/580)
     - 96.5 % (136/141)
   * - data
     - ``bk_data*``
     - 100.0 % (368/368)
     - 100.0 % (145/145)
   * - mshr
     - ``bk_mshr*``
     - 98.9 % (938/948)
     - 96.8 % (274/283)
   * - host
     - ``bk_host*``
     - 100.0 % (335/335)
     - 99.3 % (143/144)
   * - mem
     - ``bk_mem*``
     - 99.6 % (276/277)
     - 99.4 % (153/154)
   * - evict
     - ``bk_evict*``
     - 100.0 % (576/576)
     - 99.5 % (199/200)
   * - maint and regs
     - ``bk_maint``, ``bk_regs``
     - 99.5 % (190/191)
     - 99.2 % (119/120)
   * - primitives
     - ``bk_fifo``, ``bk_rr_arb``, ``bk_ram_sp``, ``bk_ram_2p``, ``bk_rst_sync``
     - 100.0 % (63/63)
     - 100.0 % (40/40)
   * - macro models
     - ``rtl/asap7``
     - 100.0 % (30/30)
     - 100.0 % (20/20)

Verilator 5.052 records no count on a branch or case item whose whole body is a ``return``
in a function, so such arms show as holes even when they run (checked on a small model). The
holes and their reasons, as found before the last changes to the port, tag and MSHR units
(the run on the released RTL writes its own list to ``build/coverage/holes.txt``):

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Unit
     - Place
     - Reason
   * - port
     - ``bk_port_claim.sv`` 77 to 82
     - a refused maintenance or flip claim in a pipe with no capture or replay claim refused beside it; no test refuses those claims
   * - port
     - ``bk_port_arb.sv`` 282, if arm
     - a read booked no later than the write of the same sector in the early-read check; not reached
   * - port
     - ``bk_port_pick.sv`` 400, else arm
     - the maintenance wait count at its ceiling; no test holds the walker back that long
   * - port
     - ``bk_port_rsp.sv`` 219 and 220, first arms
     - an error beat offered together with main and side beats in the two source orders; not reached
   * - tag
     - ``bk_tag_decide.sv`` 436, else arm
     - an operation whose mask holds no valid sector at this check; not reached
   * - tag
     - ``bk_tag_state.sv`` 104, 105, 110 and 116, if arms
     - arms whose body is a ``return``, not counted by Verilator
   * - mshr
     - ``bk_mshr_wait.sv`` 200 to 207
     - case items whose body is a ``return``, not counted by Verilator
   * - mshr
     - ``bk_mshr_wait.sv`` 266, default
     - unreachable: an entry parked for order is ready at once, and the eighth code is never stored
   * - host
     - ``bk_host_snp.sv`` 297, else arm
     - an error slot picked while the error path is busy; not reached
   * - mem
     - ``bk_mem_flip.sv`` 289, default
     - unreachable: unused state codes of the flip machine, which reset leaves
   * - maint and regs
     - ``bk_maint.sv`` 174, default
     - unreachable: the fourth code of the walker state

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

CI runs ``make lint`` (Verilator and slang on each shipped build, the reduced layout build
included), ``make test`` (every unit and top-level test on fixed seeds in the default
simulator), ``make elab`` (synthesis lint: no latch, combinational loop, undriven or multiply
driven net), the ``smoke`` test under Verilator, ``make model MODEL_SIZE=ci`` (both Murphi
models at their reduced size), ``make formal`` and ``make mutants`` (every row of the mutant
table, and the equivalence proofs of ``make mutant-proofs``). Outside CI, ``make model`` runs
the models at full size, ``make coverage`` runs the whole suite under Verilator for line,
branch and covergroup coverage, ``make synth`` synthesizes the full design, ``make layout``
lays out the reduced build, ``make eqcheck`` checks the synthesized netlist against the RTL
and ``make gls`` runs top-level tests on the synthesized netlist.

The formal proofs cover the FIFO, the round-robin arbiter, the reservation table, the replay
order of the wait buffers, the life cycle of victim entries and tracker entries, and the
per-sector state update of the tag pipes. Exclusive ownership across agents and the
completion bound are checked by the Murphi models and in simulation, not by a proof of the
RTL.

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
``slot_table`` peaks at about 0.7 GB. A later run of all nine proofs, two at a time, took
172 s, and the rows of the victim buffer, tracker and tag state proofs give its times.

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
     - Every candidate, queue head, head prediction, credit, wait room and fill input is free,
       which covers every behaviour of the port's other parts, except that the offered fill's
       registered slots match its booking, as the fill unit registers them.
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
   * - ``evict_vb``
     - ``bk_evict_vb`` with ``bk_evict_pick`` and both ``bk_evict_send``, 2 victim entries, 4
       tracker entries, sector data tied to zero
     - An allocation takes an idle entry, and the two allocations of a cycle take different
       entries. An entry stays in use from its allocation until one free, which comes only when
       no sender holds it and every sector it held has left in its write-back or been taken by
       a snoop. The picker freezes only an entry in use that holds sectors and that no sender
       holds, and a sender drops or completes only an entry that it holds, so no completion
       frees an entry twice or frees a reused entry. No leak, as a consistency invariant: an
       entry is frozen exactly while a sender holds it, every capture in flight is owed by the
       bank and every pending snoop read by the snoop reader, an entry is busy only while in use
       or owed, and an emptied entry is freed within 4 cycles (``victims`` + 2).
     - The tag pipes allocate only the entry offered to them in the previous cycle, with dirty
       sectors and a line of their own sets, and never a sector that an entry in use holds for
       the same line (such a request waits for the entry). The arbiter grants only an offered
       capture. Capture data comes only for sectors in flight, and snoop reads only for queued
       jobs. Takes, tracker offers, read grants and ready signals are free. A host write-back
       is modelled as one beat per sector.
     - prove (PDR)
     - 30 s
     - pass
   * - ``evict_vb_progress``
     - as ``evict_vb``, with 1 victim entry
     - No leak, as bounded progress: an entry keeps uncaptured sectors for fewer than 16 cycles
       and stays frozen for fewer than 32, and an entry out of use stays busy for fewer than 16.
       With the properties of ``evict_vb`` this frees every entry and returns it to the offers.
       With 2 entries, bounds of 12, 24 and 12 and neighbours that answer in the cycle they are
       asked, the same proof passed in 346 s, too long for the target.
     - As for ``evict_vb``, and fair neighbours that answer within 2 cycles: the arbiter grants a
       capture, the bank returns capture data, the snoop reader reads a queued sector, the victim
       array grants a sender's read, the host or memory takes a sender's beat, and the tracker
       offers an entry to each pipe at least every other cycle.
     - prove (PDR)
     - 27 s
     - pass
   * - ``evict_track``
     - ``bk_evict_track``, 4 entries
     - Offers and allocations name free entries of the pipe's own half. An entry is in use
       exactly from its allocation until its write-back acknowledge, its AXI write response or
       its release as an empty message, so each of these frees it once and nothing else frees
       it. An acknowledge for an entry not in use, not yet sent, of a device line or beyond the
       last entry frees nothing and is reported as error 3 two or three cycles later, unless an
       AXI write error arrives in the same cycle, and every error 3 follows such an
       acknowledge. No leak, as bounded progress: every entry is freed within 12 cycles of its
       allocation.
     - The picker allocates the entry offered to the line's pipe in the previous cycle. The
       sender settles the mask in the next cycle (never widening it), releases only a settled
       empty message, and sends the first flit of a settled message with sectors once, from the
       host sender for a host line and the memory sender for a device line. The memory unit
       reports a write response only for a write that it carries. Host acknowledges are free
       (any ``txn`` in any cycle). Fairness: an entry waits at most 3 cycles in each phase.
     - prove (PDR)
     - 1 s
     - pass
   * - ``tag_state``
     - ``bk_tag_state`` with ``bk_tag_decide``, 4 sets (2 per pipe), 4 ways, lines of 4 tags
       per set, the tag array and the T3 registers of the pipe in the harness
     - A pending sector belongs to an active line, is never M, and is E only while held for a
       deferred primary. A line write names exactly one way, and every sector it writes goes to
       I, or from E or M to S or M. A line sits in one way of its set at most. A request or a
       snoop never reports a hit (in its bank command or in the hit count) on a sector pending
       in the MSHR file. The T2 view of any set, read from the flops and forwarded with the
       line write, PLRU write and install of its cycle, equals the flops a cycle later.
     - Ops belong to the pipe. A request carries its served sectors inside its mask with an open
       sector left, and failed sectors only on a replay. A deferred primary names sectors that
       its fill installed and left pending, in E or M for a store. Installs are for pending
       sectors of the pipe, install I on an error, hold nothing pending when they complete a
       store in M, never touch a sector that the line write of the same cycle writes, and
       release a line only when nothing else of it is pending and not in the cycle of a merge
       into it. Victim buffer, tracker, wait buffer, flip, walker and resource inputs and the
       set of the T2 view are free.
     - prove (k-induction, depth 4)
     - 8 s
     - pass

The concurrent copies of the last four proofs sit at the end of ``bk_evict_vb`` (allocations,
owed captures and snoop reads, busy entries, emptied entries), ``bk_evict`` (the entry life
cycle across the senders), ``bk_evict_track`` (offers, settling, sending, write responses and
error 3) and ``bk_tag_state`` and ``bk_tag_decide`` (written and stored sector states, T2
forwarding, hits on pending sectors). The bounds of the progress properties hold only under the
fair neighbours of the proofs, so simulation checks the emptied-entry bound alone. The neighbour
assumptions are asserted in the RTL too, with three exceptions: the release rule of
``tag_state``, because the install model of the ``tag_pipe`` bench releases a line while a merge
into it is in flight, which the MSHR file withdraws; the rule that a deferred primary names only
sectors that its fill left pending; and the victim buffer's capture data and snoop reads, which
are checked through the owed captures and snoop reads instead.

bk_home
-------

bk_home is verified on a standalone bench of its own, ``tb_home`` in ``dv/home``, against a
transaction-level reference model written from the bk_home interface specification and
the cache specification's host port, without reading the RTL. A second top,
``tb_home_small``, builds the same bench around ``BKH_CFG_SMALL``. The system test joins it
to the two ``bk_cache`` instances of ``tb_top``.

Reference model
~~~~~~~~~~~~~~~

The model is written in C and called over DPI at every handshake of the agent and memory
models. Every data value is self-describing: each 32-bit word of a sector is its version
number mixed with a hash of the line, sector and word, so a half sector decodes to the
version that wrote it or is rejected as data no agent wrote. For every sector the model
keeps the newest version, the version in memory, the state of every agent (I, S, E, M), the
agents that the home may list in its filter, the write-backs in flight and the granted
sectors not yet acknowledged. It checks:

* single writer or many readers across agents, after every grant and every write;
* every grant with data carries the newest version, and every grant follows the rules of
  its request (``excl``, ``datamask``, no-data upgrades);
* every dirty version is written to memory once and in order (a write must carry a version
  newer than memory's), a write-back is acknowledged and a no-data upgrade granted only once
  memory holds the data, and at the end memory holds the newest version of every sector
  that no agent holds in M;
* every request sector is granted within the completion bound *T*\ :sub:`c` of the
  specification, computed with the bench's own open requests per agent and counted from
  the later of its acceptance and the release of backpressure;
* a snoop goes only to an agent that may hold the sector: one that was granted it and has
  not answered a later snoop with I (silent clean drops leave it listed), one with a
  write-back of it in flight, or one whose write-back was acknowledged since the sector's
  last grant. It never names a granted sector before its acknowledge or a line in device
  bias, its id is not in use for that agent, and no agent has more than ``snoops`` open;
* a release ends the device bias of its line when the home takes it, so another agent can
  be granted or snooped on the line before the release is acknowledged, and the acknowledge
  must answer a release of a line that the agent owned when the release was taken;
* an error grant answers only a refused request, a line in device bias on another agent
  (or being taken by another agent's no-data upgrade, or whose release was not yet
  acknowledged when the request was accepted), or a sector whose memory read failed.

A write that memory answered with SLVERR marks its sector as lost, and the data checks of
that sector then accept any older version until it is written again.

Bench
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Behaviour
   * - agent models
     - One per port, with per-sector state I, S, E or M and a miss entry per line (txn 0 to
       127, several requests for disjoint sectors under one txn) and a write-back tracker of
       its own ids. Random read-shared, read-own (the sector becomes M at its grant), upgrade,
       write-back of dirty sectors through a victim stage that a snoop can empty, silent drops
       of clean sectors and flips (no-data upgrade of the 16 lines of a page, device-bias
       writes straight to memory, then the 16 releases). Snoops are answered by the cache
       specification's snoop table, with ``wbpend`` for a write-back on its way before or
       after the response. Acknowledges follow each grant within ``ack_delay`` cycles (20
       unless a test says otherwise), snoop responses go before acknowledges, and response
       and snoop readiness and request valid are throttled at random. Directed tests can
       hold an agent's request flits and acknowledges (letting a set number of one txn's
       acknowledges through), send one acknowledge per sector, choose a request's txn and
       narrow the txn pool.
   * - memory model
     - AXI4 subordinate with random latency per read and per write, bursts of different ids
       returned in any order, a write visible only when its B is due so that reads pass
       earlier writes, and SLVERR injected on reads and writes. The B responses of writes
       to one line can be held. It checks the burst format and the W strobes and last.
   * - APB driver
     - register reads and writes, the window and initialization.
   * - behavioural home
     - ``dv/home/fake/bk_home.sv``, an unbounded-filter home written from the specification,
       used by ``home_bench`` and ``home_system_bench`` to show that a failure belongs to the
       design and not to the bench. It has no evictions, so it does not run the capacity
       tests.

Concurrent assertions on the top check that every valid and payload from bk_home holds
until its ready and that no valid or ready is unknown.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Test
     - Top
     - Checks
   * - ``home_smoke``
     - ``tb_home``
     - one agent: reads, read-own, write-back and re-read of four lines
   * - ``home_basic``
     - ``tb_home``
     - random traffic of all nine agents on 256 shared lines, backpressure on every channel
       for the first half; snoops per request reported
   * - ``home_small``
     - ``tb_home_small``
     - the same on 512 lines with a filter of 32 lines, so nearly every miss evicts
   * - ``home_h1``
     - ``tb_home``
     - a write-back and another agent's read of the sector, with reads returned 4 to 12
       cycles after AR and writes 200 to 300 cycles after their last beat; then a flip of
       the page by another agent while the write-backs are open
   * - ``home_h2``
     - ``tb_home``
     - read-shared and read-own of different sectors of 16 lines from two agents, each
       needing a snoop of a third agent that answers after 60 cycles; ids and the limit of
       8 open snoops checked
   * - ``home_h3``
     - ``tb_home_small``
     - single-sector reads sweeping 256 lines per agent through a filter of 32 lines, with
       at least 0.9 back-invalidations per read in the second half
   * - ``home_h4``
     - ``tb_home``
     - read-own then write-back from all nine agents on the sectors of three lines; the
       completion bound checked for every request sector
   * - ``home_h5``
     - ``tb_home_small``
     - a read of the victim line by its holder and a read-own by an agent that never held
       it while the back-invalidation waits for a slow snoop response; a later reader must
       be snooped from the new owner
   * - ``home_ref_model``
     - ``tb_home_ref``
     - the reference model alone, fed legal flip and release sequences that it must accept
       and faulty ones that it must report: a release of a line never owned, a grant or
       snoop of an owned line before its release is taken, an error grant after the release
       is acknowledged, a second acknowledge and a device write after the release
   * - ``home_cases``
     - ``tb_home_small``
     - replays every counterexample of the home protocol model (``dv/tests/cases/home_*.case``,
       read at run time) after a reset, and fails on a line it cannot replay. Each request is
       sent when the case's home takes it, and every expected snoop, memory read or write,
       grant (data, exclusivity, status) and write-back acknowledge, and the bench agents'
       snoop answers, must be seen once. The cases' single way is reproduced by a third
       agent whose stalled grant keeps the other way of the set open. Data values are left
       to the reference model.
   * - ``home_flip``
     - ``tb_home``
     - flips both ways by two agents, each on two pages of its own, with seven other agents
       on the same lines, write-backs and holders in flight, error grants to the other agents
   * - ``home_flip_clash``
     - ``tb_home``
     - the same with both flipping agents on the same four pages, which software must not do;
       every request must still be answered
   * - ``home_errors``
     - ``tb_home``
     - wrong agent field, address outside the window, unmatched snoop response and
       acknowledge, write-back from a non-owner, memory read and write errors; each answered
       as the specification says and counted exactly once
   * - ``home_reset``
     - ``tb_home``
     - reset in mid-traffic three times, a request presented in the first cycle after reset
       (taken ``init_cycles`` to ``init_cycles`` + 4 cycles later) and an APB read
   * - ``home_latency``
     - ``tb_home``
     - request to AR, R beat to grant and request to snoop on an idle block
   * - ``home_perf_rd``
     - ``tb_home``
     - the random read-shared rate of the Performance section, after 45,000 cycles of
       warm-up over 65,536 lines, so the filter is full and every new line evicts
   * - ``home_wb_owner_end``
     - ``tb_home``
     - the new owner's write-back of a sector around the B that ends its read-own (the
       write of the old owner's snoop data), while a third agent's read-shared waits: the B
       and the first flit are placed 10 cycles apart either way and the flits 0 to 20 cycles
       apart, with five other agents busy on lines of their own. The reader must get the
       write-back's data and a later read-own must complete.
   * - ``home_wb_race``
     - ``tb_home``
     - the same meeting left to random delays of the acknowledge, eviction, snoop answer,
       request and B (50 to 160 cycles)
   * - ``home_ack_txn_reuse``
     - ``tb_home``
     - an agent acknowledges the last sector of a txn behind acknowledges of two other txns
       while seven, three or no other agents release 64 acknowledges each, and reuses the
       txn for another line 1 to 21 cycles later. No error, and the agent waiting for the
       first line gets every sector.
   * - ``home_rsp_ready_hold``
     - ``tb_home``
     - one agent holds ``agt_rsp_ready`` low with grants owed: another agent's read of an
       unrelated line must meet the request-to-AR and R-to-grant budgets, then with write-back
       acknowledges owed as well the other eight agents' random traffic must complete, and
       the holder completes once it raises ready
   * - ``home_snp_ready_hold``
     - ``tb_home``
     - the same with ``agt_snp_ready`` held low while back-invalidations of the holder's own
       lines wait for it
   * - ``home_race_random``
     - ``tb_home``
     - all nine agents on 24 lines with frequent write-backs, one acknowledge per sector and
       four txns each, so that write-backs meet snoops and txns are reused at once; every
       request must complete with no error
   * - ``home_slots_held``
     - ``tb_home``
     - one agent holds ``agt_rsp_ready`` low with 64 four-sector read-shareds owed, more data
       than the data buffer holds; other agents' reads, read-owns and write-backs and then
       random traffic must complete while it stays held, and it gets every sector once it
       raises ready
   * - ``home_ready_under_load``
     - ``tb_home``
     - nine agents with up to 40 requests open each over 600 lines and a memory of 250 to
       400 cycles: a monitor per agent fails any cycle of a low ``agt_req_ready`` or
       ``agt_srsp_ready`` under a valid flit past the bound of the Flow control section,
       except under a write-back, and checks that R and B are never refused
   * - ``home_release_error_ack``
     - ``tb_home``
     - releases with a bad mask, a wrong agent field or an address outside the window, of
       lines owned and not owned, and no-data upgrades with bad masks: one error each, every
       release answered by its write-back acknowledge and an owned line kept owned
   * - ``home_snoop_inv_kept``
     - ``tb_home``
     - a snoop-invalidate answered with ``kept_s`` after 0, 4 or 30 cycles: error 6 once, the
       answer taken as I without data, so that the filter no longer lists the agent
   * - ``home_error_pairs``
     - ``tb_home``
     - pairs of errors from two sources (ports, tables, memory) 0 to 3 cycles apart either
       way: both code bits set and ERR_COUNT raised by two each time
   * - ``home_snoop_data_held``
     - ``tb_home``
     - agents 1 to 8 hold 56 lines dirty, and agent 0 holds ``agt_rsp_ready`` low with
       read-owns of all 56, so their snoop data waits for its grants. 1,500 cycles later
       agent 2's read-shared of a line dirty in agent 4 and agent 3's write-back of a line
       must meet the budgets of an idle home (request to snoop 8 cycles, snoop data to
       grant 4, write-back flits taken in 9, its acknowledge within 16 cycles plus the
       memory's write latency, each plus 4 · ``agents`` cycles), and no ready may stay low
       under another flit longer than the Flow control section allows. The same probe runs
       first on the idle home. Everything completes once agent 0 raises its ready.
   * - ``home_wb_data_held``
     - ``tb_home``
     - the same with the owners' write-backs queued before agent 0's snoops, so that the
       owners answer ``wbpend`` and their write-back data goes to agent 0's transactions.
       Every owner's write-backs must be taken and acknowledged while agent 0 holds.
   * - ``home_snoop_room_held``
     - ``tb_home``
     - the same probe while five agents hold ``agt_snp_ready`` low with the snoops of 50
       lines owed, then while six agents hold both channels with snoops of each other's
       lines and 16 four-sector reads each owed, then while agent 0 holds
       ``agt_rsp_ready`` with the snoop data of 44 lines owed (176 slots) and agents 5 to 8
       hold ``agt_snp_ready`` with the snoops of 40 lines owed. The probe's agents take no
       part in the held traffic.
   * - ``home_error_once``
     - ``tb_home``
     - messages that break two rules of the error table at once (snoop responses, an
       acknowledge, write-backs, a release and requests): ERR_COUNT raised by one, exactly
       the first code that applies in ERR_STATUS and captured with its port and address, the
       message taken whole and answered as that code requires, and for snoop responses the
       snoop completed as I without data
   * - ``home_held_random``
     - ``tb_home``
     - random traffic of every kind while three agents hold ``agt_rsp_ready``,
       ``agt_snp_ready`` or both for 6,000 to 9,000 cycles at a time, some holders with
       snoop data of 56 lines owed, on lines that the other six agents never touch. Every
       request and write-back of the other agents must complete within 4,280 cycles (the
       completion bound for the bench's latencies, three agents per line and two rounds of
       each id pool), their readies may stay low at most 4 · ``agents`` cycles, and the
       reference model checks every grant
   * - ``home_b2b_line``
     - ``tb_home``
     - directed rounds in which two operations meet on one line, swept so that every offset
       from -3 to 3 cycles between them is seen at the ports: requests of four agents for one
       sector or for different sectors, 0 to 3 cycles apart, on a free line, a line held in M
       and a line shared by two agents of which one upgrades; the acknowledge of the line's
       previous transaction and requests for its sector and for a free sector, the
       acknowledge whole or per sector and its agent reusing the txn; the owner's write-back
       and its snoop response; a snoop response, with data or I from an owner that dropped
       its copy, and requests for the snooped and another sector; a request that evicts the
       first line filled in a full filter set and a request for that line or for another line
       of the set. Each round ends with a read-own of the whole line by an agent outside it.
       The order monitor checks every grant (below). ``home_b2b_line_2`` runs the same rounds
       with the variants of each offset moved on by one.
   * - ``home_b2b_random``
     - ``tb_home``
     - all nine agents at the bench's highest rate on four lines of one page, with four txns
       each, acknowledges and snoop answers after 0 to 3 cycles, flips of the page by one agent
       at a time and reads of eight more lines in each of two of their sets, so that the filter
       evicts them, for 10,000 cycles. Every request sector is checked against the completion
       bound for 21 requests open per agent (four and a directed read, and the 16 no-data
       upgrades of a flip) and the bench's latencies, which the test measures, and the order
       monitor checks every grant. ``home_b2b_random_2`` runs it on another seed.
   * - ``home_b2b_random_small``
     - ``tb_home_small``
     - the same with the three agents of ``BKH_CFG_SMALL``, whose eight transaction entries
       and two ways per set are far fewer than the agents' open requests and lines
   * - ``home_small_full``
     - ``tb_home_small``
     - 40,000 cycles of random traffic of the three agents on 48 lines, three to a filter set,
       with up to eight requests and write-backs open per agent, multi-sector read-owns of
       dirty lines, write-backs racing snoops, acknowledges and snoop answers after 0 to 30
       cycles, and random holds of ``agt_rsp_ready``, ``agt_snp_ready`` or both for 100 to
       500 cycles. The reference model checks every grant against the completion bound
       (578,940 cycles for eight open requests per agent and bench latencies of 256, 160 and
       256 cycles, which are checked), write-back acknowledges are held to the same bound,
       and no ready may stay low under a valid flit longer than 4 · ``agents`` cycles, or one
       cycle more under the second flit of a write-back or of a snoop response with data. The
       second flit of a write-back, where a wait for data-buffer room shows, is only reported
       while a channel is held and for 500 cycles after. No more than ``txns`` records may
       have a granted sector unacknowledged, and no AXI id may be reused before its last R
       beat or its B or lie outside its pool. The run must average at least twice ``txns``
       requests open and have a grant waiting on a held channel in a tenth of its cycles.
   * - ``home_small_edges``
     - ``tb_home_small``
     - directed rounds with the same checks. The eight transaction entries are held by
       unacknowledged grants, and a ninth request must not be granted. Each round then lets
       the oldest acknowledge go -6 to 6 cycles from a new request of another agent, of the
       acknowledged sector, or under the same txn reused the cycle after its acknowledge or
       later. Each new request must be granted within 64 cycles plus one snoop, two memory
       reads and one flit wait of the later of its request and the acknowledge. Both ways of
       a set are then held by unacknowledged reads with three reads of the set waiting for a
       way, and a fourth waiter joins -4 to 4 cycles from the first acknowledge. The waiters
       must be granted one per acknowledge, in their order. A read waits on a sector held by
       an unacknowledged grant, and a third agent's read of the sector arrives -2 to 12
       cycles after the holder's acknowledge. The waiter must be granted first and the
       newcomer only after the waiter's acknowledge. With every B held, whole-line
       write-backs go until one waits for room, then each round lets one B through -4 to 8
       cycles from another write-back, and every written line is read back. Last, agents 0
       and 2 hold ``agt_rsp_ready`` with snoop data owed and agent 2 ``agt_snp_ready`` with
       snoops owed, write-backs fill the rest of the buffer, and agent 2's answers with data
       arrive -6 to 6 cycles from agent 0's release.
   * - ``home_txn_mix``, ``home_txn_mix_small``
     - ``tb_home``, ``tb_home_small``
     - one agent's read-shared, read-own and upgrades of a held and of a lost copy under one
       txn, in all 24 placements on the four sectors, while other agents hold those sectors
       (in some rounds also every transaction entry) and release them together or a few
       cycles apart, so that the waiting requests of the txn are woken together. Then 20,000
       cycles of random traffic in which every agent shares its txns across request kinds on
       one more line than a filter set has ways. The reference model checks that every grant
       answers the sectors of one request, that ``excl`` equals ``granted`` for a read-own or
       upgrade and no other agent still holds such a sector, and that an upgrade of a copy
       still held comes without data. The random phase must reach one request per 50 cycles
   * - ``home_held_snp_room_small``, ``home_held_snp_room``
     - ``tb_home_small``, ``tb_home``
     - all agents but one (the probe) hold ``agt_rsp_ready`` and ``agt_snp_ready`` with
       snoops, memory reads and snoop data owed to them: the probe read-owns lines that they
       share, they read lines from memory and read-own the probe's dirty lines, and in one
       round the probe's reads evict lines that they hold. The probe's read-shared of a line
       that nobody holds, and its write-back, must be granted and acknowledged within the
       completion bound counted with the held agents left out (61,876 cycles in the small
       configuration, 95,696 with evictions, 770,320 in the default one). Once the readies
       rise every request must complete, the held agents get exactly the grants they are
       owed, and the reference model checks every grant
   * - ``home_axi_id_repeat``
     - ``tb_home``
     - random traffic for 20,000 cycles with memory latencies of 10 to 40 cycles, in which
       the memory follows 30 B responses and 30 last R beats, in the next cycle, with a
       second one of the same id while no transfer of that id is open. Each must be recorded
       as error 9 with address 0 and dropped: ERR_COUNT equals the number sent, ERR_STATUS
       shows code 9 alone, and the reference model and the counters hold
   * - ``home_snp_err``
     - ``tb_home``
     - snoop responses with ``error`` set: with ``kept_s`` to a snoop-shared, with data to
       a snoop-invalidate of a dirty line, with ``wbpend`` and no write-back, to a
       back-invalidation of a filter victim (alone, with ``wbpend`` and with data), with
       another ``mask`` than the snoop's, and with ``kept_s`` after a snoop-invalidate. Each
       case runs with the answer after 0 and after 12 cycles. Exactly one error must be
       recorded (11, or 3 or 6 where the precedence rule says so) with the agent and the
       address of the table, the response taken as I without data (the next request is
       granted memory's data without waiting, no memory write of the line, the agent not
       snooped again)
   * - ``home_ack_err_addr``, ``home_ack_err_waiting``
     - ``tb_home``
     - acknowledges with sectors that were never granted under their txn, in four agent,
       txn and mask cases, and of a finished and a never-used txn: error 4 must record the
       line of the txn, or 0 where the txn names no line, and the matching sectors must be
       acknowledged. ``home_ack_err_waiting`` sends such an acknowledge while every sector of
       the txn's request still waits for another transaction (it fails, see the known issues)
   * - ``home_system``
     - ``tb_top``
     - two ``bk_cache`` instances with bk_home as the home of the window lines (a router per
       instance sends them to agent ports 0 and 1, the rest to the host model): sharing and
       transfers on 512 window lines, scatter-adds on four lines, a flip of a window page to
       device bias and back, all read beats checked against the cache's reference model, and
       a maintenance flush of the window before the final sweep, so that every dirty window
       sector reaches memory through bk_home
   * - ``home_bench``, ``home_system_bench``
     - ``tb_home``, ``tb_top``
     - ``home_basic`` and ``home_system`` on the behavioural home

The order monitor of the two back-to-back tests watches the ports for the rules of the
Ordering section. A sector is granted to one agent at a time, from its grant to its
acknowledge. Once one sector of a request has been granted, the request has been decided, so
its sectors that still wait must not be granted first to a request accepted after that grant.
In ``home_b2b_line``, where few requests are open, a request accepted more than 16 cycles
before another agent's request for the same sector must also be granted first. A request whose
txn still has granted sectors without their acknowledge is held until they arrive, and so are
the agent's later requests, so they count from that acknowledge.

Every test ends by draining all traffic, checking the model's end state, and comparing the
home's counters (requests by kind, snoops, memory reads and writes, error grants) and its
ERR_COUNT with what the bench saw. A test fails when its own checks or the model's count is
zero.

Figures
~~~~~~~

Each figure is printed by its test as a ``FIGURE`` line (``make test TESTS=<test>``). The
targets are those of the bk_home interface specification, Performance section.

.. list-table::
   :header-rows: 1
   :widths: 34 16 18 32

   * - Figure
     - Target
     - Result
     - Test
   * - request to AR, no snoop
     - at most 8
     - 8 cycles
     - ``home_latency``
   * - R beat to first grant flit
     - at most 4
     - 4 cycles
     - ``home_latency``
   * - request to snoop
     - at most 8
     - 7 cycles
     - ``home_latency``
   * - random read-shared rate, filter full
     - at least 0.8
     - 0.50 sectors per cycle (fails)
     - ``home_perf_rd``
   * - back-invalidations per read, filter full
     - 1 (every miss evicts)
     - 1.00 (default), 1.00 (small)
     - ``home_perf_rd``, ``home_h3``
   * - snoops per request, sharing
     - reported
     - 1.29
     - ``home_basic``
   * - snoops open at one agent at most
     - at most 8
     - 8
     - ``home_h2``
   * - flips done, error grants to other agents
     - reported
     - 16 flips, 1,808 error grants
     - ``home_flip``
   * - worst request latency
     - bound 25,311,628
     - 719 cycles (``home_basic``), 1,055 (``home_h4``)
     - ``home_basic``, ``home_h4``

