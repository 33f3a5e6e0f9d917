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
     - ``bk_home_db``, ``bk_home_rsp``, ``bk_home_rsp_*``
     - Sector slots with a free list, grants with two data flits per sector, write-back
       acknowledges, per-agent response channels.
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
     - Filter and page RAM read, line match registered by the tables.
   * - D2
     - Tag compare, forwarding of the filter set and the line match from D3 and D4, flip
       record check, decision.
   * - D3
     - Command to the tables, filter and page row written, pseudo-LRU update.

``bk_home_dir`` holds the stage registers and a copy of the D3 state kept one more cycle
as D4 for forwarding. Its parts are listed below. The pick, the flip records and the RAM
wrappers hold state, and the rest is combinational.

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
sector's holder (``wait_on``). An open sector of a line that another agent owns gets an
error grant, and so does every open sector of a no-data upgrade from an agent whose flip
record covers another page. The other open sectors are served.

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
waits for a way (``wait_way``). A request that needs a new transaction entry, or an
eviction entry, when none is free waits for an entry (``wait_entry``). A request on either
list is offered again as a woken request and decided again in full.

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
   * - not held, and the agent is its exclusive holder
     - ``serve``, a new write-back entry holds the sector until B
   * - otherwise
     - ``error_grant``, the data is dropped and WB_OWNER recorded once

The action is ``BKH_DO_WB_ENTRY`` when a sector is served, else ``BKH_DO_WB_TO`` when a
sector goes to an entry, else ``BKH_DO_WB_ERROR``. The agent leaves the filter for every
sector that is served or goes to an entry.

A snoop outcome clears the agent from every snooped sector that it did not keep in S, and
clears the exclusive flag of a kept sector whose only sharer it is. An outcome for a line
that is no longer in the filter changes nothing. An outcome with ``error`` records
SNP_DEVICE.

Page table and flip records
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The page table has a 5-bit entry per page (device flag, owner agent), 32 entries to a
160-bit word, in ``pages / 32`` words. The word is read in D0 with the filter row,
forwarded like the row, and written back in D3 when a flip completes. D0 picks nothing in
the cycle of a page write. While ``pt_init`` is set, one word is cleared per cycle and the
flip records are reset, so ``init_cycles`` must be at least ``pages / 32``. In the small
configuration the page index is the low 8 bits of the page, and pages 256 apart share an
entry.

Each agent has one flip record (busy, direction, page, 16-line mask), updated at the end of
D2.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Event
     - Record and page entry
   * - no-data upgrade with a served sector
     - record to device on the page, line marked; the 16th line writes the page entry
       (device, owner) and frees the record
   * - release of a marked line of a flip to device
     - line unmarked, which is how an abandoned flip is undone; the record is freed with
       its last line
   * - release by the owner of a device page
     - record to host on the page, line marked; the 16th line writes the page entry back
       to host bias and frees the record
   * - any other release
     - acknowledged, RELEASE recorded

A line is owned by another agent when another agent's flip to device has marked it, or when
its page is in device bias for another owner whose flip to host has not marked it. Requests
for such a line get error grants and send no snoop.

Forwarding
~~~~~~~~~~

The operation in D2 read its row, page word and line match before the two commands ahead
of it took effect. ``bk_home_dir_fwd`` takes the newer of the rows that D3 and D4 wrote to
the same set, and the newer of their page words at the same address. It replays the D4 and
then the D3 command on the line match. The sectors that a request serves or refuses become
busy under its transaction entry, with its snooped agents in ``wb_from``. The sectors of an
evicted line become busy under the eviction entry, with its holders in ``wb_from``. Sectors
served by a write-back become busy under the write-back entry. The way of every command
that opens or extends an entry is marked open in its set. A new entry number is taken from
``free_*_entry`` while the command is in D3 and is kept with the command in D4. The
operation three ahead wrote its bank in the cycle of this operation's D0, which the bank
check prevents, so it needs no forwarding.

Timing
~~~~~~

These are estimates at the default configuration and have not been through synthesis.
The longest path inside the pipe is in D2: the row forwarding mux, tag compare, hit way
select, sharer logic, the hold decision and the write of the new way into the row, about
30 logic levels. The flip record compare (nine 16-bit compares) and the page entry select
run beside it. The D0 path from the inputs through the bank check, round-robin pick and
line mux to ``match_line`` is about 12 levels, and it continues into the tables'
line compare, which must end in their register. That path crosses two units and is the
first to check after synthesis.

Unit bench
~~~~~~~~~~

The bench ``tb_home_dir`` runs the pipe against a behavioural model of the tables (entries
with random sector lifetimes, per-sector wait lists, way and entry waiters, snoop outcomes
after random delays) and a reference of the decisions with its own filter, page table,
flip records and forwarding. It compares every field of every command and error, and
fails when a sector is held by two entries or a request is never answered. It runs three
benches: the small configuration on four sets, the small configuration on one set, and
the default configuration with nine agents.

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
command that opened or extended the entry.

A command that needs a new entry takes the one named by ``free_txn_entry``,
``free_evict_entry`` or ``free_wb_entry`` in the cycle of the command. The pipe does not
send a command that needs an entry while the count is zero.

A command can name an entry that has ended since its line match was taken, as the line's
transaction entry (``use_existing``) or in ``wait_on``. An entry that ends is therefore not
reused for three cycles. A command with ``use_existing`` in that time reopens it, and a
``wait_on`` that names it wakes the request at once. A request put on the way or entry wait
list when a way or an entry is already free again is woken at once as well.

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
     - ``bkh_wb_t``, a whole write-back with its data slots
   * - ``srsp_valid/ready/srsp``
     - ingress, tables
     - ``bkh_srsp_t``, one snoop response with its data slots
   * - ``ack_valid/ready/ack``
     - ingress, tables
     - ``bkh_ack_t``, one completion acknowledge
   * - ``rec_read``, ``rec_id``, ``rec``
     - tables, ingress
     - request table read for a woken record, data one cycle later
   * - ``wake_valid/ready/wake``
     - tables, pipe
     - ``bkh_op_t`` of a woken request (``woken`` set, ``wake_mask``)
   * - ``snpres_valid/ready/snpres``
     - tables, pipe
     - ``bkh_op_t`` of a snoop outcome of a transaction entry
   * - ``match_line``, ``match``
     - pipe, tables
     - line presented in D0, ``bkh_match_t`` registered in D1
   * - ``free_txns``, ``free_evicts``, ``free_wbs``
     - tables, pipe
     - free entry counts, registered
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
     - ``bkh_dir_cmd_t`` in D3, a pulse, always taken
   * - ``snoop_valid/ready/snoop`` per agent
     - tables, agent channel
     - ``bk_home_snp_t`` with an id from the agent's pool of ``snoops``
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
   * - ``grant_done_valid``, ``grant_done``
     - responses, tables
     - ``bkh_grant_done_t`` when the data flits of a grant have been read, a pulse
   * - ``slot_free_valid``, ``slot_free``
     - tables, data buffer
     - slots given back once every reader has read them
   * - ``evt``, ``err_valid``, ``err``
     - every unit, registers
     - ``bkh_evt_t`` counts and ``bkh_err_t`` records
   * - ``window_base``, ``window_en``
     - registers, ingress and pipe
     - window base line bits and enable
   * - ``pt_init``, ``init_done``
     - registers, pipe
     - ``pt_init`` is held for ``init_cycles`` cycles to clear the page table, after
       reset and on command. The pipe picks nothing while it is set or before
       ``init_done``.
