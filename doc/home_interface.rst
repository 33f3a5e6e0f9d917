bk_home interface specification
===============================

bk_home is the home agent of the device-memory window. It orders every sector of the
window, keeps an inclusive snoop filter of the agents that may hold each sector, snoops
only the agents that the filter lists, and reads and writes device memory through an
AXI4 manager. Up to 16 coherent agents connect to it, each through the home side of the
cache's host port: in the default configuration the eight bk_cache instances on ports 0
to 7 and a host bridge on port 8. A router outside bk_home sends window addresses to it
and every other address to the host.

The block has one clock (``clk``, 533 MHz) and one reset. This document describes what is
seen at its ports and registers, and the block is verified from it. Where the
implementation and this document disagree, this document decides which of them is fixed.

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
agent whose request or write-back the memory access served (0 for an eviction).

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
     - a snoop response whose ``id`` names no snoop outstanding to that agent
     - 0
     - dropped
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
       exclusive holder in the filter nor awaited by an entry (see Write-backs)
     - line
     - The whole write-back is acknowledged and its data dropped. The filter and memory are
       not changed.
   * - 6
     - FLIT
     - a flit whose ``sector``, ``half`` or ``last`` is not what the message requires, whose
       header differs from the first flit of its message, or a request with a reserved
       ``op`` (5 to 7), a zero ``mask``, ``nodata`` set on another op than upgrade, or a
       no-data upgrade or release whose ``mask`` is not 1111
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
     - a read-shared, read-own, upgrade, no-data upgrade or release whose ``txn`` is already
       open on that agent, is above 143, or does not fit the op (see Transaction ids)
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
the normal answer to a request for a line in device bias on another agent (see Bias
flips) are not errors and are counted only in the error-grant counter.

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
  nothing. The agent ports keep accepting messages as far as their queues allow. At the
  end IRQ_STATUS.pt_done is set. A clear while pt_busy is set is ignored, and a write
  with ``clear`` zero has no effect. Software clears the page table only while no agent
  holds a page in device bias and no flip is in progress, because agents are not told.
* ERR_STATUS.codes bits are cleared by writing 1 to them. The first-error fields
  (ERR_STATUS code and agent, ERR_ADDR_LO/HI) are captured by an error recorded while
  ERR_STATUS.codes is zero and kept until codes is zero again. If several errors are
  recorded in that cycle, one of them is captured. An error in the same cycle as a write
  that clears the last codes bit is recorded after the clear.
* ERR_COUNT counts every recorded error, several in one cycle included, and stops at
  0xFFFFFFFF.
* IRQ_STATUS bits are set by their events whatever IRQ_ENABLE holds. ``irq`` is high while
  any bit of IRQ_STATUS AND IRQ_ENABLE is set. The clear after reset does not set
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
