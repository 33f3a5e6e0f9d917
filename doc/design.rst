Balikesir-ACC microarchitecture
===============================

The cache is built from eight units around two tag pipes and four data banks. An
engine request is queued per port and pipe, picked by the arbiter of its pipe, looked up
in the tags, and served by the banks on a fixed slot schedule that is reserved when the
request is picked. Misses go to the MSHR file, which asks the host agent or the device
memory controller for sectors and installs them through a fill path that bypasses the
tag pipes. The behaviour at the ports is defined in the interface specification. This
document describes how the units meet it.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Modules
     - Job
   * - Port arbiter and coalescer
     - ``bk_port``, ``bk_port_*``, ``bk_data_sched``
     - Ingress checks and sector masks, store-data buffers, request queues per port and
       pipe, same-line store merging, per-pipe arbitration, the slot reservation table,
       response buffers and engine responses.
   * - Tag and state pipeline
     - ``bk_tag_pipe``, ``bk_tag_*``, ``bk_evict_plru``
     - Tag RAM, per-sector state, pending, active and device flops, hit, miss, upgrade
       and wait decisions, victim choice, installs, snoop outcomes.
   * - Data array
     - ``bk_data``, ``bk_data_*``
     - Four banks, read-modify-write merge and the 16-lane FP32 and INT32 accumulate per
       bank, the fill pass datapath.
   * - MSHR file
     - ``bk_mshr``, ``bk_mshr_*``
     - 128 line entries, primary targets, wait buffers and replay, fill booking,
       installs, completion acknowledges.
   * - Host agent
     - ``bk_host``, ``bk_host_*``
     - Packs and unpacks the four host channels, turns snoops into pipe operations and
       grants into fills.
   * - Eviction and write-back
     - ``bk_evict``, ``bk_evict_*``
     - Victim buffer, capture reads, write-back tracker, write-backs to the host or to
       device memory, snoop answers from the victim buffer.
   * - Device memory and bias
     - ``bk_mem``, ``bk_mem_*``
     - AXI4 manager, two copies of the bias table, initialization, bias-flip sequencer.
   * - Registers and maintenance
     - ``bk_regs``, ``bk_maint_*``
     - APB registers, counters, interrupts, range walker.

Shared code is ``bk_pkg`` (configuration, structs and schedule constants), the RAM
wrappers ``bk_ram_sp`` and ``bk_ram_2p``, ``bk_fifo``, ``bk_rr_arb`` and ``bk_rst_sync``.
Every unit resets on the synchronized reset. The engine ports and the host agent stay
idle until ``init_done`` rises after the bias table has been cleared.

Request pipeline
----------------

A request is accepted into the queue of its port for pipe ``line[0]``, so the two queues
of one port never hold the same line. The arbiter of each pipe picks one operation per
cycle from these classes, in priority order:

1. snoops
2. victim captures
3. replays from the wait buffers, including deferred primaries
4. maintenance and flip probes, alternating
5. new requests from the queue heads

Within the replay and new-request classes the four ports are served round-robin.
Maintenance gets at least one pick in 8 cycles while it waits, and new requests at least one
in 4 of the cycles in which one of them could have been picked. Cycles in which the
read-modify-write tracker holds the heads back do not count, because the replays that the same
store holds back would otherwise lose to the promoted heads at every release, and a port that
streams stores to a line would starve them. An operation is picked only when every slot it may use is free, when it does
not read a sector whose read-modify-write is still before its write slot, when its port
has a wait-buffer entry for it (new requests only), and when the port's response buffer
has credit for every beat it may return. Pipe 1's pick is computed for every outcome of
pipe 0 in parallel, and the two pipes take turns at leading so that neither starves the other
of banks. These checks are formed a cycle ahead (see `Checks a cycle ahead`_).

.. list-table:: Pipe stages (operation picked in cycle c)
   :header-rows: 1
   :widths: 14 10 76

   * - Cycle
     - Stage
     - Work
   * - c
     - arb
     - pick, slot reservation, tag RAM address, bias table address
   * - c+1
     - T1
     - tag RAM data, state flops, bias bit, 16-way compare
   * - c+2
     - T2
     - outcome per sector, victim choice, victim buffer and tracker lookup, wait-buffer
       order check, flip check, bank command registered
   * - c+3
     - T3
     - bank command, state and tag writes, MSHR allocate or merge, park, victim
       allocation, snoop result
   * - c+4
     - return
     - first response beat from the bank

A request accepted in cycle 0 is picked in cycle 1 at the earliest, so a hit returns its
first beat in cycle 5. The pipe forwards its own T3 writes, every install, victim
allocation and park to younger operations on the same set.

Slot schedule
~~~~~~~~~~~~~

Sector access *k* of an operation (the *k*-th set bit of its mask) uses bank ``sector``
in cycle c+3+*k* and the port return slot in c+4+*k*. A read-modify-write also books the
bank for its write in c+8+*k*, reads the store-data buffer in c+3+*k* and presents the
store data to the bank in c+4+*k*. The arbiter never books beyond c+11.

A fill pass booked in cycle f reads the bank in f+7 when it needs the old data (a grant
without data for a store), reads the store data of its primary in f+7, writes the bank in
f+13 and returns the primary's beat in f+14. The fill is booked only when these slots are
free in the table, which holds every pick up to f-1 and every claim. A read-modify-write
picked in f-4 to f-1 can hold the bank in f+7 with its merge write, and the fill then waits
in the fill path. The picks and claims of cycle f keep clear of the offered fill whether it
is booked or not, so fills win over picks for the same slot in the same cycle. The table
spans 32 cycles, so that claims fit behind the picks.

A snoop, capture, replay or probe that is refused because a slot is booked claims its
slots at a later cycle, which no lower class may book, and is picked then. A snoop's
claim also binds fills. The fill waits in the MSHR file's fill path, which in turn holds
``host_rsp_ready`` or ``axi_r_ready`` low. This bounds a snoop's wait for the pipe to a
few cycles under any traffic. A claim placed in cycle c reaches the checks in c+1, so its
delay is at least ``BK_RMW_LAT`` + ``BK_SECTORS`` + 1 cycles (10 with the present constants),
past every slot that a pick of c+1 can book, and at most 7 more.

A snoop's claim avoids the claims of other classes when a start allows it. When none does, the
snoop claim is placed over them and ends every claim of another class, whose holders claim
again later. Otherwise both claims could fall due in the same cycle, and each holder would be
refused for the other's slots.

Only the head of a pipe's snoop queue is offered, and a popped head is replaced in the next
cycle, so the snoops of one pipe are picked at most every other cycle. If each of them in turn
were refused and claimed, a burst of eight snoops to one pipe under full-line streaming would
take about 13 cycles a snoop. The snoop unit therefore reports the banks of its waiting snoops
(``snp_hold``, registered) whenever either pipe has two or more snoops that have not yet
returned their result. Once a snoop claim has been placed, the slot table holds these banks
(``bank_hold``) until the report clears, so snoops that find their slots free never stall the
engines. The checks refuse every other candidate whose window uses a held bank, except the
holder of a claim, and no fill pass books a held bank. The bookings made before the
hold pass within ``WINDOW`` cycles, while the head snoop waits for its own claim, and the
queued snoops are then picked every other cycle. In ``snoop_burst`` every snoop of a burst
of eight to one pipe is answered within 22 cycles of its first valid cycle.

The report covers a fixed set of snoops (``hold_members``). Every snoop that is waiting when
the report starts, or that arrives in the following ``HOLD_JOIN`` (16) cycles, is a member,
and a member leaves when its result returns. When the last member has left, the report
clears and cannot start again for ``HOLD_REST`` (16) cycles. A host that keeps two or more
snoops waiting for one pipe without end therefore leaves the banks free for at least 16
cycles after each hold of at most eight snoops, and requests, replays and fills on those
banks are picked or booked then. Snoops that arrive outside a hold claim their own slots.
In ``snoop_storm`` the host keeps six snoops to clean sectors of pipe 0 outstanding while
three ports stream whole-line reads, and every read completes, the worst in 154 cycles,
with every snoop answered within 25 cycles.

Responses leave the snoop unit in the order of a round-robin over the finished snoops without
data, and only when none is ready, over those with data. A clean snoop that finishes behind
seven snoops of four dirty sectors each then waits for the one data response in progress
instead of all seven (56 flits). A counter of clean responses in a row (``clean_run``) gives a
waiting data response the next turn after 8 of them, so that a stream of clean snoops cannot
starve it. In ``snoop_dirty`` a clean snoop sent after seven such snoops under full-line
streaming is answered within 29 cycles of its first valid cycle, against 62 with the plain
round-robin.

A read-modify-write is not picked while a snoop or capture of one of its sectors is offered.
A merge picked before that holds the snoop back through the hazard check, which places no
claim. A snoop that holds a claim therefore meets no pending merge of its sectors when the
claim comes due, and it reads the merged data.

A read-modify-write of another port is not picked either while a replay that holds a claim books
one of its sectors, served sectors included because the tracker check of the replay covers them,
and neither is a new request of the replay's own port. The hold-back
starts with the checks of the cycle in which the claim is placed. A store picked in that cycle was
checked before, and the read-modify-write tracker holds its sectors from reads for up to
``TRACK`` (10) cycles after its pick, so a replay claims a start at least ``TRACK`` + 1 cycles
ahead. The stores picked before the hold-back have then cleared the tracker when the claim comes
due, and stores of other ports cannot refuse the replay at every claim.

Checks a cycle ahead
~~~~~~~~~~~~~~~~~~~~

Every check of a candidate is formed in the cycle before its arbitration, from registered state,
and registered. For a snoop, capture, replay or probe this is the operation offered in that
cycle, which its unit holds until it is granted. An operation is therefore picked no sooner than
the cycle after it is first offered. The next head of a queue is the present head, the entry
behind it, or the request written in that cycle into the first free place. The checks are formed
both for the head that stays and for the head after a pop. Both heads and their checks are
registered, and the registered pop selects one, so a pop drives only a few registers. Each queue
is a ring, so that a pop only moves its first place. A request accepted in cycle 0 is thus
checked in cycle 0 and picked in cycle 1.

The registered checks are formed against the slots of the next cycle, that is the busy slots and
the fill booked now, and against the claims that stay valid. The hazard check reads the tracker
entries as they will stand, and the credit check is prepared for every combination of picks that
the present cycle may make on the port (none, the replay or the head of each pipe), for a fill
offered in the next cycle, and for the beats that the port hands back now. The arbitration cycle
then corrects the registered bits for the slots booked by the previous picks and for the offered
fill, selects the credit case from its registers, and makes the priority pick. The
read-modify-write of a previous pick is handled the same way: every candidate registers which of
the present candidates' stores would hide one of its sectors, and the registered pick selects
among them. A check that cannot be corrected in time refuses the candidate for that cycle, which
never lets a slot be booked twice. Four checks are kept conservative for this reason. A head
written from the request of the checking cycle asks for the credit of a whole line, a fill
offered in the checking cycle counts as taking its beat, and the wait buffer is taken to fill by
one entry in the checking cycle. Both pipes pick on one port in the same cycle only when the
credit suffices for both after the largest picks that the checking cycle can make on that port.

The tracker and the store-data read plans take the registered picks of the previous cycle, and a
plan places each read one cycle closer than its booking.

The arbiter ``bk_port_arb`` holds the checks (``bk_port_check``), the pick (``bk_port_pick``),
the claims (``bk_port_claim``) and the read-modify-write tracker (``bk_port_hazard``). Their
candidate numbering, table rows and windows are defined once in ``bk_port_pkg`` from the
schedule constants of ``bk_pkg``.

Data array
----------

Each of the four banks holds one sector of every line and serves one access per cycle.
The bank commands of the tag pipes arrive in T3 and pass a delay line that issues the
sector accesses of an operation one per cycle, in the slots that the arbiter reserved.
Read data leaves the bank a cycle after the access, together with a tag that sends it to
the port return, the snoop response or the victim capture. A fill pass reads or writes a
bank only in its own slots, so the banks need no arbitration of their own. The macro
enable and address and the read tag are taken from the bookings, without the hit checks,
because only the operation that booked a slot can use it. A booked sector that missed
therefore reads the bank, and the data is not used. A command counts as a booking only
when it carries a bank operation. Flip probes reach the data unit with a full mask but
have booked no slot, and their row would otherwise replace the access of the other pipe
or of a fill pass. The alternate way of a snoop is taken wherever the
alternate mask is set, since only snoops carry one. The select that sends a bank's read data
to a port is registered with the read tag, in one copy per quarter of the sector, and the data
unit drives zero data to a port in a cycle without a read completion. The port's response unit
relies on this and selects the data bits of the response from registered state alone.

The macro address and enable of each bank are an or of three candidates without priority,
because bookings are exclusive per bank and cycle: the fill read, the address that the held
stages of the delay line present, which is decoded a cycle ahead and registered, and the
new commands of the two pipes. A new command brings, decoded in T2 with the bank command,
the bank of its first booked sector (none without a bank operation) and the way that access
reads, with the alternate way of a snoop already selected, so the data unit drives the
macros from the T3 register without the booking and operation decode.

A read-modify-write merges the old sector with its store data in the merge unit of the
bank and writes the result ``BK_RMW_LAT`` (5) cycles after its read. The merge unit has
sixteen 32-bit lanes, each with four register stages. Writes and INT32 adds pass through
the same stages, so every merge has the same latency.

.. list-table:: Accumulate lane stages
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - byte merge of a write, NaN and infinity operands, exponent differences and
       alignment distances in both directions, sign of an exact cancellation
   * - 2
     - choice of distance, operand swap, alignment with a sticky bit, significand add or
       subtract, INT32 add
   * - 3
     - choice of the reverse difference, leading-zero count limited by the exponent,
       normalization
   * - 4
     - exponent of the normalized sum, round to nearest even, overflow to infinity

The controls of stage 2 (swap, shift distance and subtract) and the sign of the
difference in stage 3 are registered in four copies each, and the carry networks of the
adders are kept as built. Synthesis must not merge these copies or rebuild the adders,
because the stage then misses the clock before layout buffering.

The arbiter does not read a sector whose read-modify-write has not yet written it, and it
holds the sector for ``BK_BANK_OFS`` + ``BK_RMW_LAT`` + *k* cycles after the pick.
Back-to-back adds to one sector from one port are therefore picked 8 cycles apart, and
one port completes one such add every 8 cycles. Adds to other sectors are not held back.

The fill pass registers the old data and the store data in f+8, enters the merge unit in
f+9 and writes the bank in f+13, so ``BK_FILL_WR_OFS`` is ``BK_FILL_RD_OFS`` +
``BK_RMW_LAT`` + 1. The return beat of a read primary is taken from the written data.
Grant data waits for its merge slot in a 16-entry ring that is indexed by the booking
cycle.

Arrays
------

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Array
     - Size
     - Implementation
   * - data, per bank
     - 2048 x 512
     - ``bk_ram_sp``, 8 x 2 macros of 256 x 256
   * - tags, per pipe
     - 64 x (16 x 33)
     - ``bk_ram_2p``, read in arb, written in T3
   * - state, pending, active, device
     - 2048 lines x 14 bits
     - flops with per-way write enables
   * - pseudo-LRU
     - 128 x 15
     - flops
   * - bias table, per copy
     - 256 x 256
     - ``bk_ram_sp``
   * - store data, per port
     - 32 x 576
     - ``bk_ram_2p``
   * - response buffer, per port
     - 8 beats
     - flops, credit managed
   * - victim data
     - 8 x 4 x 512
     - ``bk_ram_2p``, one per bank
   * - write-back tracker
     - 128 x (40 + 4)
     - flops, 64 entries per pipe searched in T2
   * - MSHR targets
     - 128 x 4 targets
     - flops

The wrappers map arrays over 4,096 bits to the PDK's fakeram and fakeregfile macros and
smaller ones to flops. No array content is assumed after reset. Two flop arrays outside the
wrappers pass 4,096 bits, as ``make synth`` lists them in ``memories.rpt``:

* The response buffer of each engine port (8 x 522 bits). Its head beat drives
  ``eng_rsp`` directly and is written and read in the same cycle at full rate, and the
  register-file macros are 46 or 64 bits wide and 32 or more words deep, so a macro would
  cost a read cycle and twelve macros for eight words.
* The line of each AXI read id (128 x 40 bits). It is only read to record the address of a
  failed R beat, in the cycle the beat arrives. A 128 x 64 register-file macro with one
  more cycle on the error path would replace it.

Misses and the MSHR file
------------------------

A line has at most one MSHR entry, and a line with an active entry is never chosen as a
victim. An entry keeps per sector its phase and the primary target. Further requests to
a pending sector park in their port's wait buffer with the reason they wait. A request
also parks when its port's wait buffer already holds an older request to one of its
sectors, so a younger request never overtakes a parked one. A freed MSHR entry goes to a
parked request before any new miss, rotating between ports. New misses are therefore offered
an entry only while more entries are free than requests wait for one, with a margin of one
entry per pipe for the allocations that the count does not yet include. The count of entries
in use is kept from allocations and releases, and each wait buffer reports its number of
waiters.

An entry that keeps taking new sectors would never retire, and eight lines under continual
snoops could hold every entry of ``BK_CFG_SMALL`` this way. The replay unit therefore registers
whether any wait buffer holds a request parked for an entry, and the order lookup of T2 reports
it with the op (``wo_entries``). While it is set, a request that would merge a sector that is
not yet pending into the line's active entry parks for an entry as well (``BK_WAIT_MSHR``),
and a waiting request serves no such sector on its own. The freed-entry rotation wakes these
requests with the others, and their replays are exempt like those of the way rule, so they
merge in their turn. A request parked in T3 is seen by the lookups of the next cycle but one,
so the ops already in T2 may still merge.

The order lookup is matched a cycle ahead. Each tag pipe presents its T1 operation from a
copy of its T1 register, and each wait buffer compares it with the lines and sets of its
entries, counting the entry parked in that cycle, and registers the match. In T2 the match
is combined with the entries' state as it then stands. The replay unit registers the T1
fields it needs and leaves out, by a select on the park of T3, the replay that the park ends
in that cycle. Assertions check that the answer equals a direct lookup of the T2 operation.
The scheme relies on the pipes never stalling, so that the T2 operation is the T1 operation
of the cycle before, which an assertion also checks.

A request parks for a way (``BK_WAIT_WAYS``) when its line is absent and every way of the set
has an active entry. The order lookup in T2 also reports whether any wait buffer of the pipe
holds a way waiter of the op's set, or whether the T3 op of the pipe parks for a way of that
set in the same cycle. While one does, a request that needs an entry in that set, either a new
one or a merge into the line's active entry, parks for a way as well, so that neither new
misses nor merges keep the waiters from the ways. Replays of requests that last waited for a
way are exempt, because the rotation below has already given them their turn. A line release of the set wakes the oldest way waiter of that set in one wait
buffer of the pipe, taking the ports in turn. A woken waiter that ends without allocating an
entry, or parks for another reason, passes the way on: the wait buffer reports the set, and the
replay unit wakes the next waiter in a cycle without a release. A release or pass that finds no
parked waiter of its set is seen by the ops in flight and by the parks of that cycle and the
next, as before.

The MSHR file sends a sector request once the victim of a new entry has been captured. The new
entries of both pipes with no capture to wait for go to the request register in their allocation
cycle when no picked entry needs it, or else into a queue of two in front of the register, which
the register drains ahead of new allocations and behind the round-robin send pick. An entry that
finds the queue full is left to the send pick, which sees it three cycles later. A reused index
waits in the queue while the acknowledge of its last life is still in the acknowledge register.
When the grant or R beat arrives the MSHR file books a fill pass, the data unit writes
the bank and completes the primary target in that pass, and the state is installed in
f+13. The acknowledge then goes to the host agent. When the primary's port has no
response credit at booking, the fill still installs the sector and the primary target
stays in the entry. It replays as a deferred primary (``BK_KIND_PRIMARY``), which needs no
wait-buffer entry and is never parked. Because the host sends no snoop before the
acknowledge and the active entry keeps the line from eviction, it always hits, and the
acknowledge follows it. The install leaves the primary's sectors pending, so a later request
to them, from its own port as well, waits for the deferred primary, which clears them when
it completes.

An entry with nothing left retires through a line release, an install of no sector in a cycle
when its pipe has no fill pass. A device entry whose last sector fills with no primary deferred
releases in the install of that fill instead, so entries do not wait for a free install cycle
while misses stream. A device entry whose booked sector is all it has left, with the primary
completing in the pass, retires earlier still, in the booking cycle (see `Device fills in
flight`_).

A request that must wait still serves the sectors that nothing blocks, provided its line is
present and neither an older request of its port nor a flip holds it back. Sectors held with
the permission it needs are read or written in that pass, sectors that need a grant are merged
into the line's active entry as primary targets, and the op parks with the rest. The sectors
served so far are kept in the op's ``served`` mask. Its ``mask`` stays whole, so every later
pass books the same bank, return and store-data slots as the first one and accesses only the
sectors outside ``served``. The wait buffer wakes an entry, and holds back later requests of its
port, on the unserved sectors alone. The port's response unit counts sector completions per
engine id, so a store still returns its one beat after its last sector.

A failed fill installs its sector invalid with the install's error flag set. Each wait-buffer
entry whose last park was for a sector marks that sector failed if it is still open, and keeps
the mark while the entry is woken, waits for a replay slot and replays. The order lookup of a
replay in T2 also returns its failed sectors, with an error install of the same cycle included.
The pipe answers them in their booked slots with a bank command whose ``fail`` mask makes the
data unit return ERR and give back the store-data slot of a store without a merge. It adds them
to ``served`` and decides the rest of the op as usual, and an op with nothing else left is done
without touching the line. A park for a sector takes the error installs of its own cycle and
the cycle before, which the pipe may not have seen. A request parked only behind an older
request of its port never carries the mark, so it misses again once the older one is done.

.. list-table:: MSHR file modules
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``bk_mshr``
     - fill retries, installs and line releases, errors, and the wiring of the modules below
   * - ``bk_mshr_entries``
     - entry table: per-sector phases, primary targets, allocation and merge updates, flip page
       check
   * - ``bk_mshr_replay``
     - deferred primaries, replay slots, the eight wait buffers and the entry wake-up rotation
   * - ``bk_mshr_wait``
     - one wait buffer with its order matrix and replay candidate
   * - ``bk_mshr_alloc``
     - free entries offered to the pipes
   * - ``bk_mshr_send``
     - host and device memory requests with the queue of new entries, completion acknowledges
   * - ``bk_mshr_fill``
     - grant and R beat intake, fill pass booking, the device fills in flight and early release
   * - ``bk_mshr_pick``
     - round-robin pick over the entries

Device fills in flight
~~~~~~~~~~~~~~~~~~~~~~

The fill path keeps a table of the device fills it holds, from the fill head through the booking
register to the last pass stage (``BK_FILL_FLIGHT``, 14 places). A fill enters it when it reaches
the head register and passes the head check, provided it carries no error. The table is made of
those registers themselves, so it has no allocation and cannot fill up, and a fill leaves it
exactly once, in the cycle before its install. Each tag pipe compares its T1 op's line with every
line in the table and registers the result for T2.

An op in T2 whose line has a fill in flight and that needs a sector request parks with the sector
reason instead of merging into the line's entry, and it serves the hits of its other sectors as
a split op does. The install of a fill from the table wakes the sector waiters of its whole line.
An install that defers its primary wakes the waiters of the other sectors only, because its own
sector stays pending for the deferred primary.

The table lets the booking free the entry. A fill is seen by T1 ops from its head cycle *h*, so
the last merge that can reach its entry comes in T3 of *h* + 1, and the booking cycle *f* is
at least *h* + 1. The booking releases the entry when the fill completes its primary in the pass
(or has none), no merge meets the entry in that cycle, and the entry has no other pending,
deferred, acknowledged or retried sector and no request or capture left to send. The entry and
its AXI read id can then be allocated again from *f* + 1. The line stays active, and so can
neither be chosen as a victim nor get a second entry, until the install in *f* + 13, which
carries the line release. That install frees no entry. A bias flip waits for the table as well
as for the entries of its page.

.. list-table:: Life of a device entry, single-sector read miss, no contention
   :header-rows: 1
   :widths: 14 14 72

   * - Cycle
     - Before
     - Event
   * - *a* - 4
     - *a* - 4
     - request accepted into the port queue
   * - *a* - 3
     - *a* - 3
     - picked, tag RAM read starts
   * - *a* - 1
     - *a* - 1
     - T2, miss decision
   * - *a*
     - *a*
     - T3, entry allocated, request register or queue loaded
   * - *a* + 1
     - *a* + 1
     - AR valid and accepted
   * - *a* + 122
     - *a* + 122
     - R beat taken, 121 cycles after AR with the 120-cycle memory of ``perf_miss_dev``
   * - *a* + 123
     - *a* + 123
     - beat in the R holding register, offered to the MSHR file
   * - *a* + 124
     - *a* + 125
     - fill head register and head check, straight from the holding register when the
       memory fill queue is empty; the fill enters the table
   * - *a* + 125
     - *a* + 126
     - booking (*f*), bank and return slots reserved, entry released
   * - *a* + 128
     - *a* + 142
     - entry offered to a pipe again
   * - *a* + 129
     - *a* + 145
     - entry allocated again, at the earliest
   * - *f* + 12
     - *f* + 12
     - last pass stage, the fill leaves the table
   * - *f* + 13
     - *f* + 13
     - bank write, install and line release, the primary's beat follows in *f* + 14

The turnover of an entry at full load is longer than this best case, because AR requests and R
beats queue at one a cycle and a freed entry waits behind the free entries already offered.
``perf_miss_dev`` measures an average of 136 cycles from one allocation of an entry to the next
(149 before the early release), of which 121.5 are from AR to R.

Completion bound
~~~~~~~~~~~~~~~~

The bound of the specification follows from the way a sector of a request gets served once
backpressure is released. Let *G* = (*A* + 1) · *R*. The host runs one transaction per sector
at a time and every agent has at most one open on a sector, so a sector request of the block is
granted within *G*. A sector that parks behind another target of the block is installed within
*G*, and the woken request then hits it or, when another agent took it back after the
acknowledge, requests it itself and is granted within a second *G*. Because sectors are served
one by one, the sectors of a request wait side by side and not one after another. The port's
wait buffer for the pipe holds *W* requests, so a request waits for at most *W* - 1 older
requests of its port on the same sector, and each of them and the request itself takes at most
2 · *G*, which gives 2 · *W* · *G*. A request that waits for an entry is behind at most
2 · *P* · *W* other waiters, and freed entries go to waiters before new misses, so it needs
⌈2 · *P* · *W* / *M*⌉ entry lifetimes of about *G* each. A new request does not extend an
active entry while a request waits for one. A waiter that only needs to add a sector to an
active entry does so when its turn comes, even if others still wait, and its sector request
is granted within *G*. It therefore holds that entry for at most one further lifetime, which
is the share of the *M* entries that a waiter taking a new entry would use, so the waiters
ahead still need no more than ⌈2 · *P* · *W* / *M*⌉ lifetimes between them. A request that waits for a way of a
set with *N* ways is behind at most *P* · *W* - 1 other way waiters, because only the buffers
of its pipe hold them and later requests that need an entry in the set park behind it. Every
active entry of the set retires within about *G*, since no merge extends it while a way waiter
exists, and each release or pass wakes one waiter, the ports in turn and the oldest of a port
first. The request is therefore woken within ⌈*P* · *W* / *N*⌉ entry lifetimes (two with the
default configuration, four with ``BK_CFG_SMALL``). One more *G* covers a write-back
acknowledge that a sector in the victim buffer or tracker waits for, one the time in the request
queue, and one is kept as margin. The constant of 1,000 cycles covers the pipe, captures, fill
bookings and replays. It also covers the hold-back behind a device fill in flight, which ends with
the install about 16 cycles after the fill head, plus any booking delay.

Two paths could pass a way waiter, and both are closed. A way park in T3 reaches the wait
buffer only at the end of its cycle, so the replay unit also matches the T2 op of that cycle
against the park's set, and the op waits for a way as well. A request woken by a freed entry
has had its turn at an entry but not at a way, so its replay is exempt only from the entry
rules and still queues behind the way waiters of its set. Only a replay that last waited for a
way is exempt from the way rule.

A flip of the page parks a request until the flip ends. Its entries of the page retire within
*G*, because requests to the page park and none merges, its write-backs are acknowledged
within *R*, and its upgrades or releases are granted within *G*, while the walk of the 16 lines
and the table writes take a few hundred cycles. A walker hold of the set lasts until the
entries of the range in the set have retired, within *G*, and the probes have evicted the
lines, each waiting for a victim entry at most *R* and retrying every 8 cycles. Each flip or
hold therefore adds at most 3 · *G* + 1,000 cycles, which the specification gives as
*T*\ :sub:`f`.

Host agent
----------

``bk_host_req`` drives the request channel from three sources, the MSHR file's sector
requests, the flip sequencer's no-data upgrades and releases, and the write-back flits of
the eviction unit. They share a round-robin arbiter, and a write-back holds the channel
from its first to its last flit, so messages are never interleaved.

``bk_host_rsp`` checks every response flit against the shape that its first flit requires
and drops a malformed message whole with error 4. A grant for an MSHR entry becomes one
fill record per sector: sectors with data as their second half arrives, and sectors
without data (every sector of an error grant among them) afterwards, one a cycle. The last
record of a grant carries ``last``, and the MSHR file records error 6 for an error grant when
that record leaves its fill queue. Host fills (counter 2) are counted by the MSHR file as it
takes each record with status OK for a sector that is outstanding, so the records that it drops
as error 1 or 2 are not counted.
Transaction ids 128 to 143 belong to the flip. Their grants and release acknowledges go to
the flip sequencer, and the agent's own acknowledge of each flip grant is queued at the
same time, so a flip grant is held on the channel while that queue is full. A flip grant
for a line with nothing outstanding is error 1, one that names a sector not outstanding is
error 2, and an error grant is error 6.

``bk_host_snp`` takes each snoop into one of eight slots (``BK_SNOOPS_OUT``), one for every
snoop the host may have outstanding, and queues it for the tag pipe of its line. The pipe answers from the sector state it finds, and the data of snooped M
sectors or of captured victim sectors is written into a per-bank buffer at the slot. A
slot is answered once its result and all of its data have arrived, in round-robin order
among finished slots and ahead of completion acknowledges. A snoop to a device-bias line
raises error 5 with its response.

Victims and write-backs
-----------------------

The victim is chosen in T2 by tree pseudo-LRU among ways with no active MSHR entry,
invalid ways first. Clean sectors are dropped. Dirty sectors get one of eight victim
entries, which records set, way and captured mask and is filled by capture reads through
the arbiter. A snoop to an uncaptured sector reads it from the bank at the victim's way
and cancels its capture. A fully captured entry sends one write-back, and its line and
mask move to a write-back tracker entry of the line's pipe (index = pipe x 64 + *i*) when
the first flit or beat leaves. The victim entry is freed when its last flit has left or
when snoops have taken all its sectors. The tracker entry is freed by the acknowledge or
the B response, and until then it parks requests to its sectors.

A miss whose victim has dirty sectors needs a victim entry, which the victim buffer offers to
each pipe from registers. An offer stays with its pipe until the pipe takes it. The allocation
arrives a cycle after the take, so in that cycle the pipe sees no offer if the taken entry is
still the registered one. A free entry that is on offer to neither pipe, is not being allocated
and is not named by a capture goes first to a pipe without an offer, and otherwise moves a pipe
to a new entry, so that a pipe can take entries in consecutive cycles. When both pipes are
without an offer and only one entry is free, it goes to the pipe that did not take an entry last.

When the only free entry is on offer to one pipe and the other pipe has none, the entry is
withdrawn after 16 cycles on offer. It is offered to the other pipe one cycle later, because the
first pipe may still take it in the cycle of the withdrawal. A pipe without an offer therefore
gets one within 20 cycles while some entry is free. For this bound an entry on offer to the
other pipe counts as free, while one whose allocation arrives in the cycle does not, so a take
in the cycle of the withdrawal ends the wait and the next free entry goes to the waiting pipe.
An op that finds no offer while some entry is free replays at once (``BK_WAIT_ORDER``) instead
of parking for a victim entry, since no entry coming free would wake it, and it meets an offer
as long as it replays within 16 cycles.

The victim entries, their lookup, the snoop takes, the capture requests and the allocation
offers are kept in ``bk_evict_vb``. ``bk_evict_pick`` chooses the next fully captured entry
a cycle ahead from registered state and freezes it into the host or the memory sender
(``bk_evict_send``), taking turns when both have work. ``bk_evict`` packs the senders'
sectors into host write-back flits and AXI write beats and drives the tracker
(``bk_evict_track``), which also raises error 8 with the line's address on a failed B.

The victim buffer and tracker lookups are matched a cycle ahead against the line of the T1
operation, and the match is registered. An entry allocated in that cycle, in the buffer or
in a tracker, takes the compare of its new line, one compare per allocation port, and in T2
the registered match is combined with the entry state of that cycle, so the answer equals
that of a direct compare of the T2 line. The flip drain flags of the buffer and the
trackers are registered and include the allocations of the cycle they are formed in. A
flip reads as busy in its first cycle, before a flag formed for its page exists, and the
flag clears a cycle after the last entry of the page leaves.

The tracker reports one error a cycle. Error 8 is reported two cycles after its B and never
waits. Error 3, an unexpected write-back acknowledge, always has the same record, so the
error 3 records that meet an error 8 are only counted and are reported in the following cycles
without one. While eight or more wait, no tracker entry is offered, so at most one error 8 per
tracker entry can still come ahead of them.

Device memory
-------------

``bk_mem_axi_rd`` turns each sector request of the MSHR file into one AR, one per cycle,
with the MSHR index as id. The AR is formed from the MSHR file's request register, and a
request that AR does not take at once waits in a skid register that drives AR until its
handshake, so the request ready depends on that register alone. Each id counts its open
bursts as a thermometer code whose top bit is its full flag. A queue of four bursts per id holds the first sector and the
requested mask of every open burst, so the beats of each id are matched in order while
different ids interleave freely. Beats of sectors that were not requested are dropped
together with their response. An R beat is taken whenever the fill register is free, so
the read side adds one cycle to the memory latency and takes one beat per cycle. A burst's
queue place is freed by its last beat, and the MSHR entry of a device miss can retire a few
cycles later at the booking of that beat's fill, so an id is used again for another line
while the fill of its last beat is still in the fill pass.

``bk_mem_axi_wr`` loads the AW of a write-back together with its first W beat and inserts
zero-strobe beats for the clean sectors between dirty ones. A write-back of one sector
therefore leaves every cycle. B responses are matched against one open flag per tracker
id, and a B or R beat for an id with nothing open is dropped as error 10.

The memory unit's errors 7, 9 and 10 pass through a queue of four that the register file
drains one a cycle. R and B are taken only while at most one error is queued or about to
be, which bounds the queue under a stream of failed beats. A refused flip needs no such
room, because APB brings at most one command every other cycle.

Bias and maintenance
--------------------

Each pipe reads its own copy of the bias table in T1. The row address comes from the pick,
which the port unit drives to the memory unit directly, and the column select and the window
compare are registered from the same line, so the answer leaves from registers and the macro
output. A flip writes both copies in
arbitration slots that the arbiters grant to the flip sequencer: a flip operation with an
empty sector mask reaches the tag pipe as a no-op, and the bias table uses its cycle to
write instead of read. The sequencer first reads the page's row through such a slot, so a
flip to the bias the page already has ends at once. Otherwise it parks requests to its page
through the tag pipes' flip check, waits for ``mshr_page_busy`` to fall, walks the 16
lines with flip probes, waits for ``evict_page_busy`` to fall, and issues its no-data
upgrades or releases under transaction ids 128 to 143. It counts granted sectors per line,
because the host may split a grant, and counts release acknowledges before it writes the
new bias bit. An operation picked in the cycle before a table write has read the old bias
and reaches the flip check in T2 after the write, so the page stays parked for two cycles
after the last write before the flip ends. FLIP_STATUS.busy also covers the cycle in which
done is raised, so that a status read never finds the flip neither busy nor done.

The range walker sends maintenance probes to every set through its pipe, one set at a time in
each pipe. A probe evicts the first line of the set that lies in the range and is not active,
and reports whether more lines of the range remain. A probe that finds an active line in the
range, or that cannot get a victim entry for a dirty line, answers busy, and the walker retries
the set eight cycles later.

The first probe of a set that finds an active line of the range starts a hold on the set, and
the hold lasts until a probe answers with nothing busy and nothing more, which also ends the
set. The held set of each pipe goes back to the tag pipe. There a request whose line lies in the
range and in the held set parks with its own wait reason (``BK_WAIT_HOLD``), whether the line is
present or not. A probe in T3 that starts a hold is matched as well, so a request picked right
after it parks too. No new miss can then make a line of the range in that set active, and none
of its entries can take new sector requests, so the probes only wait for the entries already
active and evict the lines as they retire. Holding only the active lines would not do, because a
port that streams misses over more lines of the set than it has ways keeps making new lines
active. A probe that is refused for want of a victim entry keeps the hold, because the held set
may hold the dirty line that waits for the entry. The line range compare of the request is made
in T1 and registered. The tag pipe compares against a copy of the range registered a cycle
late, which is current wherever it is read, because software writes the range only while
maintenance is idle and only probes and held sets read the compares, during a walk.
Assertions check that.

Requests parked on a hold wake when the walker's ``hold_wait`` level falls. It is high while
either pipe holds a set and low for one cycle after every release, so a set released in one pipe
wakes its requests while the other pipe still holds one, and those of the other set only replay
and park again. A request reaches the wait buffer at T3, one cycle after its T2 match, so one
that matched the hold in the cycle of the releasing answer parks in the low cycle and is ready
at once. A request in T2 after that cycle no longer matches the released set. Flips have their
own level (``flip_active``) and reason, so a request parked on a flip never waits for a hold and
one parked on a hold never waits for a flip.

Once every set has been passed, the walker takes a snapshot of the victim and tracker entries in
use. A victim entry takes its tracker entry at least a cycle before it is freed, so while a
victim entry of the snapshot is in use every newly taken tracker entry is added to the snapshot.
The walker reports done when each entry of the snapshot has been freed. This covers every
write-back that the walk started and every one that was in progress when the command was given.
It may also cover some write-backs started after the walk, but does not wait for all of them.

Registers
---------

The register file decodes APB in the access phase and answers without wait states once
``init_done`` is high. Before that only a read of STATUS completes. Errors of the units arrive
on four error sources, and the sector events of seven sources are summed a cycle before they
are added to the counters.

Each 64-bit traffic counter is kept as two 32-bit halves. The low half adds the summed events
and registers its carry, which the high half adds in the next cycle. While a carry is in
flight the counter's value is the high half plus that carry, so a read of CNT_LO(*i*) loads the
snapshot with that sum and a following CNT_HI(*i*) read returns a consistent value. The split
takes the 64-bit add out of one cycle.

Reset
-----

``bk_rst_sync`` asserts the internal reset asynchronously and releases it two cycles
after ``rst_n``. The device memory unit then clears both bias tables, one row per cycle
over 256 cycles, and raises ``init_done``. State, pending, active and device flops reset
to zero, so the tag RAM contents do not matter.

Timing
------

The block is synthesized at the slow ASAP7 corner against the 1876 ps clock by ``make
synth``. Besides the whole-design reports, synthesis writes ``units.rpt``, which holds the
worst path ending in each unit and the worst path of the arbitration stage (from the port
unit into the tag pipes' T1 registers and tag RAM address). These slacks are taken with
ideal clocks and wire loads by fan-out, before any repair buffering. Synthesis also
estimates the miss of the whole design after layout, with wires, clock tree and repair
included.

.. list-table:: Worst path per unit, measured by ``make synth``
   :header-rows: 1
   :widths: 16 14 14 56

   * - Unit
     - Slack (ps)
     - Registers
     - Worst path
   * - ``u_port``
     - -262
     - 30,386
     - an ``eng_req`` input into a registered head check of the arbiter
   * - ``u_tag_pipe``
     - -136
     - 34,443
     - tag write register, through the T2 forwarding, into the T3 probe result
   * - ``u_data``
     - 91
     - 27,107
     - T3 bank command into the bank macro address
   * - ``u_mshr``
     - -105
     - 34,072
     - pending way pass, through the wake pick, into the wait buffer's ready bits
   * - ``u_host``
     - 267
     - 13,492
     - registered pop, through the pick, into the snoop candidate
   * - ``u_evict``
     - -17
     - 30,322
     - registered pop, through the pick and capture grant, into the victim capture operation
   * - ``u_mem``
     - -3
     - 11,230
     - an ``axi_r`` input into an AXI read queue count
   * - ``u_maint``
     - 285
     - 167
     - registered pop, through the pick, into the walker's set index
   * - ``u_regs``
     - 114
     - 1,405
     - an ``apb_paddr`` input into the error address
   * - arbitration
     - 1
     - none
     - as for ``u_tag_pipe``

Synthesis estimates that the layout meets the clock with 38 ps to spare. Most of the slack
before repair is lost on high fan-out nets (the round-robin pointers and the pick), which the
repair buffering recovers. The figures before repair move by up to about 250 ps between runs
of the same RTL, and by more when another unit changes, because synthesis then buffers the
high fan-out nets differently. The check of the device fills in flight is formed in T1 from
registers (the fill head, whose line is read from the entry table, the booking register and the
pass stages) and registered for T2, so it adds no logic to the T2 decision beyond one input.
Registers whose fan-out would precede a late decision are
therefore kept in copies that synthesis does not merge: the due claims, the T3 way enables and
the installs for the T2 forwarding, the read return selects, and the tag RAM read address.

The arbitration cycle starts from registers alone: the checks formed a cycle ahead (see
`Checks a cycle ahead`_), the registered queue heads, the slots booked by the previous picks,
the previous picks themselves for the credit case, the due claims, which the schedule registers
in a copy of their own for the pick, and the slots of the offered fill, which the MSHR file
decodes and registers with the fill. What the picks drive is kept small: the store-data read
plans, the read-modify-write tracker and the credit count take the picks a cycle later, and a
pop only moves the first place of a ring. The tag RAM is read whenever a checked candidate is
live, and its address is formed apart from ``pick_op`` in two copies from different registers,
each driving a share of the macros. In the ingress, a queue entry is written at the first free
place whether or not the flit is taken, the held header is loaded while no request is in
progress, and the checks of a first flit and of a later flit are formed in parallel. The
header error, the end of the byte range and the flit count of a request are registered with its
header, so a later flit takes them from registers. The store-data merge read is issued for
every write flit that may merge, before the header checks and the tail compare decide. The
response unit records accepts and store links a cycle after the handshake, which is safe
because no return can name the id that early.

Sign-off layout
~~~~~~~~~~~~~~~

The whole block is far past the 40,000 cells up to which it would be laid out whole, so
``make pnr`` lays it out unit by unit. Every unit of the default configuration is synthesized
alone at the parameters that ``bk_cache`` gives it, laid out by the stock flow from one
configuration (``syn/config.mk``) and one set of constraints (``syn/layout.sdc``), and its
routed netlist is proved equal to its RTL. The layout of the reduced build (``make layout``)
remains as the check of the paths between units.

The port delays count from a virtual clock of the block's period. Every port but the clock
has a maximum and a minimum delay, and the reset is timed as an input in every unit except
the reset synchronizer. The reset of a unit comes straight from the last synchronizer stage,
whose output arrives about 140 ps after the clock edge at the slow corner, so its maximum
delay is far below that of the other ports and the rest of the cycle is left to its buffer
tree.

.. list-table:: Port delays of the layout
   :header-rows: 1
   :widths: 52 24 24

   * - Ports
     - Maximum (ps)
     - Minimum (ps)
   * - ports of the whole block, and unit ports wired straight to them
     - 375 (20 % of the cycle)
     - 40
   * - ports between units
     - 750 (40 % of the cycle)
     - 40
   * - reset input of a unit other than the synchronizer
     - 188 (10 % of the cycle)
     - 40
   * - short side of a short wire between units
     - 1,501 (80 % of the cycle)
     - 40
   * - long side of a short wire between units
     - 375 (20 % of the cycle)
     - 40

Some wires between units are short on one side: they leave a register of the sending unit
with little or no logic, or reach a register or macro pin of the receiving unit through a
select at most. The short side is held to a fifth of the cycle by a delay of 80 % on its own
port, and the long side gets the wire at 20 %, as at the block's edge. Both sides are laid
out with these figures, so they add up to one cycle. The short wires are the fill booking of
the MSHR file (``fill_book``, ``fill_book_valid``), the bank command and the miss of the tag
pipes (``bank_cmd``, ``bank_cmd_valid``, ``miss``, ``miss_valid``) and the T1 operation that the tag pipes give the victim
buffer and the wait buffers (``vb_look_t1_line``, ``wo_t1_valid``, ``wo_t1_op``), which leave
registers, and the pick into the tag pipes
(``pick_valid``, ``pick_op``, ``lookup_enable``, ``lookup_set``) and the bias table read
address into the memory unit (``bias_line``), which reach registers and macro pins.

The budget between other units is a rule, not a figure taken from the boundary slacks of
``make synth``. Two units that both spend their whole share leave 375 ps too little, so the
unit layouts alone do not prove those paths. They are timed whole by ``make synth`` and by
the reduced layout.

Until the clock tree is built, the virtual clock is ideal like the block's own clock. Once
the tree is built, the virtual clock takes the tree's arrival at the registers as its
source latency, the middle of the earliest and latest arrival at each corner: the slow
corner's figure as the late latency and the fast corner's figure as the early one. The
timing is then repaired again. The timer picks early or late by the role of the clock in a
check, not by the corner, so an input is timed with the slow corner's arrival for setup and
the fast corner's for hold, as intended. An output takes the other figure for its capture
edge, so its setup and hold checks are pessimistic by the difference of the two trees (about
100 ps in the host unit). Setup is signed off at the slow corner and hold at the fast corner.

The block's reset input and the input of the synchronizer laid out alone are the only false
paths, because they reach only the asynchronous clear of the two synchronizer stages. A
unit passes when every net is routed, the router reports no DRC violation, the setup slack
at the slow corner and the hold slack at the fast corner are not negative, and its routed
netlist is proved equal. A missing report section or an undecided proof fails it.
