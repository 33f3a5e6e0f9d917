Design review
=============

The architecture was reviewed against the requirements before design work started. Each
fault below was shown with a concrete case, and the plan was fixed. A second review of
the fixed plan found the five cases R1 to R5, which are settled as rules in the interface
specification. A third review covered the later changes to the architecture (per-sector
service of waiting requests, the completion bound, the walker's held line, arbitration
checks formed a cycle ahead with the four-stage accumulate lane, and the device-memory
read rules). Its cases F1 to F10 were checked against the RTL. The Murphi models are run
by ``make model``, and their counterexamples are kept as test inputs in ``dv/tests/cases``.

A fourth review covered the device-miss changes from the interface specification and the
design notes alone. These are the release of a device entry and its AXI read id at the
booking of its last fill, with the table of fills in flight and the flip's wait for it, up to
eight outstanding snoops with the bank hold, the entry rule for merges, the store hold-back of
a claimed replay from its placing cycle, and the new terms of the completion bound. It found
the cases G5 to G8. No fault was found in the store hold-back, because the slot table keeps
a single replay claim and a store picked in the placing cycle has left the tracker when the claim falls
due, nor in the two closed way bypasses. The budgets were recomputed. 128 entries that turn
over every 136 cycles give 0.94 sectors per cycle against the 0.9 target, and the completion
bound comes to 14,200 cycles by default and 12,400 with ``BK_CFG_SMALL``, with 2,800 cycles
for each flip or walker hold. The 64-cycle snoop bound holds for bursts of snoops to clean
sectors, but not once the other snoops return data (G6).

.. list-table::
   :header-rows: 1
   :widths: 6 38 12 28 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A write parked as secondary on a pending sector is followed by a read of that sector
       from the same port. The fill installs the sector while the read is in T2, so the
       read hits and returns the fill data before the write replays.
     - data corruption
     - A request also parks when its port's wait buffer holds an older request to one of
       its sectors.
     - ``dr1_order``, ``order_port``, tag pipeline model (``pipe_dr1_fill_overtake.case``)
   * - DR2
     - Two adds to one M sector from one port are picked on consecutive cycles, and the
       second reads the bank before the first has written it.
     - data corruption
     - Nothing that reads a sector is picked while a picked read-modify-write of it has
       not reached its write slot.
     - ``dr2_rmw``, ``port``
   * - DR3
     - A snoop to a dirty sector wins arbitration after its line was evicted and before
       the capture read, so the victim entry has no data to return.
     - data corruption
     - Victim entries record set, way and captured mask. A snoop to an uncaptured sector
       reads the bank at that way and cancels the capture.
     - ``dr3_snoop_capture``, tag pipeline model (``pipe_dr3_snoop_uncaptured.case``)
   * - DR4
     - A victim entry whose only dirty sector is taken by a snoop sends no write-back and
       is never freed. Eight such cases stop every dirty miss.
     - hang
     - A victim entry is freed when snoops have taken all its sectors.
     - ``dr4_victim_taken``, ``evict``, host protocol model (``host_victim_snooped_empty.case``)
   * - DR5
     - Scatter-add holds every victim entry for a host round trip, which limits it to
       0.04 sectors per cycle.
     - target miss
     - Victim entries hold data only until it is sent. A 128-entry address-only tracker
       waits for the acknowledge.
     - ``perf_scatter``
   * - DR6
     - Store misses hold their store-data slots for the whole miss, and 64 slots limit
       device-bias store misses to about 0.48 sectors per cycle.
     - target miss
     - 32 slots per port.
     - ``perf_store_miss``
   * - DR7
     - Under full-line streaming on four ports a snoop or capture to sectors 1 to 3 always
       finds its bank slot booked and is never picked.
     - hang, target miss
     - A refused higher-class operation claims its slots, which lower classes may not
       book.
     - ``perf_snoop_load``, ``dr7_capture``, ``port``
   * - DR8
     - Arbitration with all slot checks in one cycle needs about 25 logic levels against
       about 16.
     - timing failure
     - Per-candidate checks are computed a cycle ahead, and pipe 1's pick is computed for
       every pipe 0 outcome.
     - ``make synth`` (still missed before repair buffering, see the known issues)
   * - DR9
     - A store hit and a fill for a store primary on the same port both read the port's
       store-data array in one cycle.
     - spec contradiction
     - The store-data read slot of each port is booked in the reservation table, by
       fills as well.
     - ``dr9_sdb_mix``, ``port``
   * - DR10
     - An engine holds response ready low while its misses fill, so the fill pass can
       neither deliver the beat nor stall without blocking grants for the other ports.
     - hang
     - Per-port response buffers with credits. Without credit the fill installs the
       sector and the primary replays later, followed by the acknowledge.
     - ``dr10_rsp_stall``
   * - DR11
     - A device-bias line's AXI write-back is still outstanding when the page flips to
       host bias. A host snoop then gets write-back pending, and the host waits for a
       write-back that never comes.
     - hang, data corruption
     - A flip waits until no victim or tracker entry holds a line of the page.
     - ``mem`` (the flip waits for the eviction unit), ``flip_host_wb``
   * - R1
     - After a flip to device bias, another agent asks the host for a sector of the page.
       The host would snoop the owner, which answers I with an error, and the other agent
       would read stale memory.
     - data corruption
     - The host keeps device-bias ownership for the flipping agent, answers every other
       requester with an error grant and sends no snoops until the owner releases the
       line at its flip back.
     - host protocol model (``host_flip_error_grant.case``,
       ``host_release_race.case``), ``mem``, ``flip_device_owner``
   * - R2
     - A no-data upgrade is granted while the newest data is still in another agent's
       cache or in flight to the host, so the first device-memory read after the flip
       returns stale data.
     - data corruption
     - The host writes the newest data to device memory and waits for it before the
       grant. Write-back acknowledges inside the window follow the memory write.
     - host protocol model (``host_flip_memory.case``), ``flip_device_data``
   * - R3
     - A deferred primary waits for a wait-buffer entry that younger requests hold, while
       the host waits for its acknowledge.
     - hang
     - A deferred primary replays without a wait-buffer entry and is never parked. Its
       sector cannot be snooped or evicted before the acknowledge, so it always hits.
     - ``dr10_rsp_stall``, ``tag_pipe``, ``mshr``, tag pipeline model
       (``pipe_deferred_primary.case``)
   * - R4
     - The walker reaches a line with an active MSHR entry and skips it, or reports done
       while its write-backs are still in the victim buffer or tracker.
     - data loss
     - The walker holds the line's set, parking new requests to lines of the range in it,
       waits for the entry to retire and evicts the line. Done follows the victim and
       tracker entries of the walk (F9).
     - ``maint``, ``maint_flush``, ``maint_inval``
   * - R5
     - A burst of fills to one bank keeps taking the slot that a refused snoop needs, so
       the snoop response bound is missed.
     - target miss
     - A snoop's claim also binds fills. The fill waits in the fill path with
       backpressure on the host response and AXI read channels.
     - ``perf_snoop_load``, ``port``
   * - F1
     - A fill that needs the old data books its bank read at f+7, where the merge write of
       an add picked in f-4 to f-1 lands.
     - data corruption
     - None needed. The fill books against the whole reservation table, which holds every
       pick up to f-1, and waits in the fill path while a slot is taken.
     - ``port`` (fill against adds picked at f-1 to f-4, every rank), ``a_fill_free``,
       ``a_read_after_merge``
   * - F2
     - A snoop refused for its bank slot claims a later cycle, and an add to its sector is
       picked before the claim comes due.
     - data corruption
     - None needed for snoops and captures. A read-modify-write is not picked while a snoop
       or capture of its sector is offered. Stores of other ports are now held back from
       the sectors of a claimed replay until it is picked.
     - ``port`` (adds offered beside a claimed snoop at offsets -2 to 16), ``fp_replay``,
       ``a_claimed_replay_first``
   * - F3
     - It is not stated whether a sector merged as a request's own miss counts as served,
       so a woken request could add twice or a younger request could overtake a deferred
       primary.
     - data corruption
     - None needed. A merged sector joins ``served`` when the request parks, and a deferred
       primary keeps its sector pending and wakes nobody until it completes.
     - ``tag_pipe`` (``a_park_alone``), ``a_no_hit_pending``, ``dr10_rsp_stall``
   * - F4
     - A device entry released in the install of its last fill meets a merge into the same
       entry in that cycle.
     - data corruption, hang
     - None needed. A merge in the fill's pass cycle blocks the early release, and a merge in
       the install cycle withdraws it.
     - ``mshr``, ``a_free_idle``, ``a_merge_found``
   * - F5
     - One port streams misses over the lines of the range in the set the walker holds, so
       every retry of the probe finds an active line and the walk never ends.
     - hang
     - The walker holds the whole set, and every request to a line of the range in that set
       parks until a probe finds nothing busy, whether the line is present or not.
     - ``maint``, ``maint_flush`` (misses streamed into the last set)
   * - F6
     - An entry kept active by continual merges, or a full set whose freed way is taken by
       another miss at every release, keeps a waiting request from an entry or a way.
     - target miss (completion bound)
     - Misses and merges of a set park behind its way waiters, which are woken one port at a
       time and pass an untaken way on. While a request waits for a free entry, a request that
       would merge a new sector parks for an entry too and replays in the rotation.
     - ``fp_ways``, ``fp_merge``, ``merge_bound`` (``BK_CFG_SMALL``), ``a_ways_queue_first``,
       ``a_ways_wake_one``, ``a_entries_queue_merges``
   * - F7
     - Flips and walker holds share one wake level, so a request parked by one waits for the
       other to end.
     - target miss (completion bound)
     - Requests parked on a walker hold get their own wait reason, woken by the hold alone.
       The feared missed wake cannot happen, because a park is written one cycle after its
       match.
     - ``maint``, ``hold_park_woken`` assertion, ``flip_race``
   * - F8
     - A sector granted to a request whose engine holds response ready low is not
       acknowledged, so a request of another port or agent that needs the sector waits for
       that engine.
     - spec contradiction
     - The specification's completion bound now starts once every engine port and every
       competing agent has its ready inputs high, and *R* also bounds write-back
       acknowledges and B.
     - ``contention``, latency monitor of every test
   * - F9
     - The walker's done rule might not follow a victim entry's write-back into the tracker,
       and the specification asked for more than any walk can give under traffic.
     - spec contradiction
     - Already handled for the tracker hand-over. The specification now says done follows
       every victim and tracker entry in use when the last set was passed and the tracker
       entries they hand over to.
     - ``maint``, ``maint_flush`` (a dirty device-bias line in the last set, B delayed)
   * - F10
     - An AR burst spans a sector whose AXI write is still outstanding, although that
       sector is not requested.
     - spec contradiction
     - The read-after-write promise covers requested sectors only. A beat inside the span
       that was not requested is dropped.
     - memory model checks in every device-bias test
   * - F11
     - A snoop claim placed over a claim of another class falls due in the same cycle as
       that claim, each blocks the other, nobody books the slot and the snoop must claim
       again (found by a cover of the reservation table proof).
     - target miss (snoop bound)
     - A snoop claim placed over claims of other classes ends them in the same cycle, and
       their holders claim again. Asserted in simulation; the proof did not close.
     - ``slot_table``, ``perf_snoop_load``, ``a_snoop_claim_booked``
   * - F12
     - An acknowledge for a free tracker entry and an AXI write error arrive in the same
       cycle while the error holding register is full, and one error is dropped (found by
       the tracker proof).
     - spec contradiction
     - Not fixed. The specification records every unexpected message once but says nothing
       of several errors in one cycle (known issues).
     - ``evict_track``
   * - G1
     - The completion bound's formula has no term for the wait of a way waiter, and replays
       exempt from the way rule may take the freed way or merge into the set's entries, so a
       request behind a way waiter can pass 13,000 cycles.
     - spec contradiction, target miss (completion bound)
     - The bound has a term for the way waiter (14,200 cycles by default). A woken entry
       waiter is exempt from the entry rules only and queues behind the way waiters, and the
       T2 op in the cycle of a way park in T3 waits for a way too.
     - ``fp_ways``, ``merge_bound``, ``bound_throttle``, ``mshr`` (the way lookup with the T3
       park), ``a_ways_queue_first``
   * - G2
     - A younger request of the primary's port overtakes a deferred primary on its sector.
     - data corruption
     - None needed. The install leaves the deferred primary's sectors pending, so the
       younger request waits for it. The design notes now say so.
     - ``dr10_rsp_stall``, ``tag_pipe``
   * - G3
     - Six snoops to clean sectors of one pipe under full-line streaming are offered one
       at a time, each refused and claiming again, so the sixth is answered after more
       than 64 cycles.
     - target miss (snoop bound)
     - The host may have at most 8 snoops outstanding to the block, and the block has a slot
       for each. While two or more snoops wait for one pipe, their banks are held from other
       operations and fills, so the queued snoops are picked back to back.
     - ``snoop_burst``, ``a_hold_covers_head``, ``a_hold_kept``
   * - G4
     - A store of another port picked in the cycle a replay claims still holds the sector at
       the claim's due cycle, because the hold-back starts a cycle after the claim.
     - target miss (one more claim round)
     - The hold-back starts with the checks of the placing cycle, and a replay claims a start
       past the tracker's hold of a store picked in that cycle.
     - ``port`` (a store offered at offsets 0 to 16 beside a claimed replay), ``a_replay_claim_late``,
       ``a_claimed_replay_clear``
   * - G5
     - A device read of one sector fails (SLVERR), and its fill is the last of the entry with
       the primary completing in the pass, so the booking frees the entry. A failed fill does not
       enter the table of fills in flight, so a write of another port to a second sector of the
       line reaches T2 before the install, finds the line active with no fill in flight, and
       merges into an entry that has been freed or already given to another line.
     - data corruption, hang
     - none yet, listed in the known issues (the booking releases no entry of a failed fill,
       and the case was not reproduced)
     - ``error_fill_merge`` (passes before any change)
   * - G6
     - Seven snoop-invalidates to lines with four M sectors, then one snoop to a clean sector,
       reach one pipe in consecutive cycles while four ports stream full-line reads. The first
       snoop is refused and claims at least 10 cycles ahead, so the first response starts at
       about cycle 20. The seven data responses hold the channel for 56 cycles, and the clean
       snoop, last in the round-robin, is answered at about cycle 76, 69 cycles after it was
       valid. The limit of eight counts the flits but not the time before the first response.
     - target miss (snoop bound), spec contradiction
     - Responses without data go ahead of those with data on the snoop-response channel, with a
       data response let through after 8 clean ones in a row, and the specification states
       this order. The clean snoop then waits for one data response at most.
     - ``snoop_dirty`` (29 cycles, and 62 with the old order, which did not reach the 69 of
       the review), ``a_clean_first``, ``a_data_turn``
   * - G7
     - The host keeps four or more snoops to clean sectors of one pipe's lines outstanding,
       spread over the four banks, and sends another whenever a response ends. The pipe picks a
       snoop at most every other cycle, so two or more always wait, and the bank hold placed at
       the first claim never clears. No engine request, replay, capture or fill that uses a
       bank is picked or booked while this lasts, so a request accepted before it passes the
       completion bound, and the fill path holds ``host_rsp_ready`` and ``axi_r_ready`` low
       for longer than any bound.
     - hang (completion bound)
     - The hold covers the snoops waiting when it starts and those that arrive in the next
       16 cycles, ends when they have their results, and does not start again for 16 cycles.
     - ``snoop_storm``, ``snoop_burst``, ``a_hold_rests``, ``a_hold_closed``
   * - G8
     - In ``BK_CFG_SMALL`` all eight entries are active and port 0 waits for an entry. A read of
       port 1 that would add a new sector to the active entry of line L parks for an entry. The
       next release wakes port 1 first, and its replay adds the sector to L's entry while port 0
       still waits. The specification says that no such sector joins an active entry while a
       request waits, and the derivation of the bound relies on it, although each such replay
       can keep an entry active for another round trip.
     - spec contradiction
     - The specification is changed, because the rotation of waiters needs the woken merge to
       go ahead. Only a woken waiter in its turn may add a sector while others wait, and each
       such turn holds one entry for at most one more lifetime, which the bound's derivation
       now counts like the entry a waiter takes.
     - ``merge_bound``, ``bound_throttle_small``, ``a_entries_queue_merges``

bk_home
-------

The plan of bk_home was reviewed against the requirements and the cache's host port before
its design started, hunting faults in ordinary operation, at limits and mode changes, and
against the budgets. Each case below was fixed in the plan and is covered by a directed test
on the standalone bench of bk_home. H6 was found in the RTL and fixed there.

.. list-table::
   :header-rows: 1
   :widths: 6 38 12 28 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Agent 0 writes back dirty sector 0 of line L with no transaction open on it, and agent
       1's read-shared of the sector finds no holder and reads memory before the write's B.
       AXI does not order the read after the write, so agent 1 gets the old value. A no-data
       upgrade granted before that B goes wrong the same way.
     - data corruption
     - A write-back takes a write-back entry that holds its sectors until B. The line match
       covers it, and the waiters are woken after the B.
     - ``home_h1``
   * - H2
     - Agents 1 and 2 ask for different sectors of one line, and both need a snoop of agent 0.
       Two outstanding snoops to agent 0 with one id would be matched to the wrong sectors.
     - data corruption, hang
     - Per-agent snoop id pools within the cache's limit of eight, mapped back to entries, and
       one snoop per sector and agent at a time.
     - ``home_h2``
   * - H3
     - A filter of 16,384 entries in 8-way sets fills after about 20,000 cycles of reads, and
       then every miss waits for a back-invalidation round trip, about 0.6 sectors per cycle
       against the 0.8 budget.
     - budget miss
     - The filter doubled to 4096 sets of 8 ways, the new line takes its way at once and its
       read starts, the victim moves into an eviction entry of its own, and AXI read ids are
       freed by the last beat.
     - ``home_h3``, ``home_perf_rd`` (fails, see the known issues)
   * - H4
     - Under scatter-adds from every agent a waiter for sector 0 of a hot line waits until the
       line's entry ends, which never happens while other sectors keep it open.
     - hang
     - Per-sector wait lists, the oldest waiter of a sector woken when that sector's
       transaction ends.
     - ``home_h4``
   * - H5
     - A back-invalidation of victim line V is running, and agent 2's read-own of V finds no
       entry and is granted, then loses its ownership when the back-invalidation completes.
     - data corruption
     - The back-invalidation is a transaction on V in an eviction entry, and requests for V
       wait until it ends.
     - ``home_h5``
   * - H6
     - Agent 0 holds ``agt_rsp_ready`` low and its grants fill its response channel. Its next
       grant waits in the one grant output of the tables, and every grant and acknowledge of
       the other agents waits behind it.
     - hang
     - The tables count the free places of each agent's response queues as credits and offer
       a grant or acknowledge, from an entry or from a per-agent queue of answers without an
       entry, only for an agent with room.
     - ``home_tt``, ``home_rsp_ready_hold``

Reading of the scatter-add target
---------------------------------

The scatter-add target of at most 1.1 x 64 bytes of host-link data per stored sector is
counted per link direction, data payload only. Every add needs the old value (a 64-byte
read-own grant in) and sends the result out (a 64-byte write-back), so the total of both
directions is at least 128 bytes with the message set of the requirements. The
performance test reports each direction and the total, so the reading is visible in the
results.
