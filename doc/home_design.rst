bk_home microarchitecture
=========================

bk_home is built from seven units around one directory pipe. Ingress takes every flit off
the agent channels at once, keeps the request table and writes data flits into the data
buffer. The directory pipe takes one operation per cycle, reads the snoop filter, the page
table and the line match of the three entry tables, and decides. The tables carry the
decision out: they allocate entries, queue snoops, start memory reads and writes, and hand
grants to the response unit when their data and snoop answers are in. The behaviour at the
ports is defined in the bk_home interface specification. This document describes how the
units meet it.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Unit
     - Modules
     - Job
   * - Ingress
     - ``bk_home_in``, ``bk_home_in_*``
     - Per agent: flit checks, the request table, arrival queues of new requests,
       write-back and snoop data into the data buffer, snoop responses and acknowledges
       to the tables.
   * - Directory pipe
     - ``bk_home_dir``, ``bk_home_dir_*``
     - Operation pick, filter and page reads, line match, decision, filter and page
       writes with forwarding, flip records.
   * - Snoop filter
     - ``bk_home_sf_*``
     - Filter banks behind the RAM wrapper, tag compare, tree pseudo-LRU, victim choice.
   * - Tables
     - ``bk_home_tt``, ``bk_home_tt_*``, ``bk_home_snp_*``
     - Transaction, eviction and write-back entries with per-sector phases, the line
       match, per-sector wait lists, the entry and way waiters, the snoop sender with its
       per-agent id pools.
   * - Memory
     - ``bk_home_mem``, ``bk_home_mem_*``
     - AXI reads with an id pool freed by the last beat, writes, B matching, errors.
   * - Data buffer and responses
     - ``bk_home_db``, ``bk_home_db_room``, ``bk_home_rsp``, ``bk_home_rsp_*``
     - Sector slots with a free list and per-agent read minimums, grants with two data
       flits per sector, write-back acknowledges, per-agent response channels.
   * - Registers
     - ``bk_home_regs``
     - APB registers, page table initialization, counters, error capture, interrupt.

Shared code is ``bk_home_pkg`` and the primitives that bk_cache uses (``bk_fifo``,
``bk_rr_arb``, ``bk_ram_sp``, ``bk_ram_2p``, ``bk_rst_sync``). Every unit resets on the
synchronized reset, and no agent channel, AXI response channel or APB transfer is accepted
before ``init_done``.

Addresses
---------

Inside the window a line is named by its 20-bit window line ``line[19:0]``. The filter set
is ``line[11:0]`` and the filter tag ``line[19:12]`` at the default size (the set takes the
low ``log2(sf_sets)`` bits and the tag the rest). The page is ``line[19:4]`` and the line in
the page ``line[3:0]``.

Entries and records
-------------------

A record is one request, named by agent and transaction id (``rec = {agent, txn}``,
txn 0 to 143). Entries are numbered globally: transactions 0 to ``txns`` - 1, evictions
next, write-backs last. A line has at most one transaction entry and one eviction entry,
and may have several write-back entries for disjoint sectors. A sector is held by at most
one entry at a time, so the line match returns one holder per sector.

Directory pipe
--------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - D0
     - Pick one operation: snoop outcomes, then woken requests, then write-backs, then new
       requests, round-robin over agents within a class. Present the filter set, the page
       word and the line to the tables' line match.
   * - D1
     - Filter and page RAM read, line match by the tables on the line they registered in D0.
   * - D2
     - Tag compare, forwarding of the filter set and the line match from D3 and D4, flip
       record check, decision.
   * - D3
     - Command to the tables, filter and page row written, pseudo-LRU update, flip record
       written.

``bk_home_dir`` holds the stage registers and a copy of the D3 state kept one more cycle
as D4 for forwarding. D1 also compares its operation's line, set and page word with the two
operations ahead and reads the flip records, so that D2 starts from registered selects. Its
parts are listed below. The pick, the flip records and the RAM wrappers hold state, and the
rest is combinational.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Module
     - Job
   * - ``bk_home_dir_pick``
     - D0 pick by class and agent, bank check, room for entries
   * - ``bk_home_sf_banks``
     - four filter banks behind ``bk_ram_sp``, cleared once after reset
   * - ``bk_home_dir_page``
     - page table behind ``bk_ram_sp``, cleared while ``pt_init`` is set
   * - ``bk_home_dir_fwd``
     - filter row, page word and line match forwarded from D3 and D4
   * - ``bk_home_dir_flip``
     - one flip record per agent, page entry writes
   * - ``bk_home_dir_decide``
     - tag compare, decision, new filter row, errors and counts
   * - ``bk_home_sf_tags``
     - way hit
   * - ``bk_home_sf_victim``, ``bk_home_sf_plru``, ``bk_home_sf_touch``
     - victim choice, tree pseudo-LRU walk and update

Filter array
~~~~~~~~~~~~

A filter row holds the ways of one set and the set's pseudo-LRU bits. A way is a valid bit,
the tag, and per sector a sharer vector of ``agents`` bits and an exclusive flag. The
exclusive flag is only set with exactly one sharer.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Field
     - Default
     - Small
   * - way (valid, tag, 4 x (sharers, exclusive))
     - 1 + 8 + 40 = 49 bits
     - 1 + 16 + 16 = 33 bits
   * - row (ways, pseudo-LRU)
     - 8 x 49 + 7 = 399 bits
     - 2 x 33 + 1 = 67 bits
   * - rows per bank
     - 1024
     - 4

The four banks are single-port. A bank is read in D0 and written in D3 by every operation
except releases and refused messages. D0 picks nothing in the bank of the operation in D3,
which costs a cycle only to an operation three behind another one on the same bank. After
reset the banks write zero to every row, one row per bank and cycle, and D0 picks nothing
until they are done (1024 cycles at the default size, inside the page table clear).

Requests
~~~~~~~~

A request is decided sector by sector, over its mask or, for a woken request, over the
sectors it was woken for. A sector is blocked when an entry holds it or when it has been
handed to another record. A blocked sector puts the request on the wait list of the
sector's holder (``wait_on``). An open sector of an owned line gets an error grant, whoever
asks, and the requester leaves the filter for that sector so that no later snoop reaches
it before its acknowledge. So does every open sector of a no-data upgrade from an agent
whose flip record covers another page. The other open sectors are served.

A no-data upgrade is served sector by sector like any request, and its line is marked in
the flip record at its first served sector. Its sectors that had to wait come back as a
woken no-data upgrade of the agent that now owns the line, through its own record or the
page entry, and are served rather than refused. A no-data upgrade whose first open sectors
were refused has its line marked as refused in its agent's record instead, and its sectors
that come back are refused too, even when the owner has released the line in the meantime.
A line is therefore never split between two flipping agents.

.. list-table::
   :header-rows: 1
   :widths: 16 22 24 14 24

   * - Request
     - Snooped
     - Memory read
     - Grant
     - Filter after D3
   * - read-shared
     - an exclusive holder, snoop-shared
     - unless a holder is snooped
     - E with no other holder, else S
     - requester added, exclusive only if alone
   * - read-own
     - every other holder, snoop-invalidate
     - unless an exclusive holder is snooped
     - E
     - requester alone, exclusive
   * - upgrade
     - every other holder, snoop-invalidate
     - when the requester is not listed and no exclusive holder is snooped
     - E, data when the requester is not listed
     - requester alone, exclusive
   * - no-data upgrade
     - every other holder, snoop-invalidate
     - never
     - E, no data
     - sectors emptied, line marked in the flip record

When an exclusive holder is snooped, ``mem_if_clean`` asks the tables to read memory only
if that holder answers without data. The requester is never snooped, because a copy that
the filter still lists for it has been dropped without a message. Agents that are
snoop-invalidated leave the filter in D3, so their snoop outcomes change nothing. An agent
that is snoop-shared stays a sharer until its outcome says I. A line keeps its way when
its last holder leaves, and it is replaced without a back-invalidation when a new line
needs the way.

A served request for a line that the filter does not hold needs a way. The way is, in this
order, the lowest invalid way, a way with no holder whose line has no open entry, and the
pseudo-LRU way among the ways whose line has no open entry. A chosen line that has holders
moves with them into an eviction entry (``evict``). When no way is left, the whole request
waits for a way (``wait_way``). A new request for a set whose line match reports
``way_waiting`` waits for a way as well, behind the request already waiting. A request
that needs a new transaction entry, or an eviction entry, when none is free waits for an
entry (``wait_entry``). A request on either list is offered again as a woken request and
decided again in full.

New requests are picked only while the free transaction and eviction counts exceed the
number of requests in D1 to D3 and ``entry_waiting`` is clear. A new request therefore
never waits for an entry and never takes an entry that a woken request waits for.
Write-backs are picked only while the free write-back count exceeds the number of
write-backs in D1 to D3, because a write-back has no wait list.

Write-backs and snoop outcomes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write-back is decided per sector of its mask.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Sector
     - Command
   * - held, and ``wb_from`` lists the agent
     - ``wait_sector`` and ``wait_on``, the data goes to that entry
   * - held, and the agent is its exclusive holder
     - the same; the holder is the agent's own transaction, granted and not yet
       acknowledged
   * - not held, and the agent is its exclusive holder
     - ``serve``, a new write-back entry holds the sector until B
   * - otherwise
     - the whole write-back is refused

A refused write-back has the action ``BKH_DO_WB_ERROR`` with its whole mask in
``error_grant``. It changes nothing in the filter, its data is dropped and WB_OWNER is
recorded once. Otherwise the action is ``BKH_DO_WB_ENTRY`` when a sector is served and
``BKH_DO_WB_TO`` when every sector goes to an entry, and the agent leaves the filter for
every sector of the write-back.

A snoop outcome clears the agent from every snooped sector that it neither kept in S nor
answered with ``wbpend``, and clears the exclusive flag of a kept sector whose only sharer
it is. After ``wbpend`` the agent stays listed, as exclusive holder if it was one, until its
write-back is decided. An outcome for a line
that is no longer in the filter changes nothing.

Page table and flip records
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The page table has a 5-bit entry per page (device flag, owner agent), 32 entries to a
160-bit word, in ``pages / 32`` words. The word is read in D0 with the filter row,
forwarded like the row, and written back in D3 when a flip completes. The operation's own
entry is taken from the read word in D1 and from the words of D3 and D4 in D2, by a slot
decoded in D1. D0 picks nothing in
the cycle of a page write. While ``pt_init`` is set, one word is cleared per cycle and the
flip records are reset, so ``init_cycles`` must be at least ``pages / 32``. In the small
configuration the page index is the low 8 bits of the page, and pages 256 apart share an
entry.

Each agent has one flip record (busy, direction, page, 16-line mask and 16-line refused
mask). D2 prepares the record that each outcome of its decision would leave, registers them
with the outcome, and D3 writes the chosen one. The operation then in D2 reads the records
with that write already applied. It read its agent's record and every record's claim on its
line in D1, from the records as the write then in D3 left them. The records prepared in D2
are compared with the line of the operation in D1 as well, so the younger operation takes
the claims of the record that D3 writes without a compare of its own.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Event
     - Record and page entry
   * - no-data upgrade with a served sector
     - record to device on the page, line marked; the 16th line writes the page entry
       (device, owner) and frees the record. A woken sector of a page already in device bias
       on its own agent changes nothing.
   * - no-data upgrade with refused sectors
     - line marked refused
   * - new no-data upgrade, before its decision
     - refused mark of its line cleared, even when the request waits for a way or an entry
   * - release of a marked line of a flip to device
     - line unmarked, which is how an abandoned flip is undone; the record is freed with
       its last line
   * - release by the owner of a device page
     - record to host on the page, line marked; the 16th line writes the page entry back
       to host bias and frees the record
   * - bad release (``bad`` set)
     - acknowledged with ``BKH_DO_RELEASE``, no other effect
   * - any other release
     - acknowledged, RELEASE recorded

A line is owned when a flip to device has marked it, or when its page is in device bias and
the owner's flip to host has not marked it. Requests for an owned line get error grants and
send no snoop. Only the no-data upgrade that marked the line goes on with its own sectors
that had to wait. A line released by the owner of a device page is in host bias, and a
no-data upgrade of another agent that is served for it marks it in that agent's record.

The refused marks belong to the record's page and are kept while the record is free, until
a no-data upgrade of another page moves the free record there and clears them. A record
that is busy with another page takes no mark, because that agent's no-data upgrades of
other pages are refused until its own flip ends.

Forwarding
~~~~~~~~~~

The operation in D2 read its row, page word and line match before the two commands ahead
of it took effect. ``bk_home_dir_fwd`` takes the newer of the rows that D3 and D4 wrote to
the same set, and the newer of their page words at the same address. The line, set and page
word address are compared with those of the two operations ahead in D1, and the row's choice
is registered. The tag compare runs on the three rows at once, and the choice selects the
hit. It replays the D4 and then the D3 command on the line match. The sectors that a request serves or refuses become
busy under its transaction entry, with its snooped agents in ``wb_from``. The sectors of an
evicted line become busy under the eviction entry, with its holders in ``wb_from``. Sectors
served by a write-back become busy under the write-back entry, and the sectors it sends to an
existing entry become busy under ``wait_on``. The latter holds even when that entry has ended
since the line match, because the tables then give the sector to another entry until the
write's B, and a request told to wait on the ended entry is woken at once. The way of every
command that opens or extends an entry is marked open in its set, except for
``BKH_DO_WB_TO``, whose line may have left the filter. A new entry number is taken
from ``free_*_entry`` while the command is in D3 and is kept with the command in D4. The
operation three ahead wrote its bank in the cycle of this operation's D0, which the bank
check prevents, so it needs no forwarding.

Timing
~~~~~~

These estimates were made before the first synthesis, whose figures are under `Synthesis`_.
The longest path inside the pipe is in D2: the row forwarding mux, tag compare, hit way
select, sharer logic, the hold decision and the write of the new way into the row, about
30 logic levels. The flip record compare (nine 16-bit compares) and the page entry select
run beside it. The D0 path from the inputs through the bank check, round-robin pick and
line mux to ``match_line`` is about 12 levels, and it ends in the tables' registers of the
line. That path crosses two units and is the first to check after synthesis.

Unit bench
~~~~~~~~~~

The bench ``tb_home_dir`` runs the pipe against a behavioural model of the tables (entries
with random sector lifetimes, per-sector wait lists, way and entry waiters, snoop outcomes
after random delays) and a reference of the decisions with its own filter, page table,
flip records and forwarding. It compares every field of every command and error, and
fails when a sector is held by two entries or a request is never answered. The model carries
out a write-back's awaited sectors as the tables do, so a sector whose entry has ended is held
again. It runs four benches: the small configuration on four sets, the small configuration on
one set, the default configuration with nine agents, directed rounds on the small configuration, and a
directed case of two agents flipping one page. In each round an agent writes back a sector of its own granted transaction,
the transaction ends zero to three cycles after the write-back is picked, and another agent
asks for the sector one or two operations behind the write-back. In half of the rounds the
write-back also carries a sector that the agent owns with no entry, so that it opens a
write-back entry as well.
In the directed case of two flipping agents, sectors are held for at least 100 cycles. A
sector of a no-data upgrade refused on a device page waits across the owner's releases and
must still get an error grant, and a line that the owner released and the other agent then
flipped must refuse a read of a third agent.

Line match and command
----------------------

The line match reports, per sector of ``match_line``, whether an entry holds it
(``busy``) and which (``holder``). A sector whose transaction has ended and that has
been handed to its oldest waiter is not busy. It is marked ``handed`` with the waiter's
record, and ``holder`` still names the entry whose wait list it heads. ``wb_from`` lists
the agents whose write-back of the sector the holder will take, which are the agents it
has a snoop outstanding to and those that answered it with ``wbpend``. An eviction entry
holds every sector of its line until it ends as a whole, and takes a write-back from every
holder it was given. ``way_open`` marks the ways of the looked-up set whose line has an
open transaction or write-back entry, found from the set and the ``way`` of the latest
command that opened or extended the entry. ``way_waiting`` is set while a request waits
for a way of the looked-up set, or has been woken for one and is not yet back through the
pipe, so that new requests for the set wait behind it.

The tables register ``match_line`` as the pipe presents it in D0 and compare it in D1 with
the entries and wait lists as they are then. The match therefore shows every command up to
that of the operation three ahead, which is of another filter bank, and leaves out the
commands of the two operations ahead, which the pipe forwards in D2.

A command that needs a new entry takes the one named by ``free_txn_entry``,
``free_evict_entry`` or ``free_wb_entry`` in the cycle of the command. The pipe does not
send a command that needs an entry while the count is zero.

A command can name an entry that has ended since its line match was taken, as the line's
transaction entry (``use_existing``) or in ``wait_on``. A served request then takes an entry
as described under the commands below, a write-back goes to the entry that holds the sector
at that time, and a ``wait_on`` that names the ended entry wakes the request at once. A
request put on the way or entry wait list when a way or an entry is already free again is
woken at once as well. A woken way waiter that is decided without waiting for a way again
wakes the next way waiter of its set, because a way can be left over without any entry
ending.

Ingress
-------

Each agent has a request channel unit (``bk_home_in_req``) and a snoop-response channel
unit (``bk_home_in_srsp``). A flit is taken into a one-flit register and handled there in
the next cycle. Ready is low before ``init_done`` and while a flit waits in the register,
which it does only for the reasons in the table below. The queues behind the register,
except the acknowledge queue, have room for everything that an agent keeping the rules can
have outstanding, so they never hold a flit up.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Flit waits for
     - At most
   * - slots of a write-back or a snoop response with data (allocation port)
     - 2 × ``agents`` + 1 cycles, one of them always, to take the slots. The port takes
       one message a cycle, snoop responses round-robin over agents, and takes turns with
       write-back headers while both wait. A write-back header also waits while the data
       buffer has no room.
   * - a half write port of the data buffer (data flits)
     - 2 × ``agents`` - 1 cycles, round-robin over the two channels of every agent. R
       beats use a RAM of their own.
   * - room in the agent's two-entry acknowledge queue
     - ``agents`` cycles, the tables taking one acknowledge a cycle round-robin over agents
   * - the free port after a message cut short
     - 2 × ``agents`` - 1 cycles

A request without data is checked and written to the request table and to the agent's
arrival queue in one cycle. The queue (``bk_home_in_queue``) holds up to 144 requests in a
RAM behind a two-entry stage, and a request goes straight to the stage while the RAM is
empty, so it reaches the pipe on ``new_valid`` the cycle after its flit was taken. The
request table holds one record per transaction id: the line, and per sector the op, the
``bad`` flag, ``nodata`` and the sectors of the request that opened it. The table is kept twice. One copy is read as the flit is
taken, to check the id against the open record, and the other serves ``rec_read``. A
one-deep bypass covers a record written in the cycle of that read. The open sectors of
every record are kept in flops, set by a request and cleared one cycle after an
acknowledge of the same agent has been handed to the tables. A request that reuses the id
therefore reaches the tables after that acknowledge has read its entry.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Request
     - Handling
   * - reserved op, or a zero ``mask`` on other than a release
     - dropped with error 6, no answer
   * - ``txn`` out of range or not fitting the op
     - dropped with error 10, no answer
   * - ``txn`` of an open record of another line, or with one of the sectors open
     - held, together with every later request of the agent, until acknowledges close
       the record, and dropped with error 10 after 255 cycles
   * - wrong ``agent``, outside the window, or a malformed flit
     - queued with ``bad`` set (errors 1, 2 or 6), answered by the pipe
   * - anything else
     - queued, and the record opened on its sectors (a release opens nothing)

A clashing request is taken off the channel into the agent's held queue
(``bk_home_in_queue``, 144 entries), and every later request of the agent follows it there
until the queue is empty, so requests keep their arrival order. The oldest held request
moves to a wait register, which reads its record from the checked copy of the table in
that cycle and compares it with the open sectors each cycle. Once the record no longer
clashes, the request is written to the table and the arrival queue like a new one. After
255 cycles it is dropped with error 10. Errors of a held request are recorded as it leaves
the wait register.

A write-back header takes a data-buffer slot for each sector of ``mask`` through the
shared allocation port, then its data flits are written half by half. The write-back
reaches the pipe on ``wb_valid`` once its final flit is written, through a queue of 128
entries, one for each write-back id. A header with a wrong ``agent`` or outside the window
takes no slots, its data flits are dropped and the write-back is passed on at once with
``bad`` set. A data flit out of sequence or with a changed header ends the message: the
write-back is passed on with ``bad`` set, its slots go back to the free list, and flits
are dropped up to the next ``last``.

Snoop responses pass the allocation port as well, with or without data, because each
gives back the reservation its snoop took (see `Data buffer`_) and takes its data slots
out of it. A response whose ``kept_s``, ``datamask`` or ``wbpend`` lies outside its
``mask``, or with ``datamask`` and ``wbpend`` on one sector, is passed on as I without data
(error 6). Snoop responses wait in a queue of eight, one for each snoop the agent can have
outstanding, and acknowledges in a two-entry queue of their own. Snoop responses and
acknowledges of all agents are merged round-robin onto ``srsp`` and ``ack``, and a choice
that waits is kept until it is taken.

A clashing request waits because an agent may reuse an id as soon as it has sent the
acknowledge that closes it, and that acknowledge travels on the other channel, behind
snoop responses, so it can arrive after the request.

Every channel unit records at most one error per message, at its header or at its first
bad data flit, one cycle after the flit was handled. A request or write-back that ingress
has recorded is passed on with ``bad`` set, and a snoop response or acknowledge with
``recorded`` set. No unit behind ingress records such a message again.

Data buffer
-----------

The data buffer holds ``db_slots`` sectors (192 at the default size) in four
``bk_ram_2p`` arrays of 256-bit halves. R beats write a whole sector into the first pair,
and data flits write the second pair, one flit per half a cycle, so two agents can write at
once. R beats and flits therefore never wait for each other, which costs a second copy of
the slot storage. A flag per slot, set by an R beat and cleared by a flit, selects the pair
that a read returns. One whole sector is read per cycle, the response unit and the AXI
write path taking turns when both ask, and the data comes the cycle after the read. Each
array takes the read address, the enable and the choice of reader in copies that synthesis
keeps apart, so that a late net drives only a few macros and the ready to the response unit
drives none. The flag is looked up from each reader's slot beside them.

Free slots are kept in a ring of slot numbers that starts full after reset. The ring is
read eight deep, so a memory read and a write-back or snoop response can both take up to
four slots in one cycle. When both ask and only one fits, the one refused in the previous
cycle goes first. Slots come back from the tables one a cycle, registered in the tables
first, and from ingress up to four a cycle.

Before a snoop is offered to its agent, the top asks the data buffer to reserve a slot
for each snooped sector, one agent per cycle in round-robin order. The snoop's valid to
the agent rises with the reservation and stays until the handshake. Memory reads and
write-backs may only take slots beyond the reserved count, while a snoop response takes
its data slots from its snoop's reservation and gives back the rest. Snoop responses
therefore never wait for room.

Data whose slot is freed only when an agent's grant reads it waits for as long as that
agent holds its response channel, and a snoop's reservation waits for as long as the snooped
agent holds its snoop channel, so such room is counted per agent (``bk_home_db_room``). The
payer of a sector is the agent in the record of its transaction.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Room
     - Charged to the payer
     - Given back
   * - memory read
     - a slot per sector at the allocation
     - when the tables free the slot
   * - snoop of the exclusive holder of a transaction sector (``mem_if_clean``)
     - a slot per sector at the reservation
     - at the response, unless the sector's data came with it
   * - snoop data of such a sector
     - kept on the data's slot from the reservation
     - when the tables free the slot
   * - write-back data that a transaction takes for its grant, after ``wbpend``, from a
       snoop crossing it, or from the last owner before the request
     - a slot per sector, a cycle after the command that hands it over
     - when the tables free the slot, or to the next payer that the slot is handed to
   * - snoop of a sharer or for an eviction, charged to the snooped agent
     - a slot per sector at the reservation
     - at the response

Write-back data that arrives for a transaction after ``wbpend``, or while the snoop of its
writer is outstanding, serves the grant only while the payer has room for a snoop (the same
flag). Otherwise it is only written to memory, its slot is freed by the B, and the grant
reads memory after that B like any other read of the payer.

Snoops of sharers and of evictions have no payer, because their responses carry no data
for a grant and their slots are freed by the memory write. Their reservations are charged to
the snooped agent instead, until the response. An agent's count therefore holds its grant
data and the reservations of the snoops in its channel, and every agent is owed a minimum
of 8 slots (8 × ⌊``db_slots`` / (16 × ``agents``)⌋ when that is more), less its count.

An agent may start a read while its minimum, less its count and the read that waits in the
memory unit, has room for four sectors, or while the free slots not reserved for snoops
cover what all agents are owed plus 8. The flags are registered, so a read that an agent's
own room admitted in the cycle before is not yet counted. Its own flag then needs room for
eight sectors instead. The 8 of the shared rule leave room for the read being admitted and
for the one picked in the cycle before. What all agents are owed is summed from each
agent's shortfall below its minimum, which is registered with its count. The waiting read
and the read charged in the cycle before are therefore taken off the free slots but not yet
off their agents' shortfalls, which errs on the safe side by at most eight slots. An agent's
own flag is held low while a snoop that would be charged to it waits in a channel register
for its reservation, so that the read never takes the room that the snoop was offered for.

A snoop is reserved when every agent that it charges stays within its minimum and the
snooped agent's unpaid reservations stay within four sectors, or when the free slots not
reserved, less the snoop, cover what all agents are owed plus 26. The flags that decide this
are registered, and a reservation, a settled snoop and the slots of a read reach the counts
a cycle late. The own room of these flags is what is left after the read waiting in the
memory unit, the read that the agent's own flag admitted in the cycle before, and the one
that it may admit in the cycle of the snoop. The owner of a freed or claimed slot is read
from the slot owner table in a cycle of its own, so such a slot reaches its owner's count
two cycles late. A snoop that charges an agent that the snoop reserved in the cycle before
has charged as well therefore takes only the shared room, whose margin of 26 covers two
reads (8), the reservation of the cycle before (4) and the slots that come back to their
agents meanwhile (14, which are the four sectors of a settled snoop and two cycles of four
claimed sectors and a freed slot). A snoop that would fit its agents' own room but for a
read that their flags may have admitted stays in the channel register, and is reserved
within two cycles, because the own read flags of those agents stay low while it waits. Any
other snoop that gets no reservation is given back to its entry: its id is freed, the entry
offers its sectors again, and the channel register is free for the next snoop of another
payer. The entries offer a paid sector only while its payer has room for four more sectors,
and any other sector only while the snooped agent has, so given-back snoops are rare.

The tables offer a sector for a memory read only when its agent has room, so a read of an
agent without room never waits in front of the others, and write-backs take slots that AXI
writes give back. An agent that holds its response channel keeps its grant data within its
own minimum, or within the shared room, and an agent that holds its snoop channel keeps the
reservation of the snoop waiting there within its own minimum as well. Room that waits for a
held agent therefore never comes out of another agent's minimum, and every other agent keeps
room for a four-sector read or snoop at a time. A snoop of an agent whose minimum is full of
its own grant data waits in its entry until those grants leave. This never makes two agents
wait for each other while every ready is high. A sector's memory read starts only after
every snoop of the sector is answered, and the data of a paid snoop waits only for that
snoop, whose room was reserved before it was sent. Grant data in an agent's count therefore
never waits for a snoop of another agent, and leaves once the agent takes its grants. With
``BKH_CFG_SMALL`` the three minimums of 8 take all 24 slots, so an agent reads and is
snooped within its own 8 slots, except in the cycle or two after slots come back and before
their agents' counts have seen them.

The unit bench ``tb_home_room`` drives the data buffer alone. One agent's snoops return data
that never leaves, and the bench checks that the agent is refused before it takes the other
agents' minimums, that its refused snoop is given back while every other agent, an eviction
snoop and a write-back still find room at once, that write-back data handed to its grant is
charged to it, and that every count returns to zero once its slots are back.

Memory
------

``bk_home_mem_rd`` takes a read request in the cycle that an AXI id and a slot per
requested sector are free, and places the AR into a two-entry queue, so AR valid follows
one cycle after ``rd_valid``. The burst spans the lowest to the highest requested sector.
The entry, line, mask, first sector and slots of each burst are written into a
``bk_ram_2p`` by id. An R beat reads that record as it is taken, and in the next cycle
the beat's data is written to its slot and reported on ``rdata`` to the tables. Beats of
sectors not requested are dropped. An id returns to its pool with the last beat of its
burst. ``axi_r_ready`` is high from ``init_done`` on.

``bk_home_mem_wr`` takes a write request when a write id, a place in the AW queue and a
place in the burst queue are free. The W side walks each burst from its lowest to its
highest sector, reading a written sector from the data buffer or sending a zero strobe
for a sector between them. Reads are issued only while the four-entry W queue has room
for their data. B is matched to its id's entry and reported on ``wdone`` a cycle later.
An R or B whose id is not in flight is dropped with error 9, a read error is reported
with status ERR and error 7, and a write error with error 8. An id that is being given back
in the cycle after its last beat or its B no longer counts as in flight, so an R or B that
repeats it in that cycle is dropped with error 9 as well.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Path
     - Cycles
     - Measured by
   * - ``rd_valid`` to ``axi_ar_valid``
     - 1
     - ``make test TESTS=home_edge``
   * - R handshake to ``rdata_valid``
     - 1
     - ``make test TESTS=home_edge``
   * - R handshake to first grant flit, grant offered the cycle after ``rdata``
     - 3
     - ``make test TESTS=home_edge``

Responses
---------

``bk_home_rsp`` routes each grant to its agent's channel (``bk_home_rsp_chan``), which
keeps grants with data and one-flit messages (write-back acknowledges, error grants and
grants without data) in two queues of ``BKH_RSP_DATA_DEPTH`` (2) and
``BKH_RSP_SHORT_DEPTH`` (4) places. The channel reads the sectors of the grant at the
head of its data queue one by one, and a grant that reaches an empty queue has its first
sector read in the same cycle. The first half of a sector leaves on the channel in
the cycle its data returns, and the second half from a one-sector buffer. The next read
is issued as the second half is taken, so a grant of several sectors leaves without gaps.
The channels share the data buffer's read port round-robin. ``grant_done`` is sent with
the data of the last sector of a grant. The two queues of a channel take turns at message
boundaries, and a flit that waits is kept until taken.

The tables count the free places of each channel's two queues as credits. A grant takes a
credit of its queue when it enters the tables' output register, and the channel gives the
credit back (``data_freed``, ``short_freed``) as the message leaves the queue, so
``grant_ready`` never falls and an agent that holds ``agt_rsp_ready`` low stops only its
own messages. An entry offers a grant or acknowledge only for an agent that has a credit
in both queues, and the answers that need no entry wait in a queue per agent
(``bk_home_tt_respq``, 288 places, one request and one write-back per record). A credit
takes three cycles to come back, and the one-flit queue has four places, so one-flit
messages to one agent can leave one a cycle.

Registers and reset
-------------------

``bk_home_regs`` holds the registers of the specification. After the synchronized reset
it holds ``pt_init`` for ``init_cycles`` cycles and then sets ``init_done``, which opens
every agent channel, R and B. A page-table clear holds ``pt_init`` again without closing
the channels. The counters are summed from the ``bkh_evt_t`` of ingress, the tables and
the memory unit a cycle before they are added, and the high half of a counter is
snapshot into CNT_HI when its low half is read. The registers take the errors of every
ingress channel, the pipe, the tables (snoop responses and acknowledges apart) and both
memory paths, and count each of them.

Tables
------

The tables hold every open transaction of the home: 192 transaction entries, 32 eviction
entries and 32 write-back entries at the default size, numbered globally as described in
`Entries and records`_. All three kinds are built from the same entry (``bk_home_tt_entry``),
which keeps its line and, per sector, the phase of the one transaction that holds the sector
and the head and tail of the sector's wait list. Everything is in flops except three arrays
indexed by record (the wait list links and the acknowledge map), which sit behind
``bk_ram_2p``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Job
   * - ``bk_home_tt``
     - Command decode, entry allocation and freeing, acknowledge map, slot release gathering
   * - ``bk_home_tt_entry``
     - One entry: line, per-sector phase, wait list head and tail, candidates for grants,
       memory reads and writes and snoops
   * - ``bk_home_tt_match``
     - Line match over every entry, on the registered line
   * - ``bk_home_tt_wake``
     - Wait list links, entry and way waiters, hand-over, woken requests, ``entry_waiting``
   * - ``bk_home_tt_resp``, ``bk_home_tt_respq``
     - Grant and write-back acknowledge output, channel credits, per-agent queues of
       answers that need no entry
   * - ``bk_home_tt_mem``
     - Memory read and write picks, reads only for agents with data-buffer room
   * - ``bk_home_tt_slots``
     - Data buffer slots given back, registered and then one a cycle
   * - ``bk_home_tt_pick``
     - Round-robin pick over entries
   * - ``bk_home_snp``, ``bk_home_snp_agent``
     - Snoop sender: per-agent pick, id pool and id map, snoop response matching

Sector phase
~~~~~~~~~~~~

A sector of an entry is open from the command that starts it until every item below is
clear. A sector that is open, or has waiters that it has not yet handed over, is busy in the
line match.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``rec``, ``req_mask``
     - Requester (agent, txn) and the sectors of its request, or the record the sector was
       handed to
   * - ``owner_valid``, ``owner``
     - Exclusive holder left by the last transaction, set by its acknowledge
   * - ``grant_need``
     - Grant not yet passed to the response unit
   * - ``ack_pend``
     - Granted, completion acknowledge not yet received
   * - ``excl``, ``need_data``, ``flip``
     - Grant kind from the command
   * - ``snp_out``, ``snp_sent``
     - Per agent, snoop outstanding and snoop sent
   * - ``mem_if_clean``
     - Read memory once every snoop is answered without data and no write-back is awaited
   * - ``rd_need``, ``rd_busy``
     - Memory read to send, memory read sent
   * - ``wb_wait``, ``wb_agent``, ``wb_in``
     - Write-back awaited after ``wbpend``, from which agent, and write-back data received
   * - ``slot``, ``slot_grant``, ``slot_write``
     - Data slot and its readers still to come (response unit, memory write)
   * - ``wr_need``, ``wr_busy``
     - Memory write of dirty data to send, write sent and waiting for its B
   * - ``wback_owed``, ``wback_need``, ``wback_rec``
     - Write-back acknowledge owed after the B, and its record
   * - ``wb2_valid``, ``wb2_slot``, ``wb2_rec``
     - Write-back that came while the sector's own write was still going, written after
       that write's B
   * - ``handed``, ``waiters``, ``head``, ``tail``
     - Wait list of the sector and its hand-over to the oldest waiter

A sector is granted once its snoops are answered, no write-back is awaited, its memory read
has returned and its data is in (when the grant carries data). Ready sectors of one request
(the same record and request mask) with the same status go in one grant, so the grants of
one request are disjoint. A no-data upgrade is granted sector by sector, each after its
snoops are answered and every write of its newest data has its B. Dirty data from a snoop response or a
write-back is always written to memory, and the sector stays open until that write has its
B. A read error gives a grant with status ERR for that sector.

Commands
~~~~~~~~

The tables carry out every command in the cycle it arrives.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Action
     - Work in the tables
   * - ``BKH_DO_REQ``
     - ``wait_entry`` or ``wait_way`` put the record on the entry list or on the way list of
       ``set`` and nothing else is done. Otherwise the ``serve`` and ``error_grant`` sectors start in
       the line's transaction entry, an error-granted sector as a transaction of its own
       that is granted with status ERR at once and held until its acknowledge, and each
       ``wait_sector`` sector joins the wait list of ``wait_on``. With ``evict`` set, the
       victim sectors that have holders start in a new eviction entry.
   * - ``BKH_DO_WB_ENTRY``, ``BKH_DO_WB_TO``
     - Each sector goes to the entry that holds it when the command is carried out, which
       is ``wait_on`` or, if that entry has ended since the line match, the transaction entry
       that one of the last three served requests of the line took. A ``wait_sector`` sector
       that no entry holds any more goes to such an entry if it is still open, which then
       holds the sector again. Any other sector goes to a new write-back entry, which holds
       it until the B. A sector that waits for this agent
       (``wb_wait``, or a snoop to it outstanding) takes the data as its own, and any other
       sector is held by that entry as a write-back of its own. The other sectors of the
       write-back are dropped. The write-back is acknowledged once, by the part whose B
       comes last.
   * - ``BKH_DO_SNPRES``
     - The snoop outcome is applied to ``op.snp.entry``.
   * - ``BKH_DO_WB_ERROR``, ``BKH_DO_RELEASE``
     - Write-back acknowledge from the queue, write-back data slots given back.
   * - ``BKH_DO_BAD``
     - Error grant for a request, write-back acknowledge for a write-back.

A sector whose transaction has ended but that still has waiters, or has been handed to
one, stays with its entry, and ``wb_from`` lists its last exclusive owner. A write-back of
that owner goes to the entry, also when the pipe asks for a new write-back entry, so the
sector is handed over only after the write's B. When the woken waiter is served before that
B, the write-back data serves its grant and no memory read is made. A write-back that finds
the sector's own write still going is kept in the second write slot and written after that
write's B, because AXI does not order two writes of one sector. A memory read of a sector
waits until no write of it is left and every snoop of it is answered. A ``wait_sector``
sector whose entry ended after the pipe read the line match, with no open entry of the line
left to take it, goes to a new write-back entry, and one write-back entry is left out of
``free_wbs`` for this.

The transaction entry of a served request is ``entry`` when ``use_existing`` is set and that
entry still holds the line, else the entry that one of the last three served requests of the
line took, else a new entry. This covers a line whose entry was allocated or freed after the
pipe read the line match. A served request that does not take ``entry`` is recorded with the
entry it took, also when that entry came from an earlier record. Requests that take an entry
by forwarding follow each other within two cycles, so a chain of them that names an ended
entry reaches the line's entry however long the chain is. A new entry is the one offered on
``free_txn_entry``, ``free_evict_entry`` or ``free_wb_entry`` in the cycle of the command,
the lowest free entry of its table. An entry is freed one cycle after its last sector goes
idle, never in a cycle in which the command names it. Snoop outcomes of eviction entries do
not pass through the pipe, because the victim is no longer in the filter.

Wait lists
~~~~~~~~~~

Each sector of each entry has a wait list, linked through one link array per sector indexed
by record (``agent`` x 144 + ``txn``). A join writes the link of the old tail, and a join of
a sector that is no longer held by ``wait_on`` wakes the request at once. When a sector's
transaction ends and it has waiters, the head is handed the sector: the match reports the
sector as ``handed`` to ``handed_rec`` with ``holder`` the handing entry, the record is read
from the request table and offered to the pipe with ``woken`` set and ``wake_mask`` the
sector. When the woken request is served, the sector opens in place if the handing entry is
the line's transaction entry, else the rest of the wait list moves to the serving entry. An
error grant for a handed sector passes the sector to the next waiter.

The round-robin pick over the entries with a sector to hand over is registered, together
with the sector and the head of its list, so a hand-over starts two cycles after the
transaction ends. The held pick is dropped and replaced when its sector no longer asks for a
hand-over in the cycle it would be taken. A join of the same sector in the cycle of the take
writes the link of the old tail after the take has read it, so a lone waiter's successor is
then taken from the join itself. A join's link is written one cycle after its command, from
registers, and a take in that cycle that reads the link being written takes the joining
record from the registered write instead.

Requests that wait for a transaction entry or for a way are kept on one entry list and on
per-set way lists, linked through a fifth link array. Every waiter on them is one request:
its record, its waiting sectors and the sectors of its request. A record is on these lists
at most once. Sectors of the record that are told to wait while it is listed are kept in a
table of 16 places, one per record, each sector with the sectors of its request. A launch of
the record's node wakes the node's waiting sectors together with the table's sectors of the
same request. When the table still holds sectors of another request of the record, the node
stays at the head of its list as that request and is launched again for it, one pipe
operation per request. A woken request that is told to wait again goes back to the front of
its list. A way list is opened for a set on its first
waiter. There are at most (``txns`` + ``evicts`` + ``wbs``) / ``sf_ways`` of them, because
every way of such a set holds an entry. Every entry that ends in the set gives the head of
the list one wake-up. A node that stays at the head of a way list for another request of its
record is marked paid and is launched again without a wake-up, because the wake-up that
launched the record covers all of its requests. The table can hold sectors that wait for an
entry under a record listed for a way, and these must not wait for an entry of the set to end.

A freed transaction entry goes to the oldest entry waiter. The head of the entry list is
woken while more transaction and eviction entries are free than entry waiters are on their
way back through the pipe, and ``entry_waiting`` is set while the list is not empty or such
a waiter is on its way, so the pipe makes new requests join the list behind it. The record
and sectors of every woken request are read from the request table with ``rec_id`` and
``rec_mask``. The woken sectors all belong to one request, so the lowest of them gives the
op, ``bad`` and ``nodata`` of the woken request, and the sectors of its request become its
mask. The pipe decides the woken sectors alone, and the tables group its grants with the
other sectors of the same request.

The entry list, the way lists and the direct wakes take a command one cycle after the
tables carry it out, and the ends of entries reach the way lists' wake-ups one cycle late
as well. ``entry_waiting`` counts a push to the entry list from that cycle, and the line match
reports the set of a way push from that cycle in ``way_waiting``, so the pipe sees a new
waiter in the same cycle as before. The return of a woken entry waiter is taken from the
command itself, so ``entry_waiting`` falls in the cycle after its command. A woken way waiter
keeps its set's list one cycle longer than the command alone would need.

Each transaction and write-back entry keeps the filter way of its line from the command
(``way``). The line match reports in ``way_open`` the ways of the looked-up set that have
such an entry, so the pipe never picks them as victims. Eviction entries are left out,
because their line has already left the filter.

Snoop sender
~~~~~~~~~~~~

Each entry offers, per agent, the sectors with a snoop outstanding and not yet sent that
need the same kind of snoop, so several sectors of a line go to an agent in one snoop. Per
agent, a round-robin pick over the transaction and eviction entries takes one snoop a cycle
when the agent's channel register is free and an id is free. A paid sector is offered only
while its payer has room (see `Data buffer`_), and a snoop that the data buffer gives back
frees its id and leaves the register. Ids come from a pool of ``snoops`` (8) per agent,
numbered 0 to 7. The id map keeps the entry, sectors, op and payers of every outstanding
snoop. A snoop response is matched by agent and id and frees the id. A
response whose id is not outstanding records ``BKH_ERR_SNP_MATCH`` and is dropped. A response
whose mask differs from the snoop's also records ``BKH_ERR_SNP_MATCH``, and its ``kept_s``,
``datamask`` and ``wbpend`` are applied to the snoop's sectors. A response that has
``kept_s`` after a snoop-invalidate records ``BKH_ERR_FLIT`` and is passed on as I without
data for the snoop's sectors. A response with ``error`` set is passed on as I without data
for the snoop's sectors whatever else it breaks, and records ``BKH_ERR_SNP_DEVICE`` with the
snooped line when none of the other codes applies. Transaction and eviction entries both
get their outcomes from here, so this is the only place that records SNP_DEVICE. A response
with ``recorded`` set records none of these, and a response recorded here is passed on with
``recorded`` set. The data slots of sectors that are not taken are given back.

Acknowledges and slots
~~~~~~~~~~~~~~~~~~~~~~

The acknowledge map holds, per record, the transaction entry of its last served command and
is read when an acknowledge arrives, so the acknowledge reaches its entry one cycle later. An
acknowledge for sectors that no entry awaits records ``BKH_ERR_ACK_MATCH``, unless it has
``recorded`` set or the record's last answer was the error grant of a bad request, which
holds no entry. The error's address is the line of the mapped entry when that entry holds a
sector of the record that is granted or still to be granted and not yet acknowledged. It
is 0 for a record that has ended or was never used, and for one whose requests still wait
for all of their sectors (in sector wait lists, for an entry or for a way). Every
write-back record (agent, id below 128) has a count of its sectors still waiting for their
B, which decides the part that acknowledges. A data slot
is given back once its readers are done:
the response unit (``grant_done``) for granted data and the memory write (``wdone``) for
dirty data. Slots of snoop data that matches no snoop are given back at once, and slots of
dropped write-back sectors one cycle after the command. An entry finds the release of a slot
from its state and the readers' reports, and of the command it looks only at a serve that
hands the last owner's write-back data to its grant, which keeps that slot. The tables
register every release before the one-a-cycle return, so a slot reaches the data buffer at
the earliest three cycles after the report of its last reader.

Timing
~~~~~~

The line match registers ``match_line`` in a copy for each of 16 groups of entries and one for
the way waiters, and compares the 20 window line bits of every entry with it in the next
cycle. The pipe's pick
therefore ends in those copies, and the match is one compare and an OR tree deep into the
pipe's D2 register. The slot releases are registered before the slots' decode for the same
reason (see `Acknowledges and slots`_). The command's line is compared with every entry at
once, so that the entry numbers of a command select single flags, and each entry is told by
a one-hot select whether it serves the request. A memory read, write,
snoop or grant leaves its entry one cycle after the entry state allows it, through a
round-robin pick and an output register. The wake unit starts from registers only: the
hand-over pick and the command's list pushes are registered (see `Wait lists`_), so the
request table read address and the wait-list registers follow neither the search over the
entries nor the pipe's command. Every waiter on the entry and way lists is kept with its record
index, and the set of a way push is compared with the way lists' sets in the cycle of its
command, so neither the launch nor a list write sums a record index or compares a set.

Synthesis
---------

bk_home is synthesized at the default configuration with the same script and constraints
as bk_cache (``make synth-home``). The netlist has 1,714,243 cells and 216,577 registers,
with 40 SRAM and 253 register-file macros, and it misses the 1876 ps clock before any
repair. The tables hold 167,516 of the registers, because every entry keeps its four
sectors' state in flops and most of its per-sector fields are read through wide indexed
selects. Figures of identical RTL move by up to about 250 ps from one run to the next, and
more where one unbuffered net of many loads carries most of a path.

.. list-table:: Worst setup slack per unit, slow corner, before repair
   :header-rows: 1
   :widths: 16 16 68

   * - Unit
     - Slack (ps)
     - Worst path
   * - ``u_tt``
     - -2,104
     - from the level of an acknowledge queue in ingress into the tables' registered
       acknowledge error (``ack_q_err``), most of it on one full-adder output of 17 loads
   * - ``u_in``
     - -1,303
     - from the tables' registered handed entry (``hand_entry``) through the wake unit's
       launch pick into the woken record's registered txn (``rec_txn``), most of it on one
       net of 37 loads
   * - ``pick_to_match``
     - -1,296
     - from the pipe's D3 command into an entry's sector state (``sec_q``)
   * - ``u_db``
     - -926
     - from the head of a response channel's data queue through the room counts into the
       read flag (``read_memory``)
   * - ``u_mem``
     - -676
     - from a request held in ingress into the write data of the read path's burst table
       macro
   * - ``u_regs``
     - -588
     - from a request held in ingress into a counter increment register
   * - ``u_dir``
     - -472
     - from the flip unit's refuse flag (``pending_refuse``) through the forwarding of D3's
       row into the registered filter row (``d3_row``)
   * - ``u_rsp``
     - -5
     - from the head of a channel's data queue into its final-flit flag (``pending_final``)

Every unit has paths to pipeline. The wake unit's launch pick reaches ingress's woken record
register in one cycle, the tables check an acknowledge against ingress's queue and update
each entry's sector state from the B and the command in one cycle, the room counts follow a response channel's queue head in one cycle,
and a request held in ingress reaches the memory unit and the registers in one cycle.

Interfaces between units
------------------------

Every group is a valid/ready handshake unless marked as a pulse.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Signals
     - From, to
     - Content
   * - ``new_valid/ready/new`` per agent
     - ingress, pipe
     - ``bkh_req_t`` at the head of the agent's arrival queue
   * - ``wb_valid/ready/wb`` per agent
     - ingress, pipe
     - ``bkh_wb_t``, a whole write-back with its data slots. One with ``bad`` set holds
       no slots, because ingress never took them or has given them back.
   * - ``srsp_valid/ready/srsp``
     - ingress, tables
     - ``bkh_srsp_t``, one snoop response with its data slots
   * - ``ack_valid/ready/ack``
     - ingress, tables
     - ``bkh_ack_t``, one completion acknowledge
   * - ``rec_read``, ``rec_id``, ``rec_mask``, ``rec``
     - tables, ingress
     - request table read for a woken record (``rec_id`` = ``{agent, txn}``), a pulse, data
       one cycle later. ``rec_mask`` is the waiter's ``wake_mask``, sectors of one
       request of the record, and its lowest sector selects the request returned, because
       requests under one id may differ in op per sector.
   * - ``wake_valid/ready/wake``
     - tables, pipe
     - ``bkh_op_t`` of a woken request (``woken`` set, ``wake_mask``)
   * - ``snpres_valid/ready/snpres``
     - tables, pipe
     - ``bkh_op_t`` of a snoop outcome of a transaction entry
   * - ``match_line``, ``match``
     - pipe, tables
     - line presented in D0 and registered by the tables, ``bkh_match_t`` compared in D1
       and taken by the pipe at its end; ``holder`` is the entry that holds the sector, has
       waiters on it or has handed it
   * - ``free_txns``, ``free_evicts``, ``free_wbs``
     - tables, pipe
     - free entry counts (``BKH_ENTRY_W`` bits), registered, with every command before the
       current cycle counted; ``free_txns`` as in `Wait lists`_
   * - ``free_txn_entry``, ``free_evict_entry``, ``free_wb_entry``
     - tables, pipe
     - the entry that the next command allocating in that table takes, valid while
       its count is not zero
   * - ``entry_waiting``
     - tables, pipe
     - a request waits for a transaction or eviction entry, or has been woken for one
       and is not yet back through the pipe
   * - ``cmd_valid``, ``cmd``
     - pipe, tables
     - ``bkh_dir_cmd_t`` in D3, a pulse, always taken; the tables check ``entry`` before
       they use it for ``use_existing``
   * - ``snoop_valid/ready/snoop`` per agent
     - tables, agent channel
     - ``bk_home_snp_t`` with an id from the agent's pool of ``snoops``. The top offers a
       snoop to its agent only once the data buffer has reserved a slot for each of its
       sectors, so ``snoop_ready`` can stay low for that too.
   * - ``rd_valid/ready/rd``
     - tables, memory
     - ``bkh_mem_rd_t``
   * - ``rdata_valid``, ``rdata``
     - memory, tables
     - ``bkh_mem_rdata_t`` per R beat of a requested sector, a pulse
   * - ``wr_valid/ready/wr``
     - tables, memory
     - ``bkh_mem_wr_t``
   * - ``wdone_valid``, ``wdone``
     - memory, tables
     - ``bkh_mem_wdone_t`` at B, a pulse
   * - ``grant_valid/ready/grant``
     - tables, responses
     - ``bkh_grant_t``, a grant or a write-back acknowledge
   * - ``data_freed``, ``short_freed``
     - responses, tables
     - per agent, a place of the channel's data or one-flit queue given back, a pulse
   * - ``grant_done_valid``, ``grant_done``
     - responses, tables
     - ``bkh_grant_done_t`` when the last data sector of a grant with a nonzero
       ``datamask`` has been read from the data buffer, a pulse
   * - ``slot_free_valid``, ``slot_free``
     - tables, data buffer
     - one slot (``BKH_SLOT_W`` bits) given back once every reader has read it, a pulse.
       The tables free the slots of R data, snoop data and good write-backs, and ingress
       those of messages it drops.
   * - ``mem_alloc_*``, ``in_alloc_*``
     - memory and ingress, data buffer
     - up to four slots for the sectors of a mask, given in the cycle of the request;
       ``in_alloc_release`` gives back a snoop's reservation
   * - ``read_room``
     - data buffer, tables
     - per agent, room for a memory read of four sectors, registered. ``mem_alloc_agent``
       names the agent charged for each sector, from the ``agent`` field of ``bkh_mem_rd_t``.
   * - ``mem_write``, ``half_write_*``
     - memory and ingress, data buffer
     - a whole sector of an R beat, never refused, and one half-sector flit per half
   * - ``rsp_read_*``, ``wr_read_*``, ``read_data``
     - responses and memory, data buffer
     - one sector read a cycle, data the cycle after the handshake
   * - ``snoop_valid``, ``snoop_mask``, ``snoop_open``, ``snoop_sent``
     - top, data buffer
     - reservation of a slot per snooped sector before a snoop is offered to its agent
   * - ``snoop_paid``, ``snoop_payer``, ``snoop_cancel``
     - tables, data buffer
     - the payer of each sector of the snoop in an agent's channel register, and the pulse
       that gives a snoop without room back to its entry
   * - ``snoop_room``
     - data buffer, tables
     - per agent, room for four more sectors charged to it by a snoop, registered
   * - ``settle_*``, ``claim_*``
     - tables, data buffer
     - a matched snoop response with the payers of its sectors and the slots of paid data,
       and up to four slots of write-back data handed to grants in the cycle before
   * - ``in_free_valid``, ``in_free``
     - ingress, data buffer
     - up to four slots of a message that ingress dropped
   * - ``evt``, ``err_valid``, ``err``
     - every unit, registers
     - ``bkh_evt_t`` counts and ``bkh_err_t`` records. The counters take requests by kind
       from ingress, which counts refused requests too, snoops, back-invalidations and
       error grants from the tables, and memory accesses from the memory unit. The pipe's
       counts are not used.
   * - ``window_base``, ``window_en``
     - registers, ingress and pipe
     - window base line bits and enable
   * - ``pt_init``, ``init_done``
     - registers, pipe
     - ``pt_init`` is held for ``init_cycles`` cycles to clear the page table, after
       reset and on command. The pipe picks nothing while it is set or before
       ``init_done``.
