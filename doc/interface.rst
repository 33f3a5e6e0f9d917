Balikesir-ACC interface specification
=====================================

Balikesir-ACC (module ``bk_cache``) is a 512 KiB, 16-way set-associative cache with
256-byte lines of four 64-byte sectors. Each sector has its own coherence state (I, S,
E or M), and every miss, upgrade and write-back moves single sectors. Four engine ports
on the device side issue reads, byte-masked writes and FP32 or INT32 add-accumulates of
up to one line. The host side is a coherence port with request, response, snoop and
snoop-response channels, through which the block keeps its sectors coherent with the
host and with the other agents. Pages of a 256 MiB device-memory window can be given
device bias, in which case their sectors are read and written through an AXI4 manager
and the host never sees them. Registers are on APB.

The block has one clock (``clk``) and one reset. Eight instances differ only in
``AGENT_ID``. This document describes what is seen at the ports and registers of the
default configuration, and the block is verified from it. Where the implementation and
this document disagree, this document decides which of them is fixed.

Addresses and geometry
----------------------

Byte addresses are 48 bits wide. The cache holds 2048 lines in 128 sets of 16 ways.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Use
   * - byte
     - [5:0]
     - byte in the sector
   * - sector
     - [7:6]
     - sector in the line
   * - line
     - [47:8]
     - line address (40 bits), carried by host messages
   * - set
     - [14:8]
     - 128 sets, set parity [8] selects one of two tag pipes
   * - tag
     - [47:15]
     - 33-bit tag
   * - page
     - [47:12]
     - 4 KiB page of 16 lines, the unit of bias

Byte *i* of a sector is carried on bits [8i+7:8i] of every 512-bit data field. A
32-bit lane *j* of a sector is bytes 4j to 4j+3, little-endian.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Parameter
     - Default
     - Meaning
   * - ``AGENT_ID``
     - 0
     - 4-bit agent number, sent in every host message and readable in the AGENT register
   * - ``CFG``
     - ``BK_CFG_DEFAULT``
     - configuration struct ``bk_cfg_t`` (below)
   * - ``req_t``
     - ``bk_eng_req_t``
     - engine request flit type
   * - ``rsp_t``
     - ``bk_eng_rsp_t``
     - engine response beat type

``req_t`` and ``rsp_t`` must have the fields, names and widths of ``bk_eng_req_t`` and
``bk_eng_rsp_t``. They are parameters so that an enclosing design can pass its own
typedef of the same layout.

.. list-table:: ``bk_cfg_t`` fields
   :header-rows: 1
   :widths: 18 12 12 58

   * - Field
     - Default
     - Small
     - Meaning
   * - ``sets``
     - 128
     - 8
     - sets (power of two, at least 2)
   * - ``ways``
     - 16
     - 4
     - ways per set
   * - ``mshrs``
     - 128
     - 8
     - MSHR entries, so host and AXI read transaction ids 0 to ``mshrs`` - 1
   * - ``victims``
     - 8
     - 2
     - victim buffer entries
   * - ``trackers``
     - 128
     - 8
     - write-back tracker entries, so write-back ids 0 to ``trackers`` - 1
   * - ``sdb_slots``
     - 32
     - 8
     - store-data slots per engine port (one per sector of an accepted store)
   * - ``wait_depth``
     - 8
     - 4
     - wait-buffer entries per engine port and pipe
   * - ``rsp_depth``
     - 8
     - 8
     - response buffer beats per engine port
   * - ``queue_depth``
     - 4
     - 2
     - request queue entries per engine port and pipe
   * - ``bias_pages``
     - 65536
     - 256
     - pages in the bias table
   * - ``init_cycles``
     - 256
     - 16
     - length of the initialization after reset

``BK_CFG_SMALL`` is meant for proofs, quick tests and the layout at reduced size. In a
configuration with fewer sets the set is the low log2(``sets``) bits of the line and the
tag is the rest. With fewer bias pages only the low log2(``bias_pages``) bits of the
page index select a table entry, so pages of the window alias. The sizes and rules in
the rest of this document are those of the default configuration.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 7 25 46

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
   * - ``eng_req_valid``
     - in
     - logic [3:0]
     - request flit valid, one bit per engine port
   * - ``eng_req``
     - in
     - ``req_t`` [4]
     - request flit per engine port
   * - ``eng_req_ready``
     - out
     - logic [3:0]
     - request flit accepted
   * - ``eng_rsp_valid``
     - out
     - logic [3:0]
     - response beat valid
   * - ``eng_rsp``
     - out
     - ``rsp_t`` [4]
     - response beat per engine port
   * - ``eng_rsp_ready``
     - in
     - logic [3:0]
     - response beat accepted
   * - ``host_req_valid``, ``host_req``, ``host_req_ready``
     - out, out, in
     - ``bk_hreq_flit_t``
     - host request channel
   * - ``host_rsp_valid``, ``host_rsp``, ``host_rsp_ready``
     - in, in, out
     - ``bk_hrsp_flit_t``
     - host response channel
   * - ``host_snp_valid``, ``host_snp``, ``host_snp_ready``
     - in, in, out
     - ``bk_snp_t``
     - host snoop channel
   * - ``host_srsp_valid``, ``host_srsp``, ``host_srsp_ready``
     - out, out, in
     - ``bk_srsp_flit_t``
     - host snoop-response channel
   * - ``axi_ar_valid``, ``axi_ar``, ``axi_ar_ready``
     - out, out, in
     - ``bk_axi_ax_t``
     - AXI4 read address
   * - ``axi_r_valid``, ``axi_r``, ``axi_r_ready``
     - in, in, out
     - ``bk_axi_r_t``
     - AXI4 read data
   * - ``axi_aw_valid``, ``axi_aw``, ``axi_aw_ready``
     - out, out, in
     - ``bk_axi_ax_t``
     - AXI4 write address
   * - ``axi_w_valid``, ``axi_w``, ``axi_w_ready``
     - out, out, in
     - ``bk_axi_w_t``
     - AXI4 write data
   * - ``axi_b_valid``, ``axi_b``, ``axi_b_ready``
     - in, in, out
     - ``bk_axi_b_t``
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

The struct tables in this document list fields from the most significant down, in the
order of ``bk_pkg``.

Handshake rules
~~~~~~~~~~~~~~~

Every channel except APB transfers on a valid/ready handshake in a cycle where both are
high. The rules hold for both directions, so they bind the block's outputs and the
environment alike:

* A source asserts valid without waiting for ready. No valid output of the block depends
  combinationally on a ready input.
* Once valid is asserted, valid and the whole payload stay stable until the handshake.
* Ready may depend on valid and on the payload. The block's request ready, for example,
  depends on the pipe that the request's line maps to.
* No flit of another message is transferred between the flits of one message, so
  messages (and multi-flit engine requests) are never interleaved on one channel. Idle
  cycles between the flits of one message are allowed.

Engine ports
------------

The four engine ports are identical and independent. Port *p* is bit or element *p* of
each engine signal.

.. list-table:: Request flit (``bk_eng_req_t``, 642 bits)
   :header-rows: 1
   :widths: 12 10 78

   * - Field
     - Width
     - Meaning
   * - ``id``
     - 6
     - engine transaction id, returned in every response beat
   * - ``opcode``
     - 3
     - 0 read, 1 write, 2 add FP32, 3 add INT32, 4 to 7 reserved
   * - ``addr``
     - 48
     - byte address of the first byte
   * - ``len``
     - 9
     - length in bytes, 1 to 256, inside one line
   * - ``data``
     - 512
     - store data of one sector, byte *i* of the sector on [8i+7:8i]
   * - ``strb``
     - 64
     - byte strobe of one sector, bit *i* for byte *i*

.. list-table:: Response beat (``bk_eng_rsp_t``, 522 bits)
   :header-rows: 1
   :widths: 12 10 78

   * - Field
     - Width
     - Meaning
   * - ``id``
     - 6
     - id of the request
   * - ``sector``
     - 2
     - sector of this beat
   * - ``status``
     - 1
     - 0 OK, 1 ERR
   * - ``data``
     - 512
     - the whole sector for a read, zero otherwise
   * - ``last``
     - 1
     - final beat of the request

Requests
~~~~~~~~

The *covered sectors* of a request are the sectors that hold at least one byte of
[``addr``, ``addr`` + ``len``). A read is one flit, and its ``data`` and ``strb`` are
ignored. A write or add is one flit per covered sector, in ascending sector order, each
flit repeating the same ``id``, ``opcode``, ``addr`` and ``len`` and carrying the data
and strobe of its sector. A request is *accepted* in the handshake of its first flit, and
the order of acceptance on a port is the order of its first flits.

A write changes the bytes whose strobe bit is set and that lie inside [``addr``,
``addr`` + ``len``). Bytes outside the range are never changed, whatever their strobe.
An add treats the covered part of each sector as 32-bit lanes and replaces every lane
whose four strobe bits are set with the old value plus the store value. Lanes with a
zero strobe are unchanged.

* INT32 add wraps modulo 2\ :sup:`32`.
* FP32 add is IEEE 754 binary32 addition with round to nearest even. Subnormal inputs and
  results are kept (no flush to zero), and overflow gives infinity of the right sign. An
  exact zero sum is +0, except that (-0) + (-0) is -0. Any NaN input, and the sum of
  infinities of opposite sign, give the quiet NaN 0x7FC00000. No exception flags are
  kept.

Every store is a read-modify-write of the sector in the cache, so each sector of a write
or add takes effect atomically. The sectors of a multi-sector request take effect
separately (see `Ordering`_).

An engine must not reuse an ``id`` on a port until the beat with ``last`` of the
request using it has been transferred.

Responses
~~~~~~~~~

A read returns one beat per covered sector, carrying the whole 64-byte sector, with
``last`` on the final beat. The beats of one read may come in any sector order. A write
or add returns one beat with ``last`` set, ``sector`` equal to its lowest covered sector
and zero data, after every sector has taken effect. The status of a write or add beat is
ERR if any of its sectors failed. The status of a read beat is that of its sector, and
the data of an ERR beat is undefined.

Beats of different requests on one port may be interleaved. An engine may hold
``eng_rsp_ready`` low for any time. This stops new work for that port, and the block
never holds the host or AXI channels because of it. Note that a sector granted to a
request of that port is not acknowledged until the request completes (see `Completion
acknowledge`_), so requests of other ports and agents that need that sector from the host
wait for the engine as well.

Request errors
~~~~~~~~~~~~~~

A request is in error, and completes with one beat (status ERR, ``last`` set, ``sector``
= ``addr``\ [7:6], zero data) and no other effect, when:

* its opcode is reserved (4 to 7),
* ``len`` is 0, greater than 256, or ``addr``\ [7:0] + ``len`` is greater than 256,
* it is an add and ``addr`` or ``len`` is not a multiple of 4,
* it is an add and a lane inside its range has a strobe that is neither 0000 nor 1111.

A request with a reserved opcode is one flit. A write or add in error has as many flits
as it would have if its range were cut at the end of the line, and one flit if ``len`` is
0. The block consumes all of them before the error beat is returned.

Latency and flow control
~~~~~~~~~~~~~~~~~~~~~~~~

A read that hits is accepted in cycle 0 and its first beat is valid in cycle 5, when the
block has no older work for the same bank and return slots and ``eng_rsp_ready`` is
high. The remaining beats of a multi-sector hit follow one per cycle.

``eng_req_ready`` is low while the port's request queue for the request's pipe is full,
while its store-data buffer cannot take every sector of the request, or while its
response buffer cannot take an error beat. Each port has its own backpressure.

Host port
---------

The host is the home of every host-bias sector and orders each of them. The four
channels are point-to-point between the block and the host, and each delivers its
messages in order. A message that carries data is two flits per sector of its data
mask, in ascending sector order, half 0 (bytes 0 to 31, ``data``\ [255:0] of the sector)
then half 1 (bytes 32 to 63). Every flit repeats the header, and ``last`` is set on the
final flit. A message without data is one flit with ``last`` set and ``sector``,
``half`` and ``data`` zero.

Flit formats
~~~~~~~~~~~~

.. list-table:: Host request flit (``bk_hreq_flit_t``, 320 bits, block to host)
   :header-rows: 1
   :widths: 12 8 80

   * - Field
     - Width
     - Meaning
   * - ``agent``
     - 4
     - ``AGENT_ID``
   * - ``op``
     - 3
     - 0 read-shared, 1 read-own, 2 upgrade, 3 write-back, 4 release
   * - ``txn``
     - 8
     - transaction id (see `Transaction ids`_)
   * - ``line``
     - 40
     - line address
   * - ``mask``
     - 4
     - sectors of the message
   * - ``nodata``
     - 1
     - upgrade without data (bias flip only)
   * - ``sector``, ``half``
     - 2, 1
     - position of a data flit
   * - ``last``
     - 1
     - final flit
   * - ``data``
     - 256
     - half a sector

.. list-table:: Host response flit (``bk_hrsp_flit_t``, 286 bits, host to block)
   :header-rows: 1
   :widths: 12 8 80

   * - Field
     - Width
     - Meaning
   * - ``agent``
     - 4
     - agent addressed, not checked by the block
   * - ``op``
     - 1
     - 0 grant, 1 write-back acknowledge
   * - ``txn``
     - 8
     - transaction id of the request answered
   * - ``granted``
     - 4
     - sectors answered by a grant
   * - ``excl``
     - 4
     - granted sectors given exclusive (E)
   * - ``datamask``
     - 4
     - granted sectors whose data follows
   * - ``status``
     - 1
     - 0 OK, 1 ERR
   * - ``sector``, ``half``, ``last``, ``data``
     - 2, 1, 1, 256
     - as in the request flit

.. list-table:: Snoop (``bk_snp_t``, 57 bits, host to block, always one flit)
   :header-rows: 1
   :widths: 12 8 80

   * - Field
     - Width
     - Meaning
   * - ``agent``
     - 4
     - agent addressed, not checked by the block
   * - ``op``
     - 1
     - 0 snoop-invalidate, 1 snoop-shared
   * - ``id``
     - 8
     - snoop id chosen by the host, returned in the snoop response
   * - ``line``
     - 40
     - line address
   * - ``mask``
     - 4
     - sectors snooped, not zero

.. list-table:: Snoop-response flit (``bk_srsp_flit_t``, 290 bits, block to host)
   :header-rows: 1
   :widths: 12 8 80

   * - Field
     - Width
     - Meaning
   * - ``agent``
     - 4
     - ``AGENT_ID``
   * - ``op``
     - 1
     - 0 snoop response, 1 completion acknowledge
   * - ``id``
     - 8
     - snoop id, or the transaction id acknowledged
   * - ``mask``
     - 4
     - the snoop's mask, or the sectors acknowledged
   * - ``kept_s``
     - 4
     - snooped sectors still held, all in S
   * - ``datamask``
     - 4
     - snooped sectors whose data follows
   * - ``wbpend``
     - 4
     - snooped sectors whose write-back was sent and not acknowledged
   * - ``error``
     - 1
     - the line is cached under device bias
   * - ``sector``, ``half``, ``last``, ``data``
     - 2, 1, 1, 256
     - as in the request flit

Fields that a message does not use are zero in messages from the block and ignored in
messages to it.

Request messages
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Message
     - Flits
     - Use
   * - read-shared
     - 1
     - A read missed on sectors in I. ``mask`` holds those sectors.
   * - read-own
     - 1
     - A write or add missed on sectors in I.
   * - upgrade
     - 1
     - A write or add found sectors in S. ``mask`` holds those sectors, ``nodata`` is 0.
   * - upgrade, no data
     - 1
     - Sent by a flip to device bias, ``nodata`` = 1 and ``mask`` = 1111. Asks for
       ownership with no data at all.
   * - write-back
     - 2 per sector
     - Data of the dirty sectors in ``mask``. The block has dropped them.
   * - release
     - 1
     - Sent by a flip to host bias, ``mask`` = 1111. Hands device-bias ownership of the
       line back to the host, which answers with a write-back acknowledge of the same
       ``txn``.

Clean sectors of an evicted line are dropped without a message, so the host may list
the block as a holder of a sector that it no longer has. The block sends at most one
request for a sector at a time. It never requests a sector that it still holds in its
victim buffer or write-back tracker, and it never sends a read-shared, read-own or
upgrade for a line of a page in device bias.

Response messages
~~~~~~~~~~~~~~~~~

A *grant* answers sectors of one outstanding read-shared, read-own or upgrade. The host
may answer a request with several grants whose ``granted`` masks are disjoint and
together equal the request's mask. In a grant with status OK:

* ``excl`` is a subset of ``granted``. It must equal ``granted`` for a read-own or an
  upgrade. For a read-shared the host may grant E when no other agent holds the sector.
* ``datamask`` is a subset of ``granted``. The host must send data for every sector of a
  read-shared or read-own and for every upgraded sector that the agent has lost (see
  `Host obligations`_). It may send data for an upgraded sector that the agent still
  holds, in which case the data must equal the agent's copy. A grant for a no-data
  upgrade has ``datamask`` 0000.
* The sector is installed in S (``excl`` clear) or E (``excl`` set). A write or add that
  waits for it then makes it M.

A grant with status ERR carries in ``granted`` the sectors it answers, with ``excl`` and
``datamask`` zero, and is one flit. The sectors are invalid afterwards, including a sector
that an upgrade held in S, whose copy is dropped. Every engine request
waiting for them completes them with status ERR, as for a read error of device memory (see
`Device memory`_). The block records error 6 once for the grant, whatever the number of
its sectors (see `Errors and unexpected messages`_).

A *write-back acknowledge* (one flit, ``txn`` = the write-back's id) ends a write-back.
Until it arrives the sectors of the write-back are held by the write-back tracker. The
same message with ``txn`` 128 to 143 acknowledges the release of that line, and a flip to
host bias is done only when all 16 releases have been acknowledged.

Snoops and snoop responses
~~~~~~~~~~~~~~~~~~~~~~~~~~

A snoop-invalidate leaves every snooped sector in I. A snoop-shared leaves a held sector
in S. Each sector of a snoop is answered from the state it is in when the snoop passes
the tag pipe, and a snoop never waits for an outstanding request of the block.

.. list-table:: Snoop outcome per sector
   :header-rows: 1
   :widths: 34 22 22 22

   * - Sector state at the block
     - snoop-invalidate
     - snoop-shared
     - Response bits
   * - M
     - I, data
     - S, data
     - ``datamask``, ``kept_s`` if S
   * - E
     - I
     - S
     - ``kept_s`` if S
   * - S
     - I
     - S
     - ``kept_s`` if S
   * - I, absent, or pending in an MSHR
     - I
     - I
     - none
   * - S with an upgrade outstanding
     - I, the upgrade grant will carry data
     - S
     - ``kept_s`` if S
   * - dirty in the victim buffer, write-back not sent
     - I, data
     - I, data
     - ``datamask``
   * - in the write-back tracker (sent, not acknowledged)
     - I
     - I
     - ``wbpend``
   * - line cached under device bias
     - unchanged
     - unchanged
     - ``error`` (for the whole snoop), reported I

A sector taken from the victim buffer by a snoop leaves the pending write-back, so it is
written back exactly once, either in the snoop response or in the write-back. A
write-back counts as sent, and its sectors as held by the write-back tracker, once the
block has committed the message to the request channel. Its sectors have then left the
victim buffer, and the message is queued in the block or on the channel, so a
snoop response with ``wbpend`` can reach the host before the write-back's first flit. When
the host receives ``wbpend`` it takes the data from the write-back that is on its way, which
it must accept whatever else it waits for (see `Host obligations`_). A snoop to a
device-bias line also records error 5 and leaves the line as it was, dirty sectors
included, because the page belongs to this agent alone. A snoop response is one flit when
``datamask`` is 0000, and the responses to several outstanding snoops may return in any
order. The host must give every outstanding snoop to the block a different ``id``.

Completion acknowledge
~~~~~~~~~~~~~~~~~~~~~~

After a granted sector has been installed and the request that caused it (its primary
target) has been served on that sector, in the fill pass or in its later replay, the block
sends a completion acknowledge with the grant's
``txn`` and a ``mask`` that includes the sector. An acknowledge may cover several sectors
of one transaction id. Later beats of a multi-sector primary target may still be to come
when the acknowledge is sent. Every granted sector is acknowledged exactly once, including the
sectors of an error grant and of a no-data upgrade. When the engine port of the primary
target has no response room at the fill, the sector is installed at once and the
acknowledge follows when the primary target has been served on that sector. That sector cannot be snooped,
because the host has not yet had its acknowledge, so the primary target always hits it.

Snoop responses have priority over acknowledges on the snoop-response channel. Among finished
snoops, a response without data is sent ahead of responses with data, except that after 8
responses without data in a row a waiting response with data is sent next. Snoop responses
may therefore leave in another order than the snoops arrived.

Transaction ids
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Message
     - ``txn``
     - Reuse
   * - read-shared, read-own, upgrade
     - 0 to 127, the MSHR entry of the line
     - One entry can have requests for disjoint sectors outstanding under one id, so a
       request is named by ``txn`` and sector. The id is reused once the entry retires. A
       device-bias entry can retire as soon as the last R beat of its last burst has been
       taken (see `Device memory`_).
   * - upgrade, no data
     - 128 to 143, 128 + line index in the page (``line``\ [3:0])
     - one flip at a time
   * - release
     - 128 + ``line``\ [3:0]
     - one flip at a time, acknowledged by a write-back acknowledge of the same ``txn``
   * - write-back
     - 0 to 127, the write-back tracker entry
     - reused after its acknowledge

Host obligations
~~~~~~~~~~~~~~~~

The block is correct only with a host that keeps these rules.

* The host completes one transaction on a sector (every snoop response and the
  completion acknowledge received) before it starts the next one on that sector.
* It has at most 8 snoops outstanding to the block (``BK_SNOOPS_OUT``), each from its
  handshake on ``host_snp`` to the last flit of its response. Eight is the most that can be
  answered within the 64-cycle bound once snoops return data, because eight snoops of four
  dirty sectors fill the snoop-response channel for 64 cycles (8 x 4 x 2 flits). The block
  takes every snoop within this limit without waiting for an earlier response.
* Once it has granted a sector to the block, it sends no snoop for that sector to the
  block until the block's completion acknowledge for it has arrived.
* It accepts snoop responses, completion acknowledges and write-backs whatever else it
  is waiting for. ``host_req_ready`` and ``host_srsp_ready`` may be low for flow control
  but never wait for a message from the block.
* An upgrade grant carries data for every sector that the agent lost before the host
  ordered the upgrade (the agent answered a snoop-invalidate for it with I).
* Before it grants a no-data upgrade, the host snoops the other holders of the sectors,
  writes the newest data of every requested sector to device memory, and waits until
  that write has completed.
* A write-back acknowledge for a sector inside the device window is sent only after the
  data is in device memory.
* Once it has granted a no-data upgrade, the host keeps the sectors for that agent. It
  answers every other request for them with an error grant and sends no snoop for them
  until the owner's release for the line has been taken, and it acknowledges every release.
* A grant for a read-shared or read-own carries data for every granted sector.
* After a snoop response with ``wbpend``, the host keeps the block as the owner of the
  sector until the write-back arrives, and grants nothing for the sector from memory
  before then.
* The host may serve the block's requests for different sectors in any order.

An agent that receives an error grant completes the waiting requests with ERR. This is
how a second agent that touches a page in device bias on another agent is answered.

Race outcomes
~~~~~~~~~~~~~

The host orders every sector, so a race at the host port is a snoop that the host
ordered before a request that the block has already sent. The outcomes follow from the
snoop table above and are listed here for verification.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Race
     - Outcome
   * - snoop-invalidate to a sector in S while an upgrade for it is outstanding
     - The copy is invalidated and reported I. The grant that follows carries data, and
       the waiting store is applied to that data.
   * - snoop to a sector that is I with a read-shared or read-own outstanding
     - reported I. The grant that follows carries data.
   * - snoop to a dirty sector in the victim buffer, before or during its capture
     - The data is returned in the snoop response, and the sector leaves the
       write-back. A victim entry that loses every sector this way sends no write-back.
   * - snoop to a sector whose write-back was sent and not acknowledged
     - reported I without data, with ``wbpend``
   * - snoop-invalidate to the shared sectors of a line while an upgrade of another
       sector of the line is outstanding
     - Each sector is answered on its own, and the upgrade is not affected.
   * - snoop to a line cached under device bias
     - reported I without data, ``error`` set, error 5 recorded

Errors and unexpected messages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An unexpected message from the host is dropped (every flit of it is consumed),
recorded in ERR_STATUS with its code and counted once. Only a grant can be taken in part,
as codes 2 and 4 describe. A grant is checked sector by
sector. A sector that is not outstanding under the grant's ``txn`` is dropped, the other
sectors of the grant are installed, and the message records one error 1 or 2 however many
of its sectors were dropped (and no error 6 besides). A dropped sector is left as it was,
so the requests waiting for it stay outstanding until the host sends a correct grant or
the block is reset.

.. list-table::
   :header-rows: 1
   :widths: 8 22 50 20

   * - Code
     - Name
     - Cause
     - Address recorded
   * - 1
     - GRANT_IDLE
     - grant whose ``txn`` names no outstanding request
     - 0
   * - 2
     - GRANT_SECTOR
     - grant with a sector in ``granted`` that is not outstanding under its ``txn``
     - line
   * - 3
     - WB_ACK
     - write-back acknowledge for a tracker entry that holds no sent host write-back (an
       entry that is free, not yet sent, or used by an AXI write), with no other effect
     - 0
   * - 4
     - FLIT_COUNT
     - a response flit whose ``sector``, ``half`` or ``last`` is not what the message's
       ``datamask`` requires, or whose header differs from the first flit. Flits are
       dropped up to and including the next flit with ``last``. Whole sectors of a grant
       ahead of the faulty flit are installed and acknowledged, and a later grant that
       names them again records error 2 for them.
     - 0
   * - 5
     - SNP_DEVICE
     - snoop to a line cached under device bias
     - line
   * - 6
     - GRANT_STATUS
     - grant with status ERR (not dropped, see `Response messages`_)
     - line
   * - 7
     - AXI_READ
     - R beat with response SLVERR or DECERR
     - line
   * - 8
     - AXI_WRITE
     - B with response SLVERR or DECERR
     - line
   * - 9
     - FLIP_BUSY
     - flip command refused
     - 0
   * - 10
     - AXI_ID
     - R or B beat whose id has no outstanding transaction, dropped
     - 0

"line" means the byte address of the line (address bits 7:0 zero).

Device memory
-------------

Device memory is reached through an AXI4 manager with 512-bit data and 48-bit
addresses. The block only reads and writes lines of pages in device bias. Every
transaction is an INCR burst of 64-byte beats (``size`` = 6) inside one line, one beat
per sector from the lowest to the highest sector it needs. The block has no lock,
cache, protection, QoS or user signals, and the subordinate treats every access as a
normal non-secure data access.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Channel
     - Use
   * - AR
     - ``id`` = MSHR index (0 to 127), ``addr`` = line address with the lowest requested
       sector, ``len`` = highest minus lowest requested sector. Beats of sectors not
       requested inside that span are read and dropped, and a later burst of the same id
       may request such a sector while the first is still open. An id may be used again for
       another line once the last R beat of its bursts has been taken, before that beat's
       sector is installed.
   * - R
     - One beat per sector of the burst. Bursts of different ids may be interleaved and
       may return out of order. Bursts of one id return in request order.
   * - AW
     - ``id`` = write-back tracker index, ``addr`` = line address with the lowest dirty
       sector, ``len`` = highest minus lowest dirty sector.
   * - W
     - One beat per sector of the burst, ``strb`` all ones for dirty sectors and all
       zeros for the sectors between them, ``last`` on the final beat. A beat with a zero
       strobe writes nothing, so that sector may be read while the burst is open. W beats
       are sent in AW order and may be sent before their AW is accepted.
   * - B
     - Frees the tracker entry.

.. list-table:: AXI4 payload structs
   :header-rows: 1
   :widths: 18 82

   * - Struct
     - Fields (width)
   * - ``bk_axi_ax_t`` (AR, AW)
     - ``id`` (7), ``addr`` (48), ``len`` (8), ``size`` (3), ``burst`` (2, INCR = 01)
   * - ``bk_axi_w_t``
     - ``data`` (512), ``strb`` (64), ``last`` (1)
   * - ``bk_axi_r_t``
     - ``id`` (7), ``data`` (512), ``resp`` (2), ``last`` (1)
   * - ``bk_axi_b_t``
     - ``id`` (7), ``resp`` (2)

Up to 128 reads are in flight, one MSHR entry can have several reads outstanding under
its id for disjoint sectors, and up to 128 writes are in flight. A read of a requested
sector never starts while a write of that sector is outstanding, because the request waits
for the tracker entry (see `Ordering`_). A burst may still span a sector whose write is
outstanding, but that beat is dropped and its value never reaches the cache. The
subordinate therefore needs no ordering between reads and writes.

A read error completes every engine request waiting for the failed sector with ERR and
leaves the sector invalid. A request waits for a sector when it still needs the sector and
was last held back because a sector of the same line was outstanding. Its other sectors
are served as usual, so a read returns an ERR beat for the failed sector alone and a write
or add returns its one beat with status ERR. A request that is held back only by an older
request of its own port to the same sector (see `Ordering`_) does not wait for the sector
itself. It is served after the older request has completed and requests the sector again,
so its outcome does not depend on the error. An error on a beat that the block drops (a
sector between requested ones) is ignored. A write error loses the data of that write.
Both are recorded with the line's address. ``axi_r_ready`` and ``host_rsp_ready`` can be
held low by the fill path for a bounded time (see `Snoop latency`_), but never because an
engine holds ``eng_rsp_ready`` low. ``axi_r_ready`` and ``axi_b_ready`` are also held low
for a few cycles while earlier errors are being recorded.

Device memory is also the host's memory for the addresses of the window. Under host bias
the host reads and writes it, and the testbench uses one backing store for both.

Bias
----

The device window is 256 MiB aligned to 256 MiB. An address is inside the window when
WINDOW_LO.enable is set and address bits [47:28] equal the window base. Inside the
window, address bits [27:12] are the page index (65536 pages of 4 KiB), and each page has
one bias bit. Outside the window every address has host bias. The bias table is cleared
to host bias by the initialization after reset.

A page in device bias belongs to this agent alone. Its misses are read from device
memory and filled E, its dirty sectors are written to device memory, and no message
about it is exchanged with the host. Software must not give a page device bias on two
agents, and it must change the window only while every page is in host bias and no flip
is busy.

Bias flip
~~~~~~~~~

Software writes the page index to FLIP_PAGE and then FLIP_CMD with ``go`` set and the
direction. The flip runs these steps on the page's 16 lines:

1. New requests to the page wait.
2. The flip waits until every MSHR entry of the page has retired and every sector read
   for the page has been installed.
3. Every line of the page that is present is evicted. Dirty sectors are written back
   (to the host under host bias, to device memory under device bias) and every sector is
   invalidated.
4. The flip waits until no victim buffer or write-back tracker entry holds a line of
   the page, which includes write-backs sent before the flip started.
5. A flip to device bias sends a no-data upgrade for each of the 16 lines and waits for
   their grants, which it acknowledges itself. A flip to host bias sends a release for
   each of the 16 lines.
6. The bias bit is written, and the waiting requests continue under the new bias.

FLIP_STATUS.busy is set from the command to the end of step 6. It clears when done is
set, so a read never finds the flip neither busy nor done, and the flip counter is then
incremented.

A flip command while another flip is busy, or while the window is disabled, is refused.
FLIP_STATUS.refused is set and error 9 recorded, and nothing else happens. A flip to the
bias that the page already has sets done and does nothing else. If a grant in step 5 has
status ERR (the page is in device bias on another agent), the flip sends a release for
every line that was granted, leaves the page in host bias, records error 6 and sets done.

Maintenance
-----------

The maintenance walker evicts every cached line whose line address lies in
[MAINT_START, MAINT_END] (both inclusive, in line addresses). It visits every set once.

* Flush writes back every dirty sector in the range (to the host or to device memory, by
  bias) and invalidates every sector in the range.
* Invalidate does the same for host-bias lines. For device-bias lines it drops dirty
  data without a write-back, so device memory keeps its older value.

A line in the range whose MSHR entry is active when the walker reaches it is handled
after the entry has retired. While the walker waits for such a line, every new request to
a line of the range in the same set waits, whether that line is cached or not, until the
walker has evicted every line of the range from the set. Lines that engines bring in after
the walker has passed their set may stay cached. Maintenance shares the tag pipes with
engine traffic and neither starves the other.

The command is done when every set has been visited and every victim buffer and write-back
tracker entry that was in use at that point has been freed, together with the tracker
entries to which those victim entries hand their write-backs. Every dirty sector that the
walker found, and every write-back that was in progress when the command was given, has
then reached the host (its write-back acknowledge has arrived) or device memory (its B
response has arrived). A line that engines bring in after the walker has passed its set
can be evicted again before done is set, and its write-back may still be open when done is
set.

A start address above the end address is an empty range, and the command completes
without evicting anything. A command while maintenance is busy is ignored and sets
MAINT_STATUS.refused. The range registers cannot be written while maintenance is busy.

Ordering
--------

Requests and protocol events can meet on one sector, line or resource. The outcome, or
the freedom the block has, is as follows.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Meeting
     - Outcome
   * - requests of one port sharing a sector
     - take effect on that sector in acceptance order. A write followed by a read
       returns the write's data (or a later value written by another port or agent).
       Their responses may come in any order.
   * - requests of one port on different sectors
     - any order
   * - the sectors of one multi-sector request
     - Each sector takes effect as soon as it is held with the permission the request needs,
       so some sectors may take effect while others still wait for a grant. A later request of
       the same port to a sector that has not yet taken effect waits behind it. The response
       follows `Responses`_.
   * - requests of different ports on one sector
     - any order, each sector of a request atomic. Every add takes effect, none is lost.
   * - a multi-sector write and a read of the same sectors from another port
     - not atomic across sectors, the read may see some sectors before and some after the
       write
   * - two agents on one sector
     - ordered by the host. At any time a sector is held by one writer or by readers only.
   * - a snoop and an outstanding request of the block on one sector
     - see `Race outcomes`_
   * - a snoop and a victim capture or write-back
     - see `Race outcomes`_
   * - a store to a line whose other sectors sit in the victim buffer
     - The store takes a fresh way and requests only its own sector. The victim's
       write-back proceeds.
   * - a request to a sector held in the victim buffer or write-back tracker
     - waits until the write-back has been acknowledged (host) or has completed (AXI),
       then misses
   * - a bias flip and outstanding misses or write-backs of the page
     - The flip waits for them. Requests to the page accepted during the flip wait and
       then run under the new bias.
   * - maintenance and engine traffic
     - see `Maintenance`_

Completion bound
~~~~~~~~~~~~~~~~

Every accepted engine request completes, with its beat carrying ``last`` valid, within
*T*\ :sub:`c` cycles of its acceptance, counted from the cycle from which ``host_req_ready``,
``host_srsp_ready``, the AXI ready inputs and ``eng_rsp_ready`` of every engine port stay
high. The ready inputs of every other agent that requests the same sectors must stay high
from then on as well, because a sector granted to a request that waits for its engine is
held until that request completes.

*T*\ :sub:`c` = (⌈2 · *P* · *W* / *M*⌉ + ⌈*P* · *W* / *N*⌉ + 2 · *W* + 3) · (*A* + 1) · *R* + 1,000

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Symbol
     - Default
     - Meaning
   * - *R*
     - 200
     - Host round trip. The longest time the host takes for one transaction on a sector,
       from the request to the last flit of its grant, once no earlier transaction on that
       sector is open, and also the longest time from a write-back to its acknowledge. For
       device-bias lines it is the longest read latency of device memory and the longest
       time from the last W beat of a write to its B.
   * - *A*
     - 2
     - Other agents that may request the same sectors (the second instance and the host's
       own agent in the testbench)
   * - *M*
     - 128
     - ``CFG.mshrs``
   * - *W*
     - 8
     - ``CFG.wait_depth``
   * - *N*
     - 16
     - ``CFG.ways``
   * - *P*
     - 4
     - engine ports

The default configuration gives 14,200 cycles with a 200-cycle round trip, and
``BK_CFG_SMALL`` gives 12,400 cycles. The bound holds while the host keeps its obligations
and serves the transactions of a sector in the order it receives them.

A request to a page with a bias flip in progress, or to a line of the range in a set that a
flush or invalidate walk holds (see `Maintenance`_), waits for that operation. Each flip of
its page and each hold of its set that begins while the request waits can add
*T*\ :sub:`f` = 3 · (*A* + 1) · *R* + 1,000 cycles (2,800 by default) to *T*\ :sub:`c`.

Three rules of the block give the bound where requests compete for a set or for MSHR
entries. A freed MSHR entry goes to a request that waits for an entry before any new miss,
taking the ports in turn. While a request waits for an entry, a new request adds no sector
that is not already pending to an active entry. It waits with the requests that wait for an
entry instead, and when its turn comes, its replay adds the sector even if other requests
still wait. Each such turn extends one entry by at most one sector request, so new sectors
cannot keep an active entry from retiring. While a request waits for a way of its set, because every way holds a line with an
outstanding miss, the requests that need an MSHR entry in that set after it has parked wait
behind it, whether they need a new entry or a merge into an active one. The ways freed in
the set go to the waiting requests one at a time, taking the ports in turn and the oldest
request of a port first. A request that waited for an entry and is woken by a freed one
still waits behind the requests that wait for a way of its set.

Reset and initialization
------------------------

The block has one clock domain and one reset, so a reset always resets the whole block.
``rst_n`` is asserted asynchronously, and its deassertion is synchronized inside the
block. Initialization then clears the bias table in 256 cycles.

While ``rst_n`` is low and during initialization no port accepts a transfer:
``eng_req_ready``, ``host_rsp_ready``, ``host_snp_ready``, ``axi_r_ready``,
``axi_b_ready`` and ``apb_pready`` are low, and every valid output and ``irq`` are low.
The one exception is an APB read of STATUS, which completes during initialization and
returns ``init_done`` = 0. Other APB transfers started during initialization wait and
complete after it. The ports start accepting no sooner than 256 and no later than 260
cycles after the first rising clock edge at which ``rst_n`` is high.

A reset loses everything in flight: engine requests, host transactions and AXI
transactions. The host and memory models are reset with the block, and a reset of the
host or of device memory alone, while the block runs, is not supported. After a reset
every sector is invalid, every counter and status bit is zero, the registers hold their
reset values and every page is in host bias. The contents of the arrays before the reset
do not matter. A request presented in the first cycle after initialization is accepted
in that cycle and served normally, as a miss.

Registers
---------

Registers are 32 bits wide on APB4 with a 12-bit byte address. ``apb_paddr``\ [1:0] is
ignored. A transfer completes in its access phase without wait states once
initialization is done. An access to an unmapped address completes with ``apb_pslverr``
and reads zero. Writes to read-only registers and to read-only fields are ignored, and
write-only registers read zero. Fields not listed read zero.

.. list-table::
   :header-rows: 1
   :widths: 10 18 9 11 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x424B4301
     - block identification
   * - 0x004
     - AGENT
     - RO
     - ``AGENT_ID``
     - [3:0] agent id
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] init_done, [1] maint_busy, [2] flip_busy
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
     - MAINT_START_LO
     - RW
     - 0
     - [31:8] first line, address bits 31:8
   * - 0x024
     - MAINT_START_HI
     - RW
     - 0
     - [15:0] first line, address bits 47:32
   * - 0x028
     - MAINT_END_LO
     - RW
     - 0
     - [31:8] last line, address bits 31:8
   * - 0x02C
     - MAINT_END_HI
     - RW
     - 0
     - [15:0] last line, address bits 47:32
   * - 0x030
     - MAINT_CMD
     - WO
     - 0
     - [0] flush, [1] invalidate
   * - 0x034
     - MAINT_STATUS
     - RO, W1C
     - 0
     - [0] busy (RO), [1] done (W1C), [2] refused (W1C)
   * - 0x040
     - FLIP_PAGE
     - RW
     - 0
     - [15:0] page index inside the window
   * - 0x044
     - FLIP_CMD
     - WO
     - 0
     - [0] go, [1] direction (1 to device bias, 0 to host bias)
   * - 0x048
     - FLIP_STATUS
     - RO, W1C
     - 0
     - [0] busy (RO), [1] done (W1C), [2] refused (W1C)
   * - 0x050
     - ERR_STATUS
     - W1C
     - 0
     - [10:1] bit *n* set when an error of code *n* occurred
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
     - [0] error, [1] maintenance done, [2] flip done, [3] flip refused
   * - 0x064
     - IRQ_STATUS
     - W1C
     - 0
     - same bits as IRQ_ENABLE
   * - 0x100 + 8\ *i*
     - CNT_LO(\ *i*)
     - RO
     - 0
     - counter *i* bits 31:0
   * - 0x104 + 8\ *i*
     - CNT_HI(\ *i*)
     - RO
     - 0
     - counter *i* bits 63:32, as snapshot

Side effects and rules:

* MAINT_CMD starts flush or invalidate of the range when exactly one of its two bits is
  set. A write with both bits set completes with ``apb_pslverr`` and has no effect. A
  write with neither bit set has no effect. A command while busy is ignored and sets
  MAINT_STATUS.refused. MAINT_STATUS.done is set when the command completes. Busy clears
  one cycle before done is set, so MAINT_STATUS (and STATUS.maint_busy) can read neither
  busy nor done for one cycle, and software polls done.
* Writes to MAINT_START_LO/HI and MAINT_END_LO/HI are ignored while maintenance is busy.
* FLIP_CMD with ``go`` set starts a flip of the page in FLIP_PAGE, which is copied when
  the command is accepted. A write with ``go`` clear has no effect.
* ERR_ADDR holds the address recorded for the first error that occurred while ERR_STATUS
  was zero. If several errors occur in that cycle, the address of one of them is
  recorded. Clearing ERR_STATUS leaves ERR_ADDR as it is until the next error that occurs
  while ERR_STATUS is zero. An error in the same cycle as a write that clears ERR_STATUS
  is recorded after the clear.
* ERR_COUNT counts every recorded error, including several in one cycle, and stops at
  0xFFFFFFFF. Errors are also counted in counter 11.
* A write that clears a bit of IRQ_STATUS, MAINT_STATUS.done or FLIP_STATUS.done in the
  cycle in which its event sets it leaves the bit set.
* IRQ_STATUS bits are set by their events whatever IRQ_ENABLE holds. ``irq`` is high
  while any bit of IRQ_STATUS AND IRQ_ENABLE is set. Bit 0 is set by every recorded
  error.
* Reading CNT_LO(\ *i*) returns bits 31:0 of counter *i* and copies its bits 63:32 into
  the snapshot of that counter, which CNT_HI(\ *i*) returns. Reading CNT_LO(\ *i*) and
  then CNT_HI(\ *i*) therefore gives a consistent 64-bit value. Counters only reset and
  wrap at 2\ :sup:`64`.

.. list-table:: Counters
   :header-rows: 1
   :widths: 6 22 72

   * - *i*
     - Name
     - Counts
   * - 0
     - hits
     - sectors of engine requests served from the cache by a pass through a tag pipe,
       replays included
   * - 1
     - misses
     - sectors requested by read-shared or read-own, or read from device memory
   * - 2
     - host fills
     - sectors installed from grants with status OK, no-data upgrades excluded, and
       sectors granted without data to an upgrade with ``nodata`` = 0, which the agent
       still holds
   * - 3
     - memory fills
     - sectors installed from R beats with response OKAY
   * - 4
     - host write-backs
     - sectors sent in write-back messages
   * - 5
     - memory write-backs
     - dirty sectors sent on W
   * - 6
     - upgrades
     - sectors requested by upgrades with data (``nodata`` = 0)
   * - 7
     - snoops
     - snoops received
   * - 8
     - snoop data
     - sectors returned with data in snoop responses
   * - 9
     - victim hits
     - sectors that a snoop or an engine request found in the victim buffer or the
       write-back tracker
   * - 10
     - flips
     - completed flips that changed a bias bit
   * - 11
     - errors
     - recorded errors

Performance
-----------

The targets below hold for one instance of the default configuration at 533 MHz. Each
is measured in the top-level testbench over the stated window, with the response and
host ready inputs held high unless stated otherwise.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Measure
     - Target
     - Traffic and what is counted
   * - read-hit latency
     - 5 cycles
     - A single read of a present sector on an idle block. Cycles from the request
       handshake to the first response beat valid.
   * - random read hits
     - at least 1.7 requests per cycle
     - Four ports issue back-to-back single-sector reads (64 bytes, sector aligned) to
       random sectors of a warmed footprint that fits in the cache. Requests completed
       (beats with ``last``) in 20,000 cycles, divided by 20,000.
   * - full-line streaming reads
     - at least 3.4 sectors per cycle
     - Four ports issue back-to-back 256-byte reads of present lines. Response beats in
       20,000 cycles, divided by 20,000.
   * - host-bias misses
     - at least 0.45 sectors per cycle
     - Four ports issue single-sector reads of lines never used before, the host answers
       every request 200 cycles after accepting it and accepts every flit at once.
       Sectors installed from grants in 20,000 cycles after the first 1,000, divided by
       20,000.
   * - device-bias misses
     - at least 0.9 sectors per cycle
     - The same in device-bias pages, with a memory that returns the first R beat 120
       cycles after AR and one beat per cycle. Sectors installed from R beats.
   * - scatter-add link data
     - at most 70.4 bytes per stored sector in each direction
     - Four ports issue one-sector FP32 adds, each to a line not present, after the cache
       is full of the workload's own dirty lines. Data payload bytes (32 per data flit)
       on the response channel, and separately on the request and snoop-response
       channels together, divided by the adds completed. Headers and data-less messages
       are not counted. The total of both directions is reported too.
   * - snoop to a clean sector
     - at most 24 cycles idle, 64 cycles at full load
     - Cycles from the first cycle a snoop is valid on ``host_snp`` to the cycle its
       response is valid on ``host_srsp``. Full load is any engine traffic the ports
       accept, including full-line streaming reads on all four ports and a burst of
       fills to one bank.

The scatter-add target is 1.1 x 64 bytes, read per link direction. Every stored sector
needs its old value in (a 64-byte read-own grant) and its result out (a 64-byte
write-back), so the total of both directions cannot be below 128 bytes with this message
set.

Snoop latency
~~~~~~~~~~~~~

A snoop to a clean sector meets the bound above in every traffic pattern, with up to 8
snoops outstanding (see `Host obligations`_) and all of them to the lines of one tag pipe
(``line``\ [0]), because snoops have the highest priority in the tag pipes and on the
snoop-response channel, and a response without data waits for at most one response with data
(8 flits) once its snoop has been looked up. A snoop that finds its bank slot booked claims a later slot that no other
operation and no fill may take. Once such a claim has been placed while two or more snoops
wait for one tag pipe, the banks of the waiting snoops are held from engine requests,
replays, captures and fills, so the queued snoops are served back to back. Snoops that arrive
within 16 cycles of the start of a hold join it. The hold ends when each of its snoops has
been looked up, and no new hold starts for the next 16 cycles, so a host that keeps snoops
waiting cannot hold the banks for good. A fill that meets a claim or a held bank waits in the
fill path, which can hold ``host_rsp_ready`` and ``axi_r_ready`` low for that time.
