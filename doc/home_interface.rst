bk_home interface specification
===============================

bk_home is the home agent of the device-memory window. It orders every sector of the
window, keeps an inclusive snoop filter of the agents that may hold each sector, snoops
only the agents that the filter lists, and reads and writes device memory through an
AXI4 manager. Up to 16 coherent agents connect to it, each through the home side of the
cache's host port. In the default configuration the eight bk_cache instances use ports 0
to 7 and a host bridge uses port 8. A router outside bk_home sends window addresses to it
and every other address to the host.

The block has one clock (``clk``, 533 MHz) and one reset. This document describes what is
seen at its ports and registers, and the block is verified from it. Where the
implementation and this document disagree, this document decides which of them is fixed.
The message formats, snoop outcomes and agent rules are those of the Balikesir-ACC
interface specification, section Host port, which this document calls the cache
specification. bk_home plays the host's part there for every window address.

Window and addresses
--------------------

Byte addresses are 48 bits wide and messages carry 40-bit line addresses (address bits
47:8). Lines are 256 bytes of four 64-byte sectors, and pages are 4 KiB of 16 lines, as in
the cache. The window is 256 MiB aligned to 256 MiB. A line is inside the window when
WINDOW_LO.enable is set and line bits [39:20] equal the window base (address bits 47:28).

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Line bits
     - Use
   * - window line
     - [19:0]
     - line inside the window, 1,048,576 lines
   * - filter set
     - [11:0]
     - 4096 filter sets, the low log2(``sf_sets``) bits in smaller configurations
   * - filter tag
     - [19:12]
     - the remaining window line bits
   * - page
     - [19:4]
     - 65536 pages, the low log2(``pages``) bits select a page-table entry
   * - line in page
     - [3:0]
     - also the flip transaction id, 128 + ``line``\ [3:0]

With fewer page-table entries than pages, pages of the window alias in the page table, as
the bias table of the cache does.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Parameter
     - Default
     - Meaning
   * - ``CFG``
     - ``BKH_CFG_DEFAULT``
     - configuration struct ``bk_home_cfg_t`` (below)
   * - ``req_flit_t``, ``rsp_flit_t``, ``snp_t``, ``srsp_flit_t``
     - ``bk_home_req_flit_t`` and so on
     - the four coherence message types
   * - ``axi_ax_t``, ``axi_w_t``, ``axi_r_t``, ``axi_b_t``
     - ``bk_home_axi_ax_t`` and so on
     - the AXI4 payload types

The type parameters must have the fields, names and widths of their defaults in
``bk_home_pkg``. Those have exactly the layout of the cache's ``bk_hreq_flit_t``,
``bk_hrsp_flit_t``, ``bk_snp_t``, ``bk_srsp_flit_t`` and ``bk_axi_*`` types, so a bk_cache
host port connects to an agent port without adapters.

.. list-table:: ``bk_home_cfg_t`` fields
   :header-rows: 1
   :widths: 16 11 10 63

   * - Field
     - Default
     - Small
     - Meaning
   * - ``agents``
     - 9
     - 3
     - agent ports, 2 to 16
   * - ``sf_sets``
     - 4096
     - 16
     - filter sets, a power of two up to 4096
   * - ``sf_ways``
     - 8
     - 2
     - filter ways per set, a power of two up to 8
   * - ``txns``
     - 192
     - 8
     - transaction entries, at most 255
   * - ``evicts``
     - 32
     - 4
     - eviction entries, at most 63
   * - ``wbs``
     - 32
     - 4
     - write-back entries, at most 63 (``txns`` + ``evicts`` + ``wbs`` at most 512)
   * - ``axi_reads``
     - 128
     - 8
     - AXI reads in flight, read ids 0 to ``axi_reads`` - 1, at most 128
   * - ``axi_writes``
     - 64
     - 4
     - AXI writes in flight, write ids 0 to ``axi_writes`` - 1, at most 128
   * - ``db_slots``
     - 192
     - 24
     - data buffer sectors
   * - ``snoops``
     - 8
     - 8
     - snoops outstanding per agent, snoop ids 0 to ``snoops`` - 1, at most 8
   * - ``pages``
     - 65536
     - 256
     - page-table entries, a power of two
   * - ``init_cycles``
     - 2048
     - 16
     - length of the initialization after reset and of a page-table clear

``BKH_CFG_SMALL`` is meant for quick tests of capacity and ordering: with two ways in 16
sets the filter is full after 32 lines and nearly every new line evicts one. The
sizes in the rest of this document are those of the default configuration.

Ports
-----

Port *a* is bit or element *a* of each ``agt_*`` signal, and the struct fields are listed
in the cache specification.

.. list-table::
   :header-rows: 1
   :widths: 24 7 25 44

   * - Signal
     - Dir
     - Type
     - Description
   * - ``clk``
     - in
     - logic
     - clock, 533 MHz nominal
   * - ``rst_n``
     - in
     - logic
     - asynchronous reset, active low
   * - ``agt_req_valid``, ``agt_req``, ``agt_req_ready``
     - in, in, out
     - ``req_flit_t`` [``agents``]
     - request channel of each agent (read-shared, read-own, upgrade, write-back,
       release)
   * - ``agt_rsp_valid``, ``agt_rsp``, ``agt_rsp_ready``
     - out, out, in
     - ``rsp_flit_t`` [``agents``]
     - response channel (grants and write-back acknowledges)
   * - ``agt_snp_valid``, ``agt_snp``, ``agt_snp_ready``
     - out, out, in
     - ``snp_t`` [``agents``]
     - snoop channel
   * - ``agt_srsp_valid``, ``agt_srsp``, ``agt_srsp_ready``
     - in, in, out
     - ``srsp_flit_t`` [``agents``]
     - snoop-response channel (snoop responses and completion acknowledges)
   * - ``axi_ar_valid``, ``axi_ar``, ``axi_ar_ready``
     - out, out, in
     - ``axi_ax_t``
     - AXI4 read address
   * - ``axi_r_valid``, ``axi_r``, ``axi_r_ready``
     - in, in, out
     - ``axi_r_t``
     - AXI4 read data
   * - ``axi_aw_valid``, ``axi_aw``, ``axi_aw_ready``
     - out, out, in
     - ``axi_ax_t``
     - AXI4 write address
   * - ``axi_w_valid``, ``axi_w``, ``axi_w_ready``
     - out, out, in
     - ``axi_w_t``
     - AXI4 write data
   * - ``axi_b_valid``, ``axi_b``, ``axi_b_ready``
     - in, in, out
     - ``axi_b_t``
     - AXI4 write response
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - logic
     - APB4 control
   * - ``apb_paddr``
     - in
     - logic [11:0]
     - register byte address
   * - ``apb_pwdata``
     - in
     - logic [31:0]
     - write data
   * - ``apb_pstrb``, ``apb_pprot``
     - in
     - logic [3:0], [2:0]
     - ignored, every write writes the whole register
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - logic [31:0], logic, logic
     - read data, transfer done, error
   * - ``irq``
     - out
     - logic
     - level interrupt

Every channel except APB follows the handshake rules of the cache specification (section
Ports, Handshake rules): valid does not wait for ready, valid and payload hold until the
handshake, and the flits of one message are never interleaved with another message on the
same channel. Messages from bk_home carry the port number in ``agent`` and zero in every
field that they do not use.

Flow control
~~~~~~~~~~~~

bk_home takes every message off the agent channels without waiting for any other message
of any agent, so it keeps the host's flow-control obligation of the cache specification.

* ``agt_req_ready`` is low only during reset, initialization and a page-table clear, while
  the data buffer has no room for the data flits of a write-back, and for the short waits
  below. That room is freed by AXI writes and by grants reading forwarded data, never by
  a message of an agent. Requests without data are always taken, because every
  transaction id an agent can have open has its own record.
* ``agt_srsp_ready`` is low only during reset, initialization and a page-table clear, and
  for the short waits below. Room for the data of every sector a snoop names is reserved
  before the snoop is sent.
* Outside these cases either ready can be low for at most 4 · ``AGENTS`` cycles at a time
  (36 in the default configuration), while a flit waits for the data-buffer slot
  allocation, for a data-buffer write port or for room toward the directory and the
  tables, which the agents share in turn. These waits depend on no message of any agent.
  The first flit of a write-back or of a snoop response with data is taken into a register,
  and the wait for its slots shows under the second flit, which waits one cycle more than
  the bound while the slots are taken (4 · ``AGENTS`` + 1 cycles in all).
* ``axi_r_ready`` and ``axi_b_ready`` are low only during reset and initialization and,
  for a few cycles, while earlier errors are being recorded. Room for every requested R
  beat is reserved before its AR.

An agent may hold ``agt_rsp_ready`` or ``agt_snp_ready`` low for any time. This delays that
agent's grants and snoops and every transaction that waits for them. It never stops
bk_home from taking messages of other agents. The data that its grants will carry and the
room reserved for the snoops that it has not yet taken come out of the agent's share of the
data buffer only, so its later requests may wait for their memory reads and snoops, and
snoops of it may wait to be sent, until its grants leave. A request or write-back that waits
for no transaction of a held agent keeps the completion bound (see `Completion bound`_),
counted with the held agents left out.

Messages
--------

bk_home takes the request and snoop-response messages of the cache specification and sends
its response and snoop messages. Every message from an agent is checked as described in
`Errors and unexpected messages`_ before it has any effect.

.. list-table::
   :header-rows: 1
   :widths: 22 13 65

   * - Message
     - Channel
     - Effect at bk_home
   * - read-shared
     - request
     - Each sector of ``mask`` is served by its own transaction and granted with data,
       in E when the filter lists no other agent for it and in S otherwise.
   * - read-own
     - request
     - Each sector is granted E with data after every other holder has been
       snoop-invalidated.
   * - upgrade
     - request
     - Each sector is granted E after every other holder has been snoop-invalidated, with
       data exactly when the filter does not list the requester for the sector.
   * - upgrade, no data
     - request
     - The line is taken out of the filter and granted E on all four sectors without data,
       once memory holds its newest data (see `Bias flips`_).
   * - write-back
     - request
     - The data is written to memory and the write-back acknowledged after the B (see
       `Write-backs`_).
   * - release
     - request
     - The agent's device-bias ownership of the line ends, and the release is acknowledged
       with a write-back acknowledge of its ``txn``.
   * - snoop response
     - snoop response
     - Completes one snoop (see `Snoops`_).
   * - completion acknowledge
     - snoop response
     - Ends the transactions of the granted sectors in its ``mask``.
   * - grant
     - response
     - ``granted``, ``excl`` and ``datamask`` as the cache specification describes. One
       request can be answered by several grants with disjoint ``granted`` masks.
   * - write-back acknowledge
     - response
     - answers a write-back or a release, ``txn`` of that message
   * - snoop-invalidate, snoop-shared
     - snoop
     - one flit, ``mask`` the snooped sectors of one line, ``id`` 0 to 7

Transaction ids
~~~~~~~~~~~~~~~

A request is named by its agent, ``txn`` and sector. bk_home keeps a record for every
agent and ``txn`` 0 to 143, holding the line and the open sectors. A sector of a record is
open from the request until its acknowledge has arrived, error grants included.

An agent reuses a ``txn`` once it has sent the acknowledges of its sectors, and those
travel on the snoop-response channel, so a new request can arrive before them. A request
whose ``txn`` has sectors that are granted and wait only for their acknowledge is therefore
held, in arrival order with the agent's later requests, until those acknowledges have
arrived. Acknowledges are always taken, so the hold is short. An acknowledge always
matches the one granted and unacknowledged sector of its agent, ``txn`` and sector.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Message
     - ``txn``
     - Rule
   * - read-shared, read-own, upgrade
     - 0 to 127
     - A request may use the ``txn`` of an open record of the same line for sectors that
       are not open under it. It is held when the open sectors it meets all wait for
       their acknowledge.
   * - upgrade, no data
     - 128 + ``line``\ [3:0]
     - held while the record waits for acknowledges
   * - release
     - 128 + ``line``\ [3:0]
     - The release is answered at once and opens nothing.
   * - write-back
     - 0 to 127
     - Not checked. Write-back ids are the agent's own, separate from the record ids,
       and come back in the write-back acknowledge.

Serving a request
-----------------

The directory decides one operation per cycle. A request is taken sector by sector. A
sector that another transaction, an eviction or a write-back holds makes the request wait
for that sector (see `Ordering`_), a sector of a line owned in device bias by an agent is
answered with an error grant (see `Bias flips`_), and every other sector is served at
once. The sectors served in one decision share a transaction entry and their snoops, and
any sector may be granted as soon as its own data and snoop answers are in.

A served sector is held from the decision until the requester's completion acknowledge
for it and the B of every memory write of it have arrived. The requester is listed in the
filter from the decision, as the exclusive holder for read-own and upgrade and for a
read-shared granted E, and as a sharer otherwise.

.. list-table:: Snoops and data source of a served sector
   :header-rows: 1
   :widths: 24 28 48

   * - Request
     - Filter at the decision
     - Snoops and data
   * - read-shared
     - no other agent listed
     - no snoop, memory read at once, granted E
   * - read-shared
     - sharers only
     - no snoop, memory read at once, granted S
   * - read-shared
     - another agent exclusive
     - snoop-shared to it, granted S. Data from its response when it returns data, else
       from memory read after the response.
   * - read-own, upgrade of a lost sector
     - sharers only, or none
     - snoop-invalidate to every other listed agent and memory read at once, granted E
       when both are in
   * - read-own, upgrade of a lost sector
     - another agent exclusive
     - snoop-invalidate to it. Data from its response when it returns data, else from
       memory read after the response.
   * - upgrade, requester listed
     - requester a sharer
     - snoop-invalidate to every other listed agent, granted E without data

A snoop response with data for the sector supplies the grant's data and is also written
to memory, because the protocol has no dirty shared state and the agent that keeps S, or
the new E holder, may drop a clean copy without a message. A response with ``wbpend``
makes the transaction wait for that agent's write-back of the sector, whose data is then
used in the same way (see `Write-backs`_). A memory read is started only when no listed
agent may hold dirty data, so a grant is never served from stale memory.

Snoops
~~~~~~

Snoops go only to agents that the filter lists for a sector, never to the requester, and
never for a line owned in device bias. The filter may list an agent that has dropped a
clean sector without a message, so a response of I is normal and clears the agent.

* A transaction sends each agent one snoop covering every sector of its decision that
  needs that agent snooped, so several sectors of one line go in one snoop.
* An agent has at most one snoop outstanding per sector, from the snoop until its
  response.
* An agent has at most ``snoops`` (8) snoops outstanding, with ids 0 to 7 from its own
  pool. An id is free again when its response has arrived. Every outstanding snoop to
  one agent has a different id.
* A response with ``kept_s`` keeps the agent as a sharer. Every other snooped sector
  loses the agent in the filter, except one answered with ``wbpend``, on which the agent
  stays the owner until its write-back arrives.
* A snoop that an agent leaves unanswered keeps its transaction open. bk_home does not
  time out.

Write-backs
-----------

A write-back is taken whatever else bk_home waits for. Each of its sectors goes one of
these ways:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - State of the sector when the write-back is decided
     - Effect
   * - held by nothing, the filter lists the agent as exclusive holder
     - A write-back entry takes the sector, the agent leaves the filter, and the data is
       written to memory. The sector is held until the B.
   * - held by a transaction or eviction that has snooped the agent for the sector, or
       will, and has no answer yet
     - The data goes to that entry. Its snoop response will report ``wbpend``.
   * - held by a transaction that has had ``wbpend`` from the agent for the sector
     - The data goes to that entry, which waits for it.
   * - held by the agent's own transaction after its grant (the agent evicted the line
       before or after sending the acknowledge), or by another agent's error grant while
       the filter lists the agent as exclusive holder
     - The data goes to that transaction and is written to memory. The transaction ends
       when both its acknowledge and the B are in.
   * - anything else
     - error 5, the whole write-back is dropped and acknowledged

Data that goes to a transaction serves its grant when the grant still needs data and is
always written to memory. The write-back acknowledge is sent once the B of every sector of
the write-back has arrived, whichever way each sector went, so memory always holds the
data before the agent's tracker entry is freed. Because a sector is held until the B of
its write, no read of the sector can overtake the write at the AXI subordinate.

Snoop filter and evictions
--------------------------

The filter is inclusive: every agent that may hold a sector of the window is listed on it.
Each line entry holds a tag and, per sector, the listed agents and an exclusive flag. A
line that is not in the filter is held by nobody outside an eviction.

A request for a line missing from the filter takes an invalid way of the set, or else the
pseudo-LRU way whose line has no open transaction, eviction or write-back. Its memory read
starts without waiting for the old line. When the old line lists holders, it moves with
them into an eviction entry, which back-invalidates it: it snoop-invalidates every listed
holder for the sectors that list it, writes the data of the responses (and of write-backs
announced by ``wbpend``) to memory. Each of its sectors is held until that sector's
responses and memory write are done. A request for the old line waits on the eviction's
sectors and is then decided as a miss. An old line that lists no holder is dropped.

A request waits for a way when every way of its set holds a line with an open entry, and
for an entry when no transaction entry, or no eviction entry that it needs, is free (see
`Ordering`_).

Bias flips
----------

A page is in host bias or in device bias on one agent. The page table keeps one entry per
page (device flag and owner) and is cleared to host bias after reset and by PT_CMD. Each
agent also has a flip record (page, a mask of its 16 lines and a direction), which covers
a flip of that agent in progress.

* A no-data upgrade of a line in a page in host bias is served sector by sector like any
  request. When its first sector is served, the line is set in the agent's flip record.
  Each served sector is taken out of the filter, its other listed holders are
  snoop-invalidated, and its newest data (snoop data and write-backs announced by
  ``wbpend``) is written to memory. The sector is granted E without data once no write of
  it is outstanding, write-backs taken before it included, and its acknowledge ends the
  transaction. The line needs no way of the filter.
* Once all 16 lines of the page are set in the record, the page entry records the agent
  as owner in device bias and the record is free again.
* A request of another agent for an owned line is answered with an error grant, without a
  snoop or a memory access. So is a request of the owner itself, which the cache never
  sends. The request takes its turn on each sector like any other, and its error grant is
  a transaction of its own, which holds the sector in a transaction entry from the
  decision to its acknowledge. An agent that dropped a sector silently is still listed in
  the filter, so the no-data upgrade that follows may snoop it, and that snoop must not
  reach it before the acknowledge of its error grant. A request decided before the line
  enters the flip record is served normally, and the no-data upgrade then snoops it.
* A release of an owned line is acknowledged at once and returns the line to host bias:
  the record marks it released, and after the 16th release the page entry returns to
  host bias and the record is free. After an error grant stopped a flip to device bias,
  the agent releases the lines it was granted, which clears them from the record.
* A no-data upgrade of a line owned in device bias, or of a page other than the one its
  agent's record covers while that record is in use, gets an error grant.
* A sharer whose upgrade is answered with an error grant drops its S copy, as the cache
  specification requires, and bk_home no longer lists it for those sectors, so the
  no-data upgrade that follows does not snoop it.

Software must not start flips of one page on two agents. If it does, each line goes to the
agent whose no-data upgrade was decided first, and the other agent gets an error grant for
it, releases its lines and leaves the page in host bias.

Host obligations kept
---------------------

bk_home keeps every host obligation of the cache specification for window addresses.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Obligation
     - How bk_home keeps it
   * - one transaction per sector, complete with every snoop response and the
       acknowledge before the next
     - A sector is held from its decision to its acknowledge and the B of its memory
       writes, and waiters are served only after that.
   * - no snoop for a granted sector before its acknowledge
     - The sector is held until the acknowledge, and an eviction takes only a line with no
       open entry. An error grant for an owned line holds its sector until its
       acknowledge like any transaction.
   * - snoop responses, acknowledges and write-backs taken whatever else it waits for
     - `Flow control`_
   * - an upgrade grant carries data for every sector the agent lost
     - Data is sent when the filter does not list the requester at the decision. A
       snoop-invalidate clears the agent before any later transaction of the sector is
       decided.
   * - before a no-data upgrade grant, other holders snooped, newest data in memory,
       write complete
     - `Bias flips`_
   * - write-back acknowledge only after the data is in memory
     - The acknowledge waits for the B of every sector.
   * - after a no-data upgrade grant, error grants to others and no snoops until the
       release, every release acknowledged
     - The flip record and page table, and the line leaves the filter.
   * - a read-shared or read-own grant carries data for every granted sector
     - every such grant with status OK has ``datamask`` = ``granted``
   * - after ``wbpend``, the agent stays owner and nothing is granted from memory until the
       write-back arrives
     - The transaction waits for the write-back and takes its data.
   * - requests of one agent for different sectors may be served in any order
     - Sectors are served independently.
   * - at most 8 snoops outstanding to one agent, each with its own id
     - the per-agent id pool, ids 0 to 7

Device memory
-------------

Device memory is reached through an AXI4 manager with 512-bit data and 48-bit addresses,
used as the cache uses its own (cache specification, section Device memory): INCR bursts
of 64-byte beats (``size`` = 6) inside one line, one beat per sector from the lowest to the
highest sector needed, with no lock, cache, protection, QoS or user signals. The address is
the line's full byte address with the lowest sector needed.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Channel
     - Use
   * - AR
     - ``id`` from a pool of ``axi_reads`` ids, freed by the burst's last R beat. One burst
       per decision for the sectors that read memory at once, and one per sector read
       after a snoop answered without data. Beats of sectors not requested inside the
       span are dropped.
   * - R
     - Bursts of different ids may be interleaved and returned in any order.
   * - AW
     - ``id`` from a pool of ``axi_writes`` ids, freed by the B. One burst per write-back,
       per snoop response with data and per write-back handed to an entry.
   * - W
     - ``strb`` all ones for written sectors and zero for the sectors between them,
       ``last`` on the final beat. W beats follow AW order and may precede their AW.
   * - B
     - completes the write of every sector of the burst

bk_home never has a read and a write of one sector outstanding together, because the
sector stays held until the B. The read of a sector ends with that sector's R beat, so the
write of a sector can start while later beats of the same burst are still to come. A write
of a sector starts only after the B of the previous write of that sector. Two writes of
one sector within one transaction happen when dirty snoop data is written and the
requester writes the sector back before that write's B, and AXI would not keep their
order across ids. A burst can still span a sector
that is being written, and that beat is dropped. The subordinate therefore needs
no ordering between reads and writes, and may return a read before an earlier write to
another sector of the line.

Errors and unexpected messages
------------------------------

A message that breaks the protocol is consumed whole (every flit of it up to the flit with
``last``), recorded once and answered so that the agent never waits for ever on it. A
request that expects a grant gets an error grant of its ``mask`` (status ERR, ``granted`` =
``mask``, ``excl`` and ``datamask`` 0000, one flit), which the agent acknowledges like any
grant. A write-back or release gets its write-back acknowledge. A snoop response or an
acknowledge expects no answer. bk_home itself never waits for a message that an error
made the agent leave out.

Recording an error sets the bit of its code in ERR_STATUS, counts it in ERR_COUNT, sets
IRQ_STATUS.error and, when it is the first error while ERR_STATUS.codes is zero, captures
its code, agent and address (see `Registers`_). The agent recorded is the port number of
the message, which is not necessarily its ``agent`` field. For a memory error it is the
agent whose request or write-back the memory access served (0 for an eviction). A message
that breaks several rules is recorded once, with the first of these codes that applies:
FLIT for a reserved ``op`` or a zero ``mask`` of a read-shared, read-own or upgrade, then
REQ_ID, AGENT, WINDOW, FLIT, SNP_MATCH, ACK_MATCH, WB_OWNER, RELEASE and SNP_DEVICE. The
effect and answer are those of the recorded code, except that a snoop response with ``error``
set is taken as I without data for every sector of its snoop whichever code is recorded.

.. list-table::
   :header-rows: 1
   :widths: 6 14 38 12 30

   * - Code
     - Name
     - Cause
     - Address
     - Effect and answer
   * - 1
     - AGENT
     - a message whose ``agent`` field differs from the number of the port it arrived on
     - line, 0 for a snoop response or acknowledge
     - A request gets an error grant and a write-back or release an acknowledge, with no
       other effect. A snoop response or an acknowledge is taken as the port's own and has
       its normal effect.
   * - 2
     - WINDOW
     - a request, write-back or release for a line outside the window, or any of them while
       WINDOW_LO.enable is 0
     - line
     - A request gets an error grant, a write-back or release an acknowledge. The data is
       dropped and neither the filter nor memory is touched.
   * - 3
     - SNP_MATCH
     - a snoop response whose ``id`` names no snoop outstanding to that agent, or whose
       ``mask`` differs from its snoop's
     - 0
     - A response whose ``id`` names no snoop is dropped. A response with another
       ``mask`` answers its snoop, and its ``kept_s``, ``datamask`` and ``wbpend`` are
       applied to the snoop's own sectors, so dirty data that it carries is kept.
   * - 4
     - ACK_MATCH
     - an acknowledge with a sector of its ``mask`` that is not granted and unacknowledged
       under its ``txn`` on that agent
     - line of the ``txn``, or 0
     - The matching sectors are acknowledged, the others are dropped. One error for the
       message.
   * - 5
     - WB_OWNER
     - a write-back with a sector in ``mask`` for which the agent is neither listed as
       exclusive holder in the filter nor awaited by an entry (see `Write-backs`_)
     - line
     - The whole write-back is acknowledged and its data dropped. The filter and memory are
       not changed.
   * - 6
     - FLIT
     - a flit whose ``sector``, ``half`` or ``last`` is not what the message requires, whose
       header differs from the first flit of its message, or a request with a reserved
       ``op`` (5 to 7), a zero ``mask``, ``nodata`` set on another op than upgrade, or a
       no-data upgrade or release whose ``mask`` is not 1111, or a snoop response with
       ``kept_s``, ``datamask`` or ``wbpend`` outside its ``mask``, ``kept_s`` after a
       snoop-invalidate, or ``datamask`` and ``wbpend`` on one sector
     - line, 0 for a snoop response or acknowledge
     - Flits are dropped up to and including the next flit with ``last``. A read-shared,
       read-own or upgrade with a nonzero ``mask`` gets an error grant, a write-back or
       release an acknowledge, and other requests no answer. A snoop response is taken as
       reporting I without data for every sector of the snoop.
   * - 7
     - AXI_READ
     - R beat of a requested sector with response SLVERR or DECERR
     - line
     - The sector is answered with an error grant. The filter keeps the requester, which a
       later snoop clears.
   * - 8
     - AXI_WRITE
     - B with response SLVERR or DECERR
     - line
     - The data of that write is lost. The transaction, eviction or write-back goes on as
       if the write had completed, and the write-back acknowledge is still sent.
   * - 9
     - AXI_ID
     - R or B whose ``id`` has no outstanding transaction
     - 0
     - dropped
   * - 10
     - REQ_ID
     - a read-shared, read-own, upgrade, no-data upgrade or release whose ``txn`` is above
       143 or does not fit the op, or that meets an open sector of its ``txn`` not yet
       granted, or an open record of another line with a sector not yet granted (see
       `Transaction ids`_)
     - line
     - Dropped without an answer, because a grant with that ``txn`` would be taken for the
       open request's. The open request goes on.
   * - 11
     - SNP_DEVICE
     - a snoop response with ``error`` set (the agent holds the line under device bias)
     - line
     - Taken as I without data for every sector of the snoop.
   * - 12
     - RELEASE
     - a release of a line that the agent does not own in device bias
     - line
     - acknowledged, no other effect

"line" means the byte address of the line (address bits 7:0 zero). Error grants that are
the normal answer to a request for a line in device bias on another agent (see `Bias
flips`_) are not errors and are counted only in the error-grant counter.

Ordering
--------

bk_home orders every sector of the window. Requests and protocol events can meet on one
sector, line or resource, with the following outcome, or the freedom that bk_home has.

Requests that cannot be served wait in one of three kinds of list, each served in arrival
order (the order in which the directory decided them, round-robin between agents for
messages that arrive together).

* Sector wait lists. A request for a held sector joins that sector's list. When the
  sector's transaction, eviction or write-back ends, the oldest waiter is handed the sector
  and decided again before any other request can take it. Sectors end one by one, so a
  line kept busy on other sectors does not hold up a waiter. Because an agent sends at
  most one request for a sector at a time, at most ``agents`` requests wait on one
  sector.
* Entry waiters. A request that needs a transaction entry while none is free, or an
  eviction entry while none is free, waits. A freed entry goes to the oldest waiter before
  any new request. While a request waits for an entry, every new request waits behind it,
  also one whose line already has an entry, so open entries drain.
* Way waiters. A request whose set has no way it may take waits for a way of that set.
  A freed way goes to the oldest waiter of the set, and while a request waits, every new
  request for a line of that set waits behind it.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Meeting
     - Outcome
   * - requests of different agents for one sector
     - served one at a time in arrival order. At any time a sector is held by one writer
       or by readers only.
   * - requests of one agent for different sectors, and the sectors of one request
     - any order. A request can be answered by several grants, each as soon as its
       sectors are ready.
   * - a write-back and another agent's request for the sector
     - The request is served after the write-back's B, so it sees the written data.
   * - a write-back and a snoop of the same agent for the sector
     - The snoop response reports ``wbpend`` and the write-back's data serves the
       transaction, whichever of the two arrives first.
   * - a request for a line whose back-invalidation runs
     - waits until the eviction ends, then is decided as a miss
   * - a no-data upgrade and write-backs of the line
     - The grant follows the B of every write-back taken before the no-data upgrade was
       decided and of every one announced by ``wbpend``.
   * - a release and another agent's request for the line
     - A request decided after the release is served normally, one decided before it gets
       an error grant.
   * - a grant and a snoop for different sectors to one agent
     - any order, the channels are independent
   * - grants and write-back acknowledges to one agent
     - any order on the response channel, never interleaved within a message
   * - a snoop response or acknowledge and anything bk_home waits for
     - always taken (see `Flow control`_)
   * - reads and writes of device memory
     - ordered by bk_home per sector, nothing required of the subordinate
   * - a window change and traffic
     - not allowed, software changes the window only while idle (see `Registers`_)
   * - a page-table clear and traffic
     - Messages wait, with ``agt_req_ready`` and ``agt_srsp_ready`` low once the queues
       toward the directory are full, and are decided after the clear. Software clears
       only while no page is in device bias and no flip is in progress (see `Registers`_).

Completion bound
~~~~~~~~~~~~~~~~

Every accepted request completes, with the grant of its last sector sent, within
*T*\ :sub:`c` cycles of its acceptance, counted from the cycle from which
``agt_rsp_ready`` and ``agt_snp_ready`` of every agent and the AXI ready inputs stay high.
The agents must also keep the latencies below.

*T*\ :sub:`c` = *K* · *U* + 1,000, with

*U* = 64 + *S* · (*L*\ :sub:`s` + 16 *W*) + 2 · *M* · *L*\ :sub:`m` + *L*\ :sub:`a` + *W*

*K* = ⌈4\ *Q* / *N*\ ⌉ + ⌈*Q* / *E*\ ⌉ + ⌈4\ *Q* / *V*\ ⌉ + *A* + 2

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Symbol
     - Default
     - Meaning
   * - *L*\ :sub:`s`
     - 64
     - Snoop latency. The longest time from a snoop's valid to the last flit of its
       response, and after ``wbpend`` to the last flit of the announced write-back, not
       counting the cycles in which bk_home holds ``agt_srsp_ready`` or ``agt_req_ready``
       low (see `Flow control`_).
   * - *L*\ :sub:`m`
     - 160
     - Memory latency. The longest time from an AR to the last beat of its burst, and
       from the last W beat of a write to its B.
   * - *L*\ :sub:`a`
     - 32
     - Acknowledge latency. The longest time from the last flit of a grant to the
       acknowledge of its sectors, not counting the cycles in which bk_home holds
       ``agt_srsp_ready`` low.
   * - *W*
     - 36
     - 4 · ``agents``, the longest wait of one flit for a ready that bk_home holds low
       (see `Flow control`_)
   * - *A*
     - 9
     - ``agents``
   * - *O*
     - 144
     - Requests that one agent keeps open at most (144 by the transaction ids)
   * - *Q*
     - 1,296
     - *A* · *O*, requests open in the system
   * - *N*, *E*, *V*
     - 192, 32, 8
     - ``txns``, ``evicts``, ``sf_ways``
   * - *S*
     - 112
     - ⌈4 (``txns`` + ``evicts``) / ``snoops``\ ⌉, rounds of the snoop id pool that one
       snoop can wait behind
   * - *M*
     - 16
     - the larger of ⌈4 ``txns`` / ``axi_reads``\ ⌉ and ⌈4 (``txns`` + ``evicts`` +
       ``wbs``) / ``axi_writes``\ ⌉, rounds of the AXI id pools that one access can wait
       behind

*U* bounds one sector transaction from its decision to its end. It is the pipe and
response time (64), one snoop with the worst wait for an id, one write-back's wait for
data-buffer room, one memory access with the worst wait for an id, and the acknowledge.
Each snoop round also counts the waits of up to 16 flits (a response with data and its
announced write-back), and the acknowledge the wait of its one flit.
*K* counts the transactions that one request can wait behind: ⌈4\ *Q* / *N*\ ⌉ while it
waits for a transaction entry (every *U*, each open entry ends at least one older sector
transaction), ⌈*Q* / *E*\ ⌉ for an eviction entry, ⌈4\ *Q* / *V*\ ⌉ for a way, *A* + 1 on
its sector's wait list, and its own.

.. list-table::
   :header-rows: 1
   :widths: 28 12 14 14 32

   * - Configuration
     - *O*
     - *U*
     - *K*
     - *T*\ :sub:`c`
   * - ``BKH_CFG_DEFAULT``
     - 144
     - 76,932
     - 727
     - 55,930,564
   * - ``BKH_CFG_DEFAULT``
     - 8
     - 76,932
     - 52
     - 4,001,464
   * - ``BKH_CFG_SMALL``
     - 144
     - 6,764
     - 1,193
     - 8,070,452
   * - ``BKH_CFG_SMALL``
     - 8
     - 6,764
     - 71
     - 481,244

The bound is a worst case over every traffic pattern, reached only when every open request
of every agent goes to one filter set and every snoop to one agent. A testbench whose
agents keep fewer requests open uses its own *O*, and one whose models are faster uses its
own latencies. The bound holds while the agents keep the rules of the cache specification
for an agent, in particular at most one request per sector at a time.

Reset and initialization
------------------------

``rst_n`` is asserted asynchronously and its deassertion is synchronized inside the block.
Initialization then clears the snoop filter and the page table in ``init_cycles`` cycles.

While ``rst_n`` is low and during initialization no port accepts a transfer:
``agt_req_ready``, ``agt_srsp_ready``, ``axi_r_ready``, ``axi_b_ready`` and ``apb_pready``
are low, and every valid output and ``irq`` are low. The one exception is an APB read of
STATUS, which completes during initialization and returns ``init_done`` = 0 and
``pt_busy`` = 1. Other APB transfers started during initialization wait and complete after
it. The ports start accepting no sooner than ``init_cycles`` and no later than
``init_cycles`` + 4 cycles after the first rising clock edge at which ``rst_n`` is high.

A reset loses everything in flight. The agents and the memory are reset with the block,
and a reset of an agent or of the memory alone while the block runs is not supported.
After a reset the filter is empty, every page is in host bias, no flip record is in use,
every counter and status bit is zero and the registers hold their reset values. A message
presented in the first cycle after initialization is accepted in that cycle.

Registers
---------

Registers are 32 bits wide on APB4 with a 12-bit byte address, as in the cache.
``apb_paddr``\ [1:0], ``apb_pstrb`` and ``apb_pprot`` are ignored, and every write writes
the whole register. A transfer completes in its access phase without wait states once
initialization is done. An access to an unmapped address completes with ``apb_pslverr``
and reads zero. Writes to read-only registers and fields are ignored, write-only registers
read zero, and fields not listed read zero.

.. list-table::
   :header-rows: 1
   :widths: 10 14 9 11 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x424B4801
     - block identification
   * - 0x004
     - CONFIG
     - RO
     - see below
     - [4:0] ``agents``, [7:5] log2(``sf_ways``), [11:8] log2(``sf_sets``),
       [19:12] ``txns``, [25:20] ``evicts``, [31:26] ``wbs``
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] init_done, [1] pt_busy (page table being cleared)
   * - 0x010
     - WINDOW_LO
     - RW
     - 0
     - [0] enable, [31:28] window base address bits 31:28
   * - 0x014
     - WINDOW_HI
     - RW
     - 0
     - [15:0] window base address bits 47:32
   * - 0x020
     - PT_CMD
     - WO
     - 0
     - [0] clear
   * - 0x050
     - ERR_STATUS
     - RO, W1C
     - 0
     - [12:1] codes (W1C), bit *n* set when an error of code *n* was recorded,
       [19:16] code and [23:20] agent of the first error (RO)
   * - 0x054
     - ERR_ADDR_LO
     - RO
     - 0
     - [31:0] address of the first error, bits 31:0
   * - 0x058
     - ERR_ADDR_HI
     - RO
     - 0
     - [15:0] address of the first error, bits 47:32
   * - 0x05C
     - ERR_COUNT
     - RO
     - 0
     - [31:0] errors recorded, saturating
   * - 0x060
     - IRQ_ENABLE
     - RW
     - 0
     - [0] error, [1] pt_done (page table clear done)
   * - 0x064
     - IRQ_STATUS
     - W1C
     - 0
     - same bits as IRQ_ENABLE
   * - 0x0FC
     - CNT_HI
     - RO
     - 0
     - [31:0] bits 63:32 of the counter whose low half was read last, as snapshot
   * - 0x100 + 4\ *i*
     - CNT_LO(\ *i*)
     - RO
     - 0
     - counter *i* bits 31:0, *i* = 0 to 8

CONFIG reads 0x820C_0C69 in the default configuration (9 agents, 8 ways, 4096 sets, 192
transaction, 32 eviction and 32 write-back entries) and 0x1040_8423 in ``BKH_CFG_SMALL``.

Side effects and rules:

* The window may be changed only while no agent has a request, write-back or snoop open
  with bk_home and no page is in device bias. A message is checked against the window
  when it arrives.
* PT_CMD with ``clear`` set returns every page to host bias and drops every flip record,
  in ``init_cycles`` cycles during which STATUS.pt_busy is set and the directory decides
  nothing. The agent ports keep accepting messages as far as their queues allow, so
  ``agt_req_ready`` and ``agt_srsp_ready`` can be low during the clear. At the end
  IRQ_STATUS.pt_done is set. A clear while pt_busy is set is ignored, and a write
  with ``clear`` zero has no effect. Software clears the page table only while no agent
  holds a page in device bias and no flip is in progress, because agents are not told.
* ERR_STATUS.codes bits are cleared by writing 1 to them. The first-error fields
  (ERR_STATUS code and agent, ERR_ADDR_LO/HI) are captured by an error recorded while
  ERR_STATUS.codes is zero and then kept until the next such error, so they still read
  the last captured values after codes has been cleared. If several errors are
  recorded in that cycle, one of them is captured. An error in the same cycle as a write
  that clears the last codes bit is recorded after the clear.
* ERR_COUNT counts every recorded error, several in one cycle included, and stops at
  0xFFFFFFFF.
* IRQ_STATUS bits are set by their events whatever IRQ_ENABLE holds, and a write that
  clears a bit in the cycle in which its event sets it leaves the bit set. ``irq`` is high
  while any bit of IRQ_STATUS AND IRQ_ENABLE is set. The clear after reset does not set
  IRQ_STATUS.pt_done.
* Reading CNT_LO(\ *i*) returns bits 31:0 of counter *i* and copies its bits 63:32 into
  CNT_HI. Reading CNT_LO(\ *i*) and then CNT_HI with no other counter read in between gives
  a consistent 64-bit value. Counters reset to zero, are not writable and wrap at
  2\ :sup:`64`.

.. list-table:: Counters
   :header-rows: 1
   :widths: 6 20 74

   * - *i*
     - Name
     - Counts
   * - 0
     - read-shared
     - read-shared messages taken from the agents, those in error included
   * - 1
     - read-own
     - read-own messages taken
   * - 2
     - upgrades
     - upgrade messages taken, with and without data
   * - 3
     - write-backs
     - write-back messages taken
   * - 4
     - snoops
     - snoop messages sent (handshakes on ``agt_snp``)
   * - 5
     - back-invalidations
     - filter lines moved into an eviction entry
   * - 6
     - memory reads
     - AR handshakes
   * - 7
     - memory writes
     - AW handshakes
   * - 8
     - error grants
     - grants sent with status ERR, for any reason

Performance
-----------

The targets hold for the default configuration at 533 MHz, measured in the standalone
testbench with every ready input high unless stated otherwise.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Measure
     - Target
     - Traffic and what is counted
   * - request to AR
     - at most 8 cycles
     - A read-shared of a line that no agent holds, on an idle block. Cycles from the
       request's handshake to the AR valid.
   * - R beat to grant
     - at most 4 cycles
     - Cycles from the handshake of the R beat of a requested sector to the valid of the
       first grant flit that carries it, on an idle block.
   * - request to snoop
     - at most 8 cycles
     - A read-own of a sector that another agent holds, on an idle block. Cycles from the
       request's handshake to the snoop valid.
   * - random read-shared rate
     - at least 0.8 sectors per cycle
     - Eight agents send single-sector read-shared requests to random sectors of a range
       larger than the filter, with no sharing. Memory returns the first R beat 120 cycles
       after AR and one beat per cycle, agents acknowledge within 20 cycles. After the
       filter is full, so that every new line evicts one, granted sectors in 20,000 cycles
       divided by 20,000.
   * - snoops
     - only to listed agents
     - In a sharing test every snoop goes to an agent that may hold a copy or has a
       write-back in flight. Snoops sent per request are reported.
   * - directory throughput
     - one operation per cycle
     - at most one directory operation per request and one per snoop outcome, and none for
       an eviction on the request's path

Protocol model
--------------

The home's rules are checked with a Murphi model (``model/bk_home.m``), run with rumur by
``make model`` like the cache's models. The model's home follows this document. Three
agents, which behave as the cache specification describes, share two lines that fall in one
filter set of one way, so every new line evicts the other. Each line has one sector, and
the page is made of both lines. Every agent has its own request, response, snoop and
snoop-response channel, each a FIFO one message deep, and nothing is ordered across
channels. Memory completes each write at its B, writes in any order, and answers a read
with its contents when the R beat returns, so a read passes any write whose B has not
come.

Agents cache one line at a time. They send read-shared, read-own and upgrade, store into E
and M sectors, drop clean lines silently, evict dirty lines with a write-back that their
tracker holds until its acknowledge, and acknowledge a grant in a later step, so a line can
be evicted before or after its acknowledge. Snoops are answered at once from the stable
state, with ``wbpend`` for a sector in the tracker. A flip sends a no-data upgrade for each
line, stores to device memory through its own AXI writes in device bias, and releases each
line once its writes have their B.

The start state picks one of two runs, and one execution covers both. In the eviction run
all three agents act, at most two of them with a request or write-back open at once. In
the flip run two agents act, and either may flip the page while the other requests its
lines, one flip at a time. The home decides each message in one step and sends its grants, snoops and
acknowledges as soon as they are ready.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Property
     - Kind
     - Meaning
   * - single writer or many readers
     - invariant
     - Per sector, at most one agent holds E or M or owns the page in device bias, and then
       no agent holds S.
   * - every read returns the last written value
     - invariant and assertions
     - Every S, E and M copy is current. Every grant with data carries the last written
       value when it is installed, and a device-bias read finds it in memory.
   * - dirty data written back exactly once or still held
     - invariant
     - At most one current dirty copy of a sector exists (M, a write-back or snoop data on
       its way, a memory write not yet completed, a device write). When memory is stale,
       exactly one exists.
   * - no lost wake-up
     - invariants
     - A sector with waiters is held by an entry, and way waiters wait for a line that has
       an open entry.
   * - every request completes
     - liveness, full size only
     - From every state a state is reachable in which every agent has no request, no
       acknowledge and no write-back open and no flip in progress.
   * - no deadlock
     - rumur check
     - Every state has a rule that changes it.
   * - unexpected messages
     - assertions
     - A grant for an unrequested sector, a snoop of a sector whose acknowledge is owed or of
       a device-bias line, an acknowledge, snoop response or write-back that matches
       nothing, a second snoop of one sector to one agent, mixed grants for one no-data
       upgrade, a release of a line the agent does not own, and the like.

Data is tracked as in the cache's models, one bit per copy that says whether it holds the
last written value.

.. list-table::
   :header-rows: 1
   :widths: 24 16 16 44

   * - Size
     - States
     - Rules fired
     - Run time
   * - full (``make model``)
     - 657,812
     - 2,545,748
     - 276 s on 8 threads, liveness included
   * - CI (``make model MODEL_SIZE=ci``, two agents)
     - 272,329
     - 928,690
     - 62 s on 2 threads, no liveness check

No property fails at either size. The times were taken on a shared machine with a load
average near 60, so they are upper bounds. The CI size leaves out the liveness check
because it roughly doubles the run time.

What it leaves out
~~~~~~~~~~~~~~~~~~

* More than one sector per line. Several sectors in one snoop, the sector-by-sector wait
  lists of one line (H2, H4) and write-backs split between a write-back entry and a
  transaction are not checked. An earlier two-sector version ran past 1.6 million states
  without an error, but did not finish.
* Channels deeper than one message, and a third agent with a request open while two
  others have theirs.
* More than one set or way, the pseudo-LRU choice, and the limits of the transaction,
  eviction and write-back tables, so entry waiters are not checked. Way waiters are.
* The snoop id pool, which never runs out with two lines, and the data buffer.
* Two agents flipping one page at once, which software must not do.
* Requests of more than one sector, reset, registers and every error except the error
  grant for a line owned in device bias.

Decisions
~~~~~~~~~

The model found five faults in the first version of this document and of the model, which
the rules here now prevent.

* An error grant was sent at once while a snoop of the same sector, from an eviction or the
  flip that took the line, was on its way to the same agent. Error grants now take their
  turn on the sector and are transactions that hold it until their acknowledge.
* The acknowledge of an error grant was matched to the same agent's next request for the
  sector, which had already been granted. A request whose ``txn`` still has acknowledges
  on their way is now held until they arrive.
* An agent that had dropped a sector silently was still listed, and the flip's snoop
  reached it after its error grant and before its acknowledge (the reason error grants
  hold the sector).
* The owner's write-back arrived while another agent's error grant held the sector, which
  snoops nobody. The error grant's transaction now takes the data.
* A no-data upgrade of the last line, woken after the page entry had been written, opened
  a new flip record. The record now takes only a line that the agent does not own yet.

Counterexamples
~~~~~~~~~~~~~~~

Each rule below is a constant in ``bk_home.m``. Turning it off and running the CI size on
one thread gives the counterexample, which is kept as a test input in ``dv/tests/cases``.

.. list-table::
   :header-rows: 1
   :widths: 20 36 26 18

   * - Rule turned off
     - Failure
     - Rule adopted
     - Test input
   * - ``RULE_WB_HOLDS``
     - A write-back entry frees its sector as soon as its write is sent. Another agent's
       read-shared reads memory before the write's B and is granted the old value (H1).
     - A write-back holds its sectors until the B.
     - ``home_wb_holds_sector.case``
   * - ``RULE_DIRTY_TO_MEMORY``
     - Dirty data from a snoop-shared is forwarded in the grant but not written. Both agents
       hold clean S copies and memory is stale.
     - Dirty snoop data is always written to memory.
     - ``home_dirty_to_memory.case``
   * - ``RULE_WBPEND_WAIT``
     - A back-invalidation ends on a ``wbpend`` response. The announced write-back then
       finds no entry that waits for it and is dropped.
     - After ``wbpend`` the entry waits for the write-back and writes its data.
     - ``home_wbpend_wait.case``
   * - ``RULE_FLIP_WAITS_WRITES``
     - A no-data upgrade is granted while the write of the dirty data its snoop returned has
       no B, and the new owner reads the old value in device bias.
     - The no-data grant waits until no write of the sector is outstanding.
     - ``home_flip_waits_writes.case``
   * - ``RULE_ERROR_GRANT``
     - A read-shared for a line owned in device bias is served, and the line has two
       writers.
     - Requests for an owned line get error grants.
     - ``home_error_grant.case``
   * - ``RULE_WAKE_NEXT``
     - The oldest waiter of a sector, woken when an eviction ends, waits for a way and
       leaves the sector free. The next waiter is never woken.
     - A woken waiter that does not take its sector wakes the next one.
     - ``home_wake_next.case``
   * - ``RULE_WRITE_ORDER``
     - A read-own requester stores and writes the sector back before the write of the
       dirty data its snoop returned has its B. The two writes complete out of order and
       memory keeps the older value.
     - A write of a sector starts only after the B of the previous one.
     - ``home_write_order.case``
   * - ``RULE_UPGRADE_DATA``
     - An upgrade waits behind a way waiter while a back-invalidation takes the
       requester's S copy, and is then granted without data.
     - An upgrade carries data for a sector on which the filter does not list the
       requester when it is decided.
     - ``home_upgrade_lost_copy.case``

Test input format
~~~~~~~~~~~~~~~~~

A case file in ``dv/tests/cases/home_*.case`` lists the events at the ports of bk_home in
order, one per line, as ``<who> <action> <field>=<value> ...``. Lines A and B fall in one
filter set, and agents are numbered as in the model. The events up to the failing point are
those of the counterexample, and the events after it follow the protocol with the rule in
place. ``expect`` lines name what bk_home must send at that point and ``check`` lines what
must hold. A line that starts with ``#`` is a comment.

The replay test uses ``BKH_CFG_SMALL``. It places A and B in one set and first fills the
set's other way with a line whose grant the testbench leaves unacknowledged, so that the
way of A or B is the only one a new line can take. Memory holds the same value in every
sector at the start, and every store writes a new value.

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Line
     - Meaning
   * - ``config agents=N filter_ways=1``
     - the size the case assumes
   * - ``agent request agent=A op=OP line=L sector=S`` or ``sectors=S``
     - agent A puts a request on its channel (``rd_shared``, ``rd_own``, ``upgrade``,
       ``upgrade_nodata``, ``writeback``, ``release``), where it stays until a ``home
       take``
   * - ``agent store``, ``agent evict``, ``agent flip``
     - a store into an E or M sector, the line leaving the agent (clean sectors silently,
       dirty ones by the write-back that follows), a flip of the page started by software
   * - ``agent compack agent=A line=L sector=S``
     - the agent's acknowledge, put on its snoop-response channel
   * - ``agent snoop_response agent=A line=L sector=S state=i|s data=0|1 wbpend=0|1``
     - the agent's answer to the snoop, put on its snoop-response channel
   * - ``home take agent=A``, ``home take_srsp agent=A``
     - bk_home is given the first message of the agent's request or snoop-response
       channel
   * - ``memory read_data line=L sector=S``
     - the R beat of the sector, carrying what memory holds at that moment
   * - ``memory write_response line=L sector=S``
     - memory performs the write of the sector and returns its B
   * - ``expect read``, ``expect write``
     - an AR or AW for the sector
   * - ``expect snoop agent=A op=inv|shared line=L sector=S``
     - a snoop of that sector
   * - ``expect grant agent=A line=L sector=S excl=0|1 data=0|1 status=ok|err``
     - a grant of that sector
   * - ``expect wb_ack agent=A line=L``
     - the write-back acknowledge
   * - ``check no_read``, ``check no_write``, ``check no_grant``, ``check no_error``
     - no AR or AW for the sector, no grant of it, and no error recorded, up to the next
       event
   * - ``check grant ... value=last``, ``check memory ... value=last``, ``check bias``
     - the grant's data or memory holds the last value written, the agent's bias
   * - ``check done``
     - every request has completed
