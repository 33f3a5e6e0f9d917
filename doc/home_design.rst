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

The filter is four single-port banks by ``set[1:0]``. D0 does not pick an operation whose
bank is written in D3 of the same cycle. A younger operation on the same set takes the row
and the line match from the older operations in D2 and D3, so it never acts on state that
changed after it read it. The tables change a sector from free to busy only on a command
of the pipe, so the forwarding covers every such change. A sector can go from busy to free
between D1 and D3, because its transaction ended. A command that puts a request on the wait
list of a sector that is no longer held wakes the request at once.

Decisions
---------

A request is checked sector by sector. A sector held by an entry, or handed to a woken
waiter other than this record, puts the request on that sector's wait list. A sector of a
page owned by another agent (page entry in device bias, or a flip record of another agent
that covers the line) gets an error grant. The other sectors are served now. Served sectors
snoop the holders that the filter lists and that are not the requester: read-shared snoops
an exclusive holder with snoop-shared, read-own and upgrade snoop-invalidate every other
holder. A served sector reads memory unless an exclusive holder may supply dirty data, in
which case the read starts only when that holder answers without data. The requester is
written into the filter in D3, as a sharer or as the exclusive holder, and snoop outcomes
later remove the snooped agents that answered I.

A line missing from the filter takes an invalid way, or else the pseudo-LRU way whose line
has no open entry. That line's holders move with it into an eviction entry, which
snoop-invalidates them and writes their dirty data to memory. A request that finds every way
of the set in an entry waits for a way, and one that finds no free transaction entry waits
for an entry. Both wait in arrival order and are woken before any new request takes the
way or the entry.

Line match and command
----------------------

The line match reports, per sector of ``match_line``, whether an entry holds it
(``busy``) and which (``holder``). A sector whose transaction has ended and that has
been handed to its oldest waiter is not busy. It is marked ``handed`` with the waiter's
record, and ``holder`` still names the entry whose wait list it heads. ``wb_from`` lists
the agents whose write-back of the sector the holder will take, which are the agents it
has a snoop outstanding to and those that answered it with ``wbpend``. An eviction entry
holds every sector of its line and takes a write-back from every holder it was given.
``way_open`` marks the ways of the looked-up set whose line has an open transaction or
write-back entry, found from the set and the ``way`` that each command names.

A command that needs a new entry takes the one named by ``free_txn_entry``,
``free_evict_entry`` or ``free_wb_entry`` in the cycle of the command. The pipe does not
send a command that needs an entry while the count is zero, and it keeps the entry
numbers of its last two commands to forward them to younger operations.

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
     - request table read for a woken record, data one cycle later. ``rec_mask`` is the
       waiter's ``wake_mask`` and selects which request of the record is returned,
       because requests under one id may differ in op per sector.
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
   * - ``grant_done_valid``, ``grant_done``
     - responses, tables
     - ``bkh_grant_done_t`` when the last data sector of a grant with a nonzero
       ``datamask`` has been read from the data buffer, a pulse
   * - ``slot_free_valid``, ``slot_free``
     - tables, data buffer
     - one slot a cycle, given back once every reader has read it. The tables free the
       slots of R data, snoop data and good write-backs, and ingress those of messages it
       drops.
   * - ``evt``, ``err_valid``, ``err``
     - every unit, registers
     - ``bkh_evt_t`` counts and ``bkh_err_t`` records. Snoops are counted at the agent
       ports by the top and error grants by the response unit, so the tables leave
       those two fields zero.
   * - ``window_base``, ``window_en``
     - registers, ingress and pipe
     - window base line bits and enable
   * - ``pt_init``, ``init_done``
     - registers, pipe
     - ``pt_init`` is held for ``init_cycles`` cycles to clear the page table, after
       reset and on command. The pipe picks nothing while it is set or before
       ``init_done``.
