Known issues
============

These items are open in release 1.0. Figures name the make target that measured them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - reduced build not laid out again
     - The reduced build has no layout of this RTL and of the present constraints, which
       give the port clock each corner's own tree arrival, so the paths between units have no
       layout. Its best layout (``make layout``, 50 % core utilization, on earlier RTL with one
       port-clock latency of 700 ps for both corners) misses setup at the slow corner by 18.6 ps
       (eight endpoints, ``eng_req`` inputs into the write side of the store-data buffer
       macros) and hold at the fast corner by 97.2 ps (``eng_rsp`` outputs).
   * - 533 MHz not met before repair buffering
     - The last ``make synth`` gives negative slack before repair buffering in u_port
       (-194 ps, an ``eng_req`` input into a registered check of the ingress), u_mshr (-73 ps,
       the arbiter's pick into the replay unit's record of fills in flight), u_tag_pipe
       (-61 ps, the T3 bank command into the probe result) and the arbitration path into the
       tag RAM address (-19 ps), while the estimate after layout meets the clock with 5 ps
       to spare. Figures of unrelated groups move by up to about 200 ps from one change to
       the next, because high fan-out nets are buffered differently.
   * - sign-off layout by unit
     - ``make pnr`` lays out the units one at a time at full size. ``bk_regs``, ``bk_maint``,
       ``bk_rst_sync``, ``bk_host``, ``bk_mem`` and ``bk_evict`` meet setup and hold at both
       corners, with every net routed and no DRC violation, and their routed netlists are
       proved equal to their RTL. After two layouts each, these misses remain, each given with
       its best figure. ``bk_mshr`` misses setup at the slow corner by 6.8 ps (the admission
       check from a new miss, on the RTL of the registered order lookup with the miss at 40 %
       of the cycle) and by 32.7 ps on this RTL (the memory unit's request ready into the send
       register, and the park of T3 into the ready flags of a wait buffer). ``bk_tag_pipe``
       (PIPE=0) misses by 48.5 ps at the slow corner and 25.4 ps at the fast corner on an RTL
       whose pick still passed through it into the bias table address, which this RTL no
       longer has, and by 5.1 ps on the tag RAM address from the pick, where the input buffer
       is followed by about 290 ps of hold buffers. The tag pipe of this RTL and the second
       tag pipe (PIPE=1) have not been laid out. ``bk_data`` missed setup at the slow
       corner by 402.3 ps on its first layout (the bank command into the macro address and
       enable, before the bank address select), and its layout of this RTL left 180 router
       DRC violations (96 shorts, the rest spacing), with the read data of a bank into the
       port return at -709.7 ps after global routing. ``bk_port`` misses setup at the slow corner by
       61.7 ps on the layout of this RTL (the replay operation input into the registered
       checks of the arbiter), with every net routed, no DRC violation and its netlist proved;
       its first layout stopped at pin placement, which the flow configuration now mends.
   * - port clock latency in the repair
     - The timer applies the port clock's early and late latency by the clock's role in a
       check, not by corner, so the repair after the clock tree works with the slow corner's
       tree arrival as the late latency and the fast corner's as the early one at both corners.
       Input hold at the slow corner, input setup at the fast corner, output setup at the slow
       corner and output hold at the fast corner are then tighter than they are, by the
       difference of the trees, and the repair may add cells that they do not need. The final
       report times each corner with that corner's own arrival, which gives the figures that
       sign-off judges.
   * - port budgets between units
     - Each side of a port between two units gets 40 % of the cycle by rule, except the short
       wires, whose two sides add up to one cycle. The budgets are not taken from the boundary
       slacks of a ``make synth`` run of the full design, and two units that both spend their
       share of another port leave 375 ps too little, so the unit layouts do not prove those
       paths between units. The hold repair pads inputs against a minimum input delay of
       40 ps, which on the tag RAM address of the tag pipe takes about 290 ps of the short
       side's fifth of the cycle.
   * - lookups a cycle ahead
     - The order lookup of the MSHR file and the victim buffer and tracker lookups are matched
       against the T1 operation and registered, which holds only while the pipes never stall.
       Assertions check it in simulation, and no proof covers the registered answers except
       the order lookup's replay proof. The bank address select of the data array relies on
       bookings being exclusive per bank and cycle, which an assertion checks in simulation
       only.
   * - gate-level random test
     - ``make gls`` runs ``rand_init`` (the random test ``rand_long``, 2,000 cycles) after
       ``smoke`` and ``basic_rw``, on the netlists of both instances from unknown state. It has
       not been run on this RTL, so the gate-level figures of the results are of earlier RTL.
   * - figures of the earlier RTL
     - The test figures and the sign-off layouts of ``bk_mem`` and ``bk_mshr`` are of this
       RTL, and so are the synthesis and test figures of bk_home. The layouts of ``bk_regs``,
       ``bk_maint``, ``bk_rst_sync`` and ``bk_host`` are of earlier RTL of those units, whose
       logic did not change since, the layout of ``bk_evict`` is of its present logic before
       the tag pipe's copies of the T1 operation, and the tag pipe row is of earlier RTL. The
       synthesis figures of the whole bk_cache (``make synth``), the layout of the reduced
       build, ``make eqcheck``, ``make gls``, ``make coverage`` and the full-size Murphi runs
       were not repeated after the timing changes of the lookups, the bank address and the
       memory unit's ready, so their figures are of earlier RTL. The tag pipeline model does
       not yet cover the hold-back of merges behind a device fill in flight.
   * - limits of the sweep tests
     - The eviction sweeps (``edge_*``) see the victim choice, the capture reads and the
       freeing of a victim entry only through their effect at the ports, so they cover those
       events by running every cycle after the trigger. Under streaming the write-back moves
       from round to round, and ``edge_stream_snoop`` reports the one to three cycles it
       missed per variant without failing. A read accepted in the first cycle after a flip
       command's APB transfer is not checked, because the specification gives no latency for
       the start of a flip. The rounds use a 12-cycle host round trip and a 16-cycle memory
       latency, one snoop at a time, and the default configuration runs part of the variants.
       ``order_mshr_sweep`` checks data and the completion bound but not that a freed entry
       goes to a waiting request before a new miss, which the ports do not show, and in
       ``order_stream_sweep`` the place of each fill against the streaming is left to random
       traffic.
   * - completion bound
     - The bound rests on four rules: a freed MSHR goes to a parked request before any new
       miss, only a waiter in its turn adds a sector to an entry while a request waits for
       one, misses and merges of a set queue behind its way waiters, which are woken one port
       at a time, and stores of other ports are held back from the sectors of a claimed
       replay. A claim
       ended by a snoop's override must be made again, which the derivation covers only
       through its constant. The flip and walker hold term is derived, not measured. The
       worst latencies seen are given by the tests that report them (``fp_merge``,
       ``fp_ways``, ``fp_replay``, ``merge_bound``, ``bound_throttle``, ``contention``).
   * - failed device fills
     - A failed fill does not enter the table of fills in flight, and the review found that a
       request to another sector of the line could merge into a freed entry before the install
       (design review G5). The RTL releases no entry at the booking of a failed fill, and
       ``error_fill_merge`` passes, so the case is not reproduced. It stays open until it is
       shown or ruled out.
   * - snoop claims
     - A snoop claim placed over claims of other classes ends those claims, so the snoop
       is booked when its claim falls due. This is asserted in simulation, but the proof of
       it did not close (induction) or finish (a bounded run reached step 10 of the 15
       needed), so it is not among the proofs. The holders of the ended claims must claim
       again.
   * - walker hold
     - While the walker holds a set, requests to lines of the range in that set wait up
       to one walk of the set. An AXI write error of a walk's write-back can be recorded a
       cycle or two after done is set.
   * - error records
     - An acknowledge error of the tracker that arrives while AXI write errors wait is
       recorded after them, so ERR_ADDR can hold the address of a later write error where the
       specification asks for 0. While eight or more acknowledge errors wait, no tracker entry
       is offered, so a host that sends bad acknowledges every cycle while AXI writes fail
       stops write-backs for that time.
   * - victim entry offers
     - When one victim entry is free and both pipes want it, the entry is offered to one pipe
       and handed to the other after 16 cycles, so an operation that needs it finds it only if
       it replays within 16 cycles (the replay interval is 6). This is asserted in the victim
       buffer, where an entry counts as free when it is not busy, its allocation is not arriving
       and no capture names it, and it is not proved. A pipe takes two entries in consecutive
       cycles only when a second free entry lets the offer move. When the holding pipe takes the
       lone entry in the cycle it is withdrawn, the waiting pipe gets the next free entry, which
       depends on the progress of write-backs.
   * - counter and error checks
     - ``counters`` checks hits, misses, memory fills, victim hits and AXI read errors
       against bounds and the other counters exactly. The CNT_HI snapshot is only seen with
       a zero high half. ERR_COUNT saturation, an error in the cycle of a clearing write and
       several errors in one cycle are not tested. The specification does not say whether
       hits are counted per pass or per request sector, whether unrequested beats of an
       AXI burst count as memory fills, or whether an AXI read error counts per beat.
   * - AXI write errors
     - A failed AXI write leaves the data in the testbench memory, because the reference
       model cannot express a lost write. Only the error record and the counters are
       checked.
   * - tag pipeline counterexamples
     - ``pipe_cases`` replays the nine counterexamples of the tag pipeline model from the
       ports, sweeping each collision over the cycles around it. For ``pipe_dr1``,
       ``pipe_park_forward``, ``pipe_park_window`` and ``pipe_release_race`` the exact
       collision cycle cannot be observed at the ports, so only the outcome is checked.
   * - power
     - A booked sector that missed still reads its bank, the tag RAM is read whenever a
       checked candidate is live, and a store-data merge read is issued for every write flit
       that may merge. The data is dropped in each case, at a cost in power.
   * - coverage run
     - No complete ``make coverage`` run has been made on this RTL. The covergroup, line and
       branch figures of the verification plan are of older RTL, on which 12 of the 153
       covergroup bins that the default simulator hits were missed under Verilator, and the
       reasons of the line and branch holes have not been derived for this RTL.
   * - snoop hold under Verilator
     - ``rand_dev`` built by Verilator with coverage failed the assertion ``a_hold_covers_head`` of
       the snoop unit (agent 1, from cycle 83,305) on earlier RTL, while the default simulator
       passes the same test. It has not been run under Verilator on this RTL, and the cause is
       not known.
   * - CI run time
     - ``make lint test elab`` aims at ten minutes and took about 24, together with the smoke
       test under Verilator, run by ``.ci/run`` with five tests at a time on an otherwise idle
       eight-core machine (the whole script took 32 minutes). Lint takes about 5 minutes and
       nearly all of the rest is the 153 tests, mostly the random and performance tests of the
       two benches, each of which also runs several threads.
   * - coverage in CI
     - CI does not run coverage yet. Running every test once in the coverage build was tried,
       but on the shared machine the top-level bench took 18 to 30 minutes to build and two
       builds of a unit bench ran out of memory, so its time in CI is unknown. The bk_home
       bench does not yet build cleanly under Verilator (a held response is reported to change
       before its ready), so the home agent's tests are not in the coverage run either.
   * - formal proofs
     - The wait-buffer proofs assume that the tag pipe parks a port's requests in acceptance
       order, which is checked in simulation only. They cover a wait depth of 4, and
       ``replay_order`` checks two of the eight buffers. The FIFO proof covers depths 1, 3 and
       4, not the 8 the design builds. The victim-entry progress proof runs with one entry
       (two entries passed in 346 s, over the run-time limit). Three assumptions of the victim
       and tracker proofs are not asserted in the RTL (a line released only when nothing of it
       is pending, a deferred primary naming only sectors left pending, capture data and
       snoop reads only when owed). The harnesses read internal register names, so a rename
       in a unit must be carried into its harness.
   * - mutant proofs
     - The equivalence proofs of m06 and m29 read the design with ``$onehot`` written out as
       an equivalent expression, because the proof front end does not take ``$onehot`` in
       logic. Both copies start in the same state except registers with an asynchronous
       reset.
   * - protocol models in CI
     - CI runs both models at a reduced size. The host protocol model then has one sector,
       so the two-sector cases are checked only by ``make model``, and the tag pipeline
       model leaves out wait-buffer overflow and liveness.
   * - functional coverage
     - Three covergroups need internal state and read it from the port lists of
       ``bk_tag_decide``, ``bk_tag_pipe`` and ``bk_mshr``. A clean drop is seen only when the
       agent asks for the sector again or a snoop finds it absent, a store's change to M is
       recorded when its dirty data leaves the agent, and the MSHR file counts as full from
       the first request of an entry to the acknowledge of its last granted sector, because
       the specification gives no port event for an entry's retirement.
   * - equivalence
     - ``make eqcheck`` proves the netlist of every unit, built alone at the default
       configuration, equal to its RTL. The whole full-size netlist (947,108 cells) gave no
       answer in 2,005 s, and a second run and the check of the routed netlist of the reduced
       layout were stopped without a verdict, so neither the delivered netlist nor a routed
       one is proved. A unit built alone is not the same cells as in the whole netlist, which
       synthesis optimizes across unit borders, the wiring of ``bk_cache`` is not proved, and
       the proofs are at ``AGENT_ID`` 0. In ``make gls`` the second instance only answers
       snoops.
   * - reference model
     - The C model keeps the value history, and the host model of the bench keeps the
       ownership history and checks the single-writer invariant. It holds at most 4,096 legal
       values per sector, and a test fails when a sector outgrows them. The adds of both
       instances and the host's agent to one sector under throttled responses pass that
       limit, so ``bound_throttle_small`` runs with a limit of 16,384.
   * - specification silences
     - The specification gives no clock latency and no input or output delay budget for the
       ports (the constraints assume 20 % of the period and a neighbour on the same clock
       tree). It does not say whether a store that changes no byte of a covered sector makes
       it dirty. The home interface specification does not say whether a request of an agent
       that is not held keeps the completion bound counted without the held agents when it
       waits for an eviction entry, or for data-buffer room that its own agent's transactions
       hold while they wait for a held agent. ``home_held_snp_room`` avoids both cases, and it
       checks the probe's read against that bound (61,876 cycles or more) although it is
       served in 40 to 60 cycles.
   * - bench limits of the new tests
     - The engine watchdog of the small configuration, (2 · 8 + 44) · 200 = 12,000 cycles, is
       below its completion bound of 12,400 cycles, so ``merge_bound`` and
       ``bound_throttle_small`` can flag a request that is still inside the bound; the victim
       offer tests raise it to twice the bound. The victim offer case is reproduced only in
       ``BK_CFG_SMALL``; the same pattern in the default configuration passed before and after
       the repair and is not a test. A dropped sector of an upgrade grant and a split grant
       with one part dropped are not tested.
   * - refused replay pattern
     - ``fp_replay`` builds its pattern, a replay that holds a claim among adds, in one to three
       cycles of a 30,000-cycle run, and whether it does depends on the bench's random streams,
       which any new process in the design or the bench shifts. It runs on seed 196, which
       builds the pattern, as do seeds 296, 396 and 496.
   * - random start state
     - The random register start state of ``rand_init`` is applied to the whole bench,
       not only to the two instances.
   * - reduced configuration
     - With ``BK_CFG_SMALL`` the pages of the window alias in the bias table, and a flip
       parks only requests to the exact page it flips.
   * - bk_home protocol model
     - The Murphi model of the home (``make model``) has one sector per line, channels one
       message deep, at most two agents with requests open at once, and two agents in the flip
       run, so it does not check H2, H4, the entry waiters, the snoop id pool or two agents
       flipping one page. Its completion bound check is a worst case over every traffic
       pattern, about 56,000,000 cycles by default, so it finds a hang rather than a slow path.
   * - bk_home sign-off
     - Line and branch coverage, covergroups, formal proofs and layout of bk_home have not been
       made, and its synthesized netlist has not been proved or simulated. ``make coverage``
       holds bk_home's files to the 90 % goal as well, so it fails until the bk_home
       benches run in the coverage build. The response credits per agent, the data-buffer
       minimums per agent, the data-buffer charge of snoop and write-back data per requesting
       agent, the R beat array, the ingress queues for held requests, write-backs and snoop
       responses, and the registered hand-over pick of the wait lists have not been reviewed
       by engineers outside the work that built them.
   * - bk_home mutants
     - Of the home agent's planted test bugs (m31 to m65; the lines of m39, m43, m46, m56 and
       m60 are gone), 28 are killed, m59 is waived and m61 is proved equivalent
       (``make mutants``). m59 changes which of two sources of the tables wins the first
       grant after reset, an order that the specification leaves free, and it has not been
       proved equivalent.
   * - bk_home tables, forwarded entries
     - A request that named an entry which has ended reaches the line's entry through the
       tables' record of the entries taken in the last three commands, which every request
       served on another entry renews. This rests on the pipe's bank check keeping the gaps of
       such a chain to two cycles. A write-back that names an ended entry does not renew the
       record, and whether it can then miss an open transaction entry of its line has not been
       shown either way (``a_wb_one_holder`` would fire).
   * - bk_home timing
     - ``make synth-home`` (default configuration) misses the 1876 ps clock before repair in
       every unit, the response unit by 5 ps. The data buffer is at -926 ps against the
       -932 ps that the logic of the write-back, acknowledge, response, flow-control and
       data-buffer repairs must keep, but at -965 ps in another run of the same data-buffer
       RTL, so it is not safely inside. The other groups keep theirs: the tables at -2,104 ps
       against -2,729 ps, pick to match at -1,296 ps against -1,582 ps, ingress at -1,303 ps
       against -2,189 ps and the directory pipe at -472 ps against -972 ps. The worst paths of
       the tables and of ingress each spend most of their delay on one unbuffered net. The
       design notes list the worst path of each unit. The netlist has 1,714,243 cells, 167,516
       of its registers in the tables.
   * - bk_home out-of-range read
     - The synthesis lint (``make elab``) warns of reads whose index can pass the end of an
       array that is not a power of two long: the tables' 1,296-entry record flags and 1,152
       write-back part counts, the wake unit's lists (``in_list``, ``way_woken``,
       ``entry_woken``), the snoop sender's 224 entry lines and candidates, the
       request table's open flags in ingress, the data buffer's 192 array flags
       (``from_memory``), the directory pipe's three candidate rows, whose 2-bit choice
       never reaches 3, and the RAM wrapper's row select where an array of bk_home takes three
       or eleven rows of macros. The reads that were checked are masked by a match or valid check, so
       no answer changes, but not every one has been checked, and the arrays should be sized to
       a power of two or the indexes bounded.
   * - bk_home memory error agent
     - Errors 7 and 8 are recorded with agent 0, not with the agent whose request or
       write-back the access served, because the memory requests from the tables
       (``bkh_mem_rd_t``, ``bkh_mem_wr_t``) carry no agent.
   * - bk_home malformed memory responses
     - An id counts as outstanding from the moment the tables hand its read or write to the
       memory unit, before its AR or AW handshake, so an R or B with the id of a burst that
       still waits for its AR or AW is taken as that burst's and not recorded as error 9. A B
       that arrives before every W beat of its burst has been sent is taken as its completion.
       An R burst with more beats than its length records no error: an extra beat on a sector
       of the line that was not read is dropped, and one past the line is caught only by an
       assertion. Found by reading the RTL, not sent by any test.
   * - bk_home reuse of an id
     - The specification drops a request whose ``txn`` names an open record of another line
       or with one of its sectors open (error 10). Ingress holds such a request for up to
       255 cycles first and takes it if acknowledges close the record meanwhile, because
       the agent's acknowledge can arrive after its next request on the other channel.
       The specification does not yet describe this wait.
   * - bk_home tables, per-record arrays
     - The write-back part counts (3 bits per agent and write-back id) and the list flags
       (one bit per record) are flops. Both stay under 4,096 bits with 9 agents, but not
       with the 16 agents that the package allows, where they must move behind the RAM
       wrapper.
   * - bk_home tables, acknowledge check
     - An acknowledge for a record whose last answer was the error grant of a bad request
       is taken without an error, whatever its sectors, because such a grant holds no entry.
   * - bk_home tables, eviction sectors
     - An eviction entry holds only the victim's sectors that have holders. The pipe takes
       all four as held when it forwards the eviction to younger operations, so a request
       for a free sector of the victim in those cycles is woken at once and goes through
       the pipe again.
   * - bk_home answer queues
     - The answers that need no entry (error grants of bad requests, acknowledges of refused
       write-backs and releases) wait in a queue of 288 places per agent. An agent that keeps
       sending bad requests while it holds ``agt_rsp_ready`` low, or reuses a write-back id
       before its acknowledge, can overflow its own queue, which only an assertion catches.
   * - bk_home write-backs into existing entries
     - A request behind a write-back whose awaited entry has ended is told to wait on that
       entry and is woken at once, which costs it one more pass through the pipe. The pipe
       does not mark the way of such a write-back open, so when the tables open a write-back
       entry for it on a line that has left the filter, their open-way mark names the victim
       way until that entry's B. An agent's second write-back of the same sector within two
       operations goes to the entry instead of being refused. The write-back moved to a new
       entry and the forwarding of awaited sectors are shown only in the unit benches
       (``home_tt``, ``home_dir``); the top-level test ``home_wb_owner_end`` does not reach the
       case.
   * - bk_home directory pipe, counts
     - The pipe still drives request and write-back counts on its ``evt`` output, which the
       top leaves unconnected because ingress counts requests, refused ones included.
   * - bk_home reduced configuration
     - With ``BKH_CFG_SMALL`` the page table has 256 entries indexed by the low 8 bits of
       the page, so pages 256 apart share their bias entry.
   * - ``home_perf_rd`` fails
     - Once the filter is full and every new line evicts one, eight agents reading at random
       get 0.50 sectors per cycle (``make test TESTS=home_perf_rd``) against the 0.8 of the
       bk_home specification. The same bench gets 1.00 before the filter is full. In the measured window every read evicted a
       line with a holder, and no eviction entry was free in 9,054 of 20,000 cycles, so the pipe
       held new requests back. With 32 eviction entries this rate means an eviction lives about
       64 cycles, most of it the snoop-invalidate round trip. The 0.8 target needs a shorter
       round trip or more eviction entries. The test is listed in ``dv/known_failing.txt``.
   * - ``home_ack_err_waiting`` fails
     - An acknowledge of a ``txn`` whose requests still wait for all of their sectors (in
       sector wait lists, for an entry or for a way) records ``ACK_MATCH`` with address 0,
       while the home interface specification (Errors and unexpected messages) asks for the
       line of the ``txn``. The tables find the line through the entry that last served the
       record, and a record that only waits has none, because the lists hold just the record
       number. Its line is kept only in the request records of ingress, whose read ports are
       taken. A mend needs a line store of every record in the tables (1,296 records of 20
       window-line bits, about 26 kbit of RAM, written by every request command) together with
       a mark of the records that wait, or a third copy of the request records in ingress. The
       test is listed in ``dv/known_failing.txt``.
   * - bk_home data buffer, held response channels
     - The charge of a snoop of an exclusive holder ends at its ``wbpend`` response, and
       the write-back data that arrives later is charged only when the payer has room, so a
       transaction whose payer has none reads memory after the write instead of taking the
       data, an extra memory read for each such sector. A snoop's charge is given back only
       when the tables take its response, after the response has waited in ingress, which
       makes the count conservative. A snoop's unpaid room is charged to the snooped agent,
       so a sharer or eviction snoop of an agent whose minimum is full of its grant data waits
       until those grants leave, even while that agent takes snoops.
   * - bk_home data buffer, room margins
     - The room counts see a slot that is freed or claimed two cycles late. The margin of the
       shared read rule (8 slots) does not cover the slots on their way back that the counts
       have not seen yet, up to 14, so for a few cycles another agent can find less than its
       minimum. Only the margin of the snoop rule (26 slots) covers them. What each agent is owed is
       taken from registered shortfalls and refuses up to 8 slots early while reads are in
       flight. The tables' ``claim_valid`` is unknown in simulation in many cycles, because it
       reads a claim flag at an entry number registered from the command fields in every
       cycle, command or not. A claim flag is set only by a command that claims, so the
       netlist reads 0 there, and the counts take the unknown as 0.
   * - bk_home data buffer, charges found by reasoning
     - A sector whose snoop was answered with ``wbpend`` can have its memory data charged
       while it waits for the write-back, and that write-back needs free slots to be taken.
       Data that the response to a sharer or eviction snoop brings for a grant is not charged
       to the requester. Both were found by reading the RTL, and no test shows a wait that
       either causes.
   * - bk_home wake unit, counts on the way back
     - A record counts its entry and way wakes on their way back through the pipe. A request
       of the same record woken for a sector or at once can lower the count before the entry
       wake returns. What follows from that has not been worked out or tested.
   * - bk_home wake unit, table of further sectors
     - The sectors that a listed record is told to wait for later are kept in a table of 16
       places. No bound shows that 16 places are always enough; only an assertion checks it
       in simulation. A record with waiting requests of several kinds takes one way wake-up
       for each request, so such requests wait longer for a way than one request of the same
       sectors would. A request that waits for an entry while its record sits on a way list is
       kept under the way list's node and is woken only with the record, so it would wait for
       ever where no entry of that set ends again. Two requests of one record that come back
       before each other's launch could in principle pass the head of a way list to each other
       without end, which only an assertion (256 cycles at the head) would show. Both were found
       by reasoning and no test shows them.
   * - bk_home flow-control and error tests
     - ``home_ready_under_load`` reports but does not fail waits under a write-back, because
       the bench cannot tell a wait for data-buffer room from another wait there (the longest
       seen is 11 cycles), has no class for a page-table clear, runs on one seed, and is the
       only test with the flow-control monitor. The specification does not say which agent
       is recorded for error 9.
   * - bk_home limit tests of the small configuration
     - ``home_small_full`` and ``home_small_edges`` cannot see the data buffer's room, so a low
       ``agt_req_ready`` under the second flit of a write-back, where a wait for room shows, is
       reported and not failed in the phases where the test may have used up the room: while any
       agent holds a channel in ``home_small_full`` and for 500 cycles after, and in the
       write-back and snoop-data rounds of ``home_small_edges``. Every other flit is checked. The
       completion bound of these tests (578,940 cycles) is far above the longest latency seen
       (1,374 cycles), so it catches only a hang. The rounds of ``home_small_edges`` hold
       acknowledges and B on purpose, so there the bench's own latencies are reported only.
   * - bk_home reference model, releases
     - The bench sees when the home takes a release and when it acknowledges it, not when the
       directory decides it. The model therefore accepts another agent's error grant for the
       line from the taking of the release to its acknowledge, and for any request accepted
       before the acknowledge, so a design that refuses a request decided after the release
       would pass while the owner holds its response channel.
   * - bk_home bench under Verilator
     - ``home_bench`` built by Verilator reports that a response held by the behavioural home
       changed before its ready, which the default simulator does not report for the same
       run. The cause is not found, so the bk_home tests are not yet part of the coverage run.
   * - bk_home completion bound
     - The bench checks every request sector against the specification's bound with its own
       open requests per agent (64), which gives about 25,000,000 cycles. The bound is far above
       anything a run reaches, so a hang shows as open work at the end of the drain instead.
   * - bk_home order of waiters
     - The specification serves waiters in the order in which the directory decided them,
       which the ports do not show, and it bounds neither the time from acceptance to decision
       nor the order in which one agent's requests are decided. The order monitor of
       ``home_b2b_line`` and ``home_b2b_random`` therefore fails a grant only against a waiter
       shown to be decided earlier, by a grant of another sector of its request, and in
       ``home_b2b_line`` also against a waiter accepted more than 16 cycles earlier, which
       assumes that a lightly loaded home decides a request within 16 cycles. Under the load
       of ``home_b2b_random`` and ``home_b2b_random_2`` requests accepted up to 138 and 157
       cycles later were granted a sector first, which the specification allows when the earlier request waited behind others
       of its agent, so that rule is off there.
   * - bk_home back-to-back tests
     - The lines of one page fall in different filter sets, so ``home_b2b_random`` runs on
       four lines of one page in four sets and loads two of those sets with eight more lines
       each to make the filter evict the hot lines. Its completion bound, 9,537,592 cycles for
       21 requests open per agent, is far above the 554 and 451 cycles seen on its two seeds. The offsets of
       ``home_b2b_line`` are those seen at the ports, which the home's own readies can move
       from the planned ones. The test cannot see a transaction's decision, so the PLRU
       victim it aims at is taken to be the first line filled in the set, which held in 4 of
       its 7 rounds that ask for another line of the set.
