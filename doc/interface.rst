=========================
Kithara-LLC interface
=========================

Kithara-LLC is a shared, inclusive last-level cache with 64-byte lines. It is
built from ``NUM_SLICES`` identical slices. Each slice holds ``NUM_SETS`` sets
of ``NUM_WAYS`` ways, keeps the directory of its lines in the tag entries, owns
64 transaction trackers and drives its own AXI4 master toward memory. Up to 16
cores connect through a credit-based core port. A device master reaches the
cache through an AXI4 stash slave, and software reaches the configuration,
counters and error logs through an APB slave.

This document gives everything that can be observed at the ports and
registers of ``kl_llc``. You can build a core model, a memory model, a
reference model and the tests from it without reading the RTL. Where two
requests can meet on one address or resource, the outcome is given, or the
order is stated to be free.

Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 20 25 15 40

   * - Parameter
     - Legal values
     - Default
     - Meaning
   * - ``NUM_SLICES``
     - 1, 2, 4, 8
     - 8
     - Slices, one memory master each
   * - ``NUM_SETS``
     - power of two, 64 to 2048
     - 2048
     - Sets per slice
   * - ``NUM_WAYS``
     - 8, 16
     - 16
     - Ways per set
   * - ``NUM_CORES``
     - 4, 8, 16
     - 16
     - Core ports

Derived widths are ``SB = log2(NUM_SLICES)``, ``XB = log2(NUM_SETS)`` and
``WB = log2(NUM_WAYS)``. The default build holds 16 MiB in eight 2 MiB slices.
Field widths and layouts are given by the include files ``kl_params.vh``,
``kl_msg.vh`` and ``kl_regmap.vh`` under ``rtl/include``. The core-port flit
layouts do not depend on the build, so one core model serves every size.

Clock and reset
===============

The block has one clock, ``clk``, with a target frequency of 384 MHz, and one
active-low asynchronous reset, ``rst_n``. Every port is sampled on the rising
edge of ``clk``. The reset is synchronized inside the block on its
deassertion. What reset does to each port, and when each port starts to
accept transfers, is given under Reset and initialization.

Addresses and slice hashing
===========================

Physical addresses (PA) are 44 bits. A line address is ``PA[43:6]`` (38 bits),
and every message and burst refers to whole, line-aligned lines. The home slice
of a line, its set and its tag are:

* slice = ``PA[6 +: SB]`` XOR the XOR-fold of ``PA[43:6+SB]`` in ``SB``-bit
  chunks, taken from the least significant chunk upward, with the last chunk
  zero-extended
* set = ``PA[6+SB +: XB]``
* tag = ``PA[43:6+SB+XB]``

With one slice the slice number is always 0 and the set starts at ``PA[6]``.
The fold only uses bits that the slice keeps in its set index and tag, so a
slice rebuilds the full line address of any line it holds as
``{tag, set, s XOR fold}`` where ``s`` is its own number. Every line address
that the block sends (snoops, memory bursts, error log) is rebuilt this way.
Every aligned group of ``NUM_SLICES`` consecutive lines maps one line to each
slice.

.. list-table:: Hash examples
   :header-rows: 1

   * - PA
     - 8 slices, 2048 sets
     - 4 slices, 256 sets
     - 1 slice, 64 sets
   * - ``0x000_0000_0040``
     - slice 1, set 0, tag 0x0
     - slice 1, set 0, tag 0x0
     - slice 0, set 1, tag 0x0
   * - ``0x123_4567_8940``
     - slice 5, set 964, tag 0x123456
     - slice 0, set 137, tag 0x1234567
     - slice 0, set 37, tag 0x12345678
   * - ``0xABC_DEF0_1240``
     - slice 6, set 9, tag 0xABCDEF
     - slice 3, set 18, tag 0xABCDEF0
     - slice 0, set 9, tag 0xABCDEF01

Ports
=====

Every vector that serves one core or one slice is flattened. Core ``c`` uses
bits ``[c*W +: W]`` of a core-port vector and slice ``s`` uses bits
``[s*W +: W]`` of a memory-master vector, where ``W`` is the width of one
field. Flit widths are ``REQ_W`` (50), ``URSP_W`` (12), ``UDAT_W`` (266),
``SNP_W`` (48), ``DRSP_W`` (16) and ``DDAT_W`` (273).

.. list-table:: Clock, reset and interrupt
   :header-rows: 1
   :widths: 25 10 20 45

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high

.. list-table:: Core ports
   :header-rows: 1
   :widths: 25 10 25 40

   * - Port
     - Dir
     - Width
     - Description
   * - ``core_req_valid``
     - in
     - ``NUM_CORES``
     - REQ up flit valid
   * - ``core_req_flit``
     - in
     - ``NUM_CORES*REQ_W``
     - REQ up flit
   * - ``core_req_credit``
     - out
     - ``NUM_CORES``
     - REQ up credit return
   * - ``core_ursp_valid``
     - in
     - ``NUM_CORES``
     - RSP up flit valid
   * - ``core_ursp_flit``
     - in
     - ``NUM_CORES*URSP_W``
     - RSP up flit
   * - ``core_ursp_credit``
     - out
     - ``NUM_CORES``
     - RSP up credit return
   * - ``core_udat_valid``
     - in
     - ``NUM_CORES``
     - DAT up flit valid
   * - ``core_udat_flit``
     - in
     - ``NUM_CORES*UDAT_W``
     - DAT up flit
   * - ``core_udat_credit``
     - out
     - ``NUM_CORES``
     - DAT up credit return
   * - ``core_snp_valid``
     - out
     - ``NUM_CORES``
     - SNP down flit valid
   * - ``core_snp_flit``
     - out
     - ``NUM_CORES*SNP_W``
     - SNP down flit
   * - ``core_snp_credit``
     - in
     - ``NUM_CORES``
     - SNP down credit return
   * - ``core_drsp_valid``
     - out
     - ``NUM_CORES``
     - RSP down flit valid
   * - ``core_drsp_flit``
     - out
     - ``NUM_CORES*DRSP_W``
     - RSP down flit
   * - ``core_drsp_credit``
     - in
     - ``NUM_CORES``
     - RSP down credit return
   * - ``core_ddat_valid``
     - out
     - ``NUM_CORES``
     - DAT down flit valid
   * - ``core_ddat_flit``
     - out
     - ``NUM_CORES*DDAT_W``
     - DAT down flit
   * - ``core_ddat_credit``
     - in
     - ``NUM_CORES``
     - DAT down credit return

.. list-table:: Memory masters (AXI4, one per slice)
   :header-rows: 1
   :widths: 25 10 25 40

   * - Port
     - Dir
     - Width
     - Description
   * - ``mem_arvalid``
     - out
     - ``NUM_SLICES``
     - Read address valid
   * - ``mem_arready``
     - in
     - ``NUM_SLICES``
     - Read address ready
   * - ``mem_arid``
     - out
     - ``NUM_SLICES*6``
     - Read ID (tracker index)
   * - ``mem_araddr``
     - out
     - ``NUM_SLICES*44``
     - Read address, line-aligned
   * - ``mem_arlen``
     - out
     - ``NUM_SLICES*8``
     - Always 1 (two beats)
   * - ``mem_arsize``
     - out
     - ``NUM_SLICES*3``
     - Always 5 (32 bytes)
   * - ``mem_arburst``
     - out
     - ``NUM_SLICES*2``
     - Always 1 (INCR)
   * - ``mem_rvalid``
     - in
     - ``NUM_SLICES``
     - Read data valid
   * - ``mem_rready``
     - out
     - ``NUM_SLICES``
     - High once out of reset
   * - ``mem_rid``
     - in
     - ``NUM_SLICES*6``
     - Read data ID
   * - ``mem_rdata``
     - in
     - ``NUM_SLICES*256``
     - Read data
   * - ``mem_rresp``
     - in
     - ``NUM_SLICES*2``
     - Read response
   * - ``mem_rlast``
     - in
     - ``NUM_SLICES``
     - Last read beat
   * - ``mem_awvalid``
     - out
     - ``NUM_SLICES``
     - Write address valid
   * - ``mem_awready``
     - in
     - ``NUM_SLICES``
     - Write address ready
   * - ``mem_awid``
     - out
     - ``NUM_SLICES*6``
     - Write ID (eviction-buffer index)
   * - ``mem_awaddr``
     - out
     - ``NUM_SLICES*44``
     - Write address, line-aligned
   * - ``mem_awlen``
     - out
     - ``NUM_SLICES*8``
     - Always 1 (two beats)
   * - ``mem_awsize``
     - out
     - ``NUM_SLICES*3``
     - Always 5 (32 bytes)
   * - ``mem_awburst``
     - out
     - ``NUM_SLICES*2``
     - Always 1 (INCR)
   * - ``mem_wvalid``
     - out
     - ``NUM_SLICES``
     - Write data valid
   * - ``mem_wready``
     - in
     - ``NUM_SLICES``
     - Write data ready
   * - ``mem_wdata``
     - out
     - ``NUM_SLICES*256``
     - Write data
   * - ``mem_wstrb``
     - out
     - ``NUM_SLICES*32``
     - Write strobes
   * - ``mem_wlast``
     - out
     - ``NUM_SLICES``
     - Last write beat
   * - ``mem_bvalid``
     - in
     - ``NUM_SLICES``
     - Write response valid
   * - ``mem_bready``
     - out
     - ``NUM_SLICES``
     - High once out of reset
   * - ``mem_bid``
     - in
     - ``NUM_SLICES*6``
     - Write response ID
   * - ``mem_bresp``
     - in
     - ``NUM_SLICES*2``
     - Write response

.. list-table:: Stash slave (AXI4)
   :header-rows: 1
   :widths: 25 10 25 40

   * - Port
     - Dir
     - Width
     - Description
   * - ``stash_awvalid``, ``stash_awready``
     - in, out
     - 1, 1
     - Write address handshake
   * - ``stash_awid``
     - in
     - 8
     - Write ID
   * - ``stash_awaddr``
     - in
     - 44
     - Write address
   * - ``stash_awlen``
     - in
     - 8
     - Burst length minus one
   * - ``stash_awsize``
     - in
     - 3
     - Must be 5
   * - ``stash_awburst``
     - in
     - 2
     - INCR or WRAP
   * - ``stash_awuser``
     - in
     - 1
     - Stash hint
   * - ``stash_wvalid``, ``stash_wready``
     - in, out
     - 1, 1
     - Write data handshake
   * - ``stash_wdata``
     - in
     - 256
     - Write data
   * - ``stash_wstrb``
     - in
     - 32
     - Write strobes
   * - ``stash_wlast``
     - in
     - 1
     - Last write beat
   * - ``stash_bvalid``, ``stash_bready``
     - out, in
     - 1, 1
     - Write response handshake
   * - ``stash_bid``
     - out
     - 8
     - Write response ID
   * - ``stash_bresp``
     - out
     - 2
     - Write response
   * - ``stash_arvalid``, ``stash_arready``
     - in, out
     - 1, 1
     - Read address handshake
   * - ``stash_arid``
     - in
     - 8
     - Read ID
   * - ``stash_araddr``
     - in
     - 44
     - Read address
   * - ``stash_arlen``
     - in
     - 8
     - Burst length minus one
   * - ``stash_arsize``
     - in
     - 3
     - Must be 5
   * - ``stash_arburst``
     - in
     - 2
     - INCR or WRAP
   * - ``stash_rvalid``, ``stash_rready``
     - out, in
     - 1, 1
     - Read data handshake
   * - ``stash_rid``
     - out
     - 8
     - Read ID
   * - ``stash_rdata``
     - out
     - 256
     - Read data
   * - ``stash_rresp``
     - out
     - 2
     - Read response
   * - ``stash_rlast``
     - out
     - 1
     - Last read beat

.. list-table:: Register slave (APB4)
   :header-rows: 1
   :widths: 25 10 25 40

   * - Port
     - Dir
     - Width
     - Description
   * - ``apb_psel``
     - in
     - 1
     - Select
   * - ``apb_penable``
     - in
     - 1
     - Access phase
   * - ``apb_pwrite``
     - in
     - 1
     - Write
   * - ``apb_paddr``
     - in
     - 16
     - Byte address
   * - ``apb_pwdata``
     - in
     - 32
     - Write data
   * - ``apb_pstrb``
     - in
     - 4
     - Ignored
   * - ``apb_pprot``
     - in
     - 3
     - Ignored
   * - ``apb_pready``
     - out
     - 1
     - Ready
   * - ``apb_prdata``
     - out
     - 32
     - Read data
   * - ``apb_pslverr``
     - out
     - 1
     - Error response

Core port
=========

Each core has its own port with six channels. Three go up from the core to the
block and three go down from the block to the core. Every channel carries one
flit per cycle at most, with a valid bit and no ready. Flow control is by
credits only.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Channel
     - Direction
     - Messages
   * - REQ up
     - core to block
     - ``RD_SHARED``, ``RD_UNIQUE``, ``UPGRADE``, ``WRITEBACK``, ``EVICT``
   * - RSP up
     - core to block
     - ``SNP_RESP``, ``COMP_ACK``
   * - DAT up
     - core to block
     - Write-back data and snoop data, two beats per line
   * - SNP down
     - block to core
     - ``SNP_SHARED``, ``SNP_INV``
   * - RSP down
     - block to core
     - ``COMP``, ``WB_GO``, ``WB_STALE``
   * - DAT down
     - block to core
     - ``DATA_S``, ``DATA_E``, two beats per line

Credits
-------

A sender keeps one credit counter per channel. The counter is 0 after reset.
It increments for every cycle in which the receiver drives the channel's
credit output high, and decrements for every flit sent. A credit pulse in
cycle *t* can be used for a flit in cycle *t+1*. A sender drives valid only
while its counter is above zero, and the receiver must take every such flit in
the cycle it is valid. A credit pulse is one cycle wide and returns one flit
buffer, so a burst of credits appears as one pulse per cycle over several
cycles.

Each receiver returns its initial credits as pulses after its own reset. The
block returns ``CREDITS_REQ`` (4), ``CREDITS_URSP`` (4) and ``CREDITS_UDAT``
(8) credits to every core, and only once its reset and the initialization
sweep are done. A core returns its own initial credits for SNP down, RSP down
and DAT down after its reset. It must return at least 1, 1 and 2 of them, and
at most 15 per channel. After that, every receiver returns one credit per flit
buffer it frees.

The block has no timeout on credits. A core that holds back SNP down, RSP down
or DAT down credits stalls the work of every tracker that waits on it.

Lines and beats
---------------

A line travels as two data flits on one channel. Beat 0 carries bytes 0 to 31
and beat 1 carries bytes 32 to 63, with byte 0 in data bits ``[7:0]``. Beat 0
is always sent first, and the two beats of a line are consecutive flits on
that channel. They need not be in consecutive cycles, but no flit of another
line comes between them. Every field other than the beat number and the data
is the same in both beats.

Message formats
---------------

Fields are listed from the least significant bit. Opcodes and widths are
named in ``kl_msg.vh``. A reserved or unused bit is driven to 0 by the sender
and ignored by the receiver.

.. list-table:: REQ up (``REQ_W`` = 50)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - op
     - ``[2:0]``
     - ``REQ_RD_SHARED`` 0, ``REQ_RD_UNIQUE`` 1, ``REQ_UPGRADE`` 2,
       ``REQ_WRITEBACK`` 3, ``REQ_EVICT`` 4, values 5 to 7 reserved
   * - rid
     - ``[7:3]``
     - Request ID, chosen by the core
   * - cls
     - ``[11:8]``
     - Class of service, 0 to 15
   * - line
     - ``[49:12]``
     - Line address ``PA[43:6]``

.. list-table:: RSP up (``URSP_W`` = 12)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - op
     - ``[0]``
     - ``URSP_SNP_RESP`` 0, ``URSP_COMP_ACK`` 1
   * - slice
     - ``[3:1]``
     - Slice ID, copied from the snoop or the response being answered
   * - trk
     - ``[9:4]``
     - Tracker ID, copied likewise
   * - shared
     - ``[10]``
     - ``SNP_RESP`` only. The core keeps the line in S
   * - data
     - ``[11]``
     - ``SNP_RESP`` only. A line of data follows on DAT up

.. list-table:: DAT up (``UDAT_W`` = 266)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - beat
     - ``[0]``
     - 0 for bytes 0 to 31, 1 for bytes 32 to 63
   * - slice
     - ``[3:1]``
     - Slice ID of the snoop or the ``WB_GO``
   * - trk
     - ``[9:4]``
     - Tracker ID of the snoop or the ``WB_GO``
   * - data
     - ``[265:10]``
     - 32 bytes

.. list-table:: SNP down (``SNP_W`` = 48)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - op
     - ``[0]``
     - ``SNP_SHARED`` 0, ``SNP_INV`` 1
   * - slice
     - ``[3:1]``
     - Slice ID of the snooping tracker
   * - trk
     - ``[9:4]``
     - Tracker ID of the snooping tracker
   * - line
     - ``[47:10]``
     - Line address

.. list-table:: RSP down (``DRSP_W`` = 16)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - op
     - ``[1:0]``
     - ``DRSP_COMP`` 0, ``DRSP_WB_GO`` 1, ``DRSP_WB_STALE`` 2, value 3 is
       never sent
   * - rid
     - ``[6:2]``
     - Request ID of the request being answered
   * - slice
     - ``[9:7]``
     - Slice ID of the tracker
   * - trk
     - ``[15:10]``
     - Tracker ID

.. list-table:: DAT down (``DDAT_W`` = 273)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - op
     - ``[0]``
     - ``DDAT_DATA_S`` 0, ``DDAT_DATA_E`` 1
   * - err
     - ``[1]``
     - Error flag. The data must not be installed
   * - beat
     - ``[2]``
     - 0 for bytes 0 to 31, 1 for bytes 32 to 63
   * - rid
     - ``[7:3]``
     - Request ID of the request being answered
   * - slice
     - ``[10:8]``
     - Slice ID of the tracker
   * - trk
     - ``[16:11]``
     - Tracker ID
   * - data
     - ``[272:17]``
     - 32 bytes

The block sets the error flag on both beats of a line or on neither. A core
model should still treat a line as bad when either beat has the flag.

Sinking rules
-------------

The channels are kept from deadlocking each other by these rules:

* The block always sinks RSP up and DAT up. A tracker owns buffer space for
  every snoop response and every line of data that it has asked for, and the
  block drains these channels without waiting on any other channel.
* A core always sinks RSP down and DAT down. It reserves space for the answer
  when it sends a request.
* A core always answers every snoop, whatever it has outstanding. The answer
  must never wait for a response, a data line or a credit on REQ up.
* Only REQ up may wait for tracker space inside the block.

A core therefore needs RSP up and DAT up credits to answer a snoop. The block
returns them independently of any request, so this never closes a loop.

Core states and requests
------------------------

A core keeps every line in one of the MESI states. It may move a line from E
to M by storing to it, and from E or S to I silently at any time. The table
gives what a core may send and what it gets back.

.. list-table::
   :header-rows: 1
   :widths: 16 14 35 35

   * - Request
     - Core state
     - Answer
     - Core afterwards
   * - ``RD_SHARED``
     - I
     - ``DATA_S`` or ``DATA_E``, then the core sends ``COMP_ACK``
     - S or E
   * - ``RD_UNIQUE``
     - I
     - ``DATA_E``, then ``COMP_ACK``
     - E
   * - ``UPGRADE``
     - S
     - ``COMP`` or ``DATA_E``, then ``COMP_ACK``
     - E
   * - ``WRITEBACK``
     - M, moved to the write-back buffer when sent
     - ``WB_GO``, then the core sends the line on DAT up, or ``WB_STALE``
     - I
   * - ``EVICT``
     - E or S, moved to I when sent
     - None
     - I

The block answers ``RD_SHARED`` with ``DATA_E`` when no core other than the
requester holds the line once any snoop it needed is answered, and with
``DATA_S`` otherwise. A read that misses always gets ``DATA_E``.

``UPGRADE`` gets ``COMP`` when the directory still records the requester as
a holder of the line when the upgrade is looked up. Otherwise the requester
lost its copy to a snoop while the upgrade was on its way, and the upgrade is
served as ``RD_UNIQUE`` with ``DATA_E``. A core must therefore always be
ready to take data for an ``UPGRADE``, and it installs that data in E,
replacing whatever it had.

Every ``DATA_S``, ``DATA_E`` and ``COMP`` is answered by exactly one
``COMP_ACK``, which carries the slice and tracker IDs of the answer. The core
sends it once it has installed the line, and the line stays locked in the
block until it arrives. No snoop of that line reaches the core between the
answer and its ``COMP_ACK``.

When a ``DATA_S`` or ``DATA_E`` has the error flag set, the core installs
nothing and the line stays in I. The core still sends ``COMP_ACK``. This
applies to an ``UPGRADE`` answered with data too, so the core ends in I and
its old shared copy is gone.

A ``WRITEBACK`` is sent when a core gives up a line in M. The core moves the
line to its write-back buffer and answers snoops from there until the
write-back ends. ``WB_GO`` means the block takes the data. The core sends the
two beats on DAT up with the slice and tracker IDs of the ``WB_GO`` and then
frees its buffer. ``WB_STALE`` means a snoop has already taken the data, and
the core frees its buffer without sending anything. No ``COMP_ACK`` follows
either answer.

An ``EVICT`` is a hint that a clean line (E or S) was dropped. It gets no
answer. A core may also drop clean lines without telling the block. The
core-valid vector in the directory is therefore a superset of the cores that
hold a line, and a core may get a snoop for a line it no longer holds.

The block ignores the requester's own bit in the core-valid vector for
``RD_SHARED`` and ``RD_UNIQUE``. A core that sends a read holds no copy, so
the block never snoops the requester of a read.

Snoops
------

A snoop asks a core to give up write permission (``SNP_SHARED``) or its copy
(``SNP_INV``). The core answers with one ``SNP_RESP`` on RSP up and, when the
data bit is set, one line on DAT up. Both carry the slice and tracker IDs of
the snoop. The data may arrive before or after the ``SNP_RESP``.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 32

   * - Snoop
     - Core state
     - shared
     - data
     - Core afterwards
   * - ``SNP_SHARED``
     - M
     - 1
     - 1
     - S
   * - ``SNP_SHARED``
     - E or S
     - 1
     - 0
     - S
   * - ``SNP_SHARED``
     - I
     - 0
     - 0
     - I
   * - ``SNP_INV``
     - M
     - 0
     - 1
     - I
   * - ``SNP_INV``
     - E or S
     - 0
     - 0
     - I
   * - ``SNP_INV``
     - I
     - 0
     - 0
     - I
   * - either
     - line in the write-back buffer
     - 0
     - 1
     - I, and the ``WRITEBACK`` then gets ``WB_STALE``
   * - either
     - I, read of the line outstanding
     - 0
     - 0
     - I, still waiting for its data

A core in S with an ``UPGRADE`` outstanding answers from its S state. When the
snoop was an ``SNP_INV``, the core is in I when the upgrade is answered, and
the answer is ``DATA_E``.

The block has at most one snoop of a given line outstanding at a core at a
time, and it sends no snoop of a line to a core while that core owes it a
``COMP_ACK`` for the line. Snoops of different lines may be answered in any
order.

Rules for a core
----------------

A core model must keep these rules. A test that breaks one is not valid.

* It sends a flit on a channel only while it holds a credit for that channel.
* It has at most one outstanding request per line. A read or upgrade is
  outstanding until its ``COMP_ACK`` is sent. A ``WRITEBACK`` is outstanding
  until its ``WB_GO`` data is sent or its ``WB_STALE`` has arrived.
* Request IDs are unique among the core's outstanding requests.
* It sends ``RD_SHARED`` and ``RD_UNIQUE`` from I, ``UPGRADE`` from S,
  ``WRITEBACK`` from M and ``EVICT`` from E or S.
* It sends each ``COMP_ACK`` after it has installed the line, or at once when
  the error flag is set.
* It answers every snoop as the snoop table says, without waiting on REQ up
  or on any answer from the block.
* It sinks every flit on RSP down and DAT down.

The requests of one core to one slice are looked up in the order the core
sent them. Requests to different slices, and requests of different cores,
have no order.

Unexpected messages
-------------------

The block logs a protocol error in the slice's error log, drops the flit and
returns its credit in these cases:

* a REQ up flit with a reserved opcode (5 to 7)
* a ``COMP_ACK`` that no tracker expects from that core, because the tracker
  is idle, has not sent an answer to that core or already has the
  ``COMP_ACK``
* a ``SNP_RESP`` that no tracker expects from that core
* a DAT up beat that no tracker expects from that core, or a beat 1 that does
  not follow a beat 0 of the same tracker
* an RSP up or DAT up flit whose slice ID is not below ``NUM_SLICES``

The slice named by the flit logs it. A REQ up flit with a reserved opcode and
a flit with an out-of-range slice ID are logged by slice 0. Nothing else
changes, and no tracker state is touched.
