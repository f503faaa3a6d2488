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
field. Flit widths are ``REQ_W`` (50), ``URSP_W`` (12), ``UDAT_W`` (267),
``SNP_W`` (48), ``DRSP_W`` (16) and ``DDAT_W`` (274).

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
     - ``RD_SHARED``, ``RD_UNIQUE``, ``UPGRADE``, ``WRITEBACK``, ``EVICT``,
       ``ATOMIC``
   * - RSP up
     - core to block
     - ``SNP_RESP``, ``COMP_ACK``
   * - DAT up
     - core to block
     - Write-back data and snoop data, two beats per line. ``AT_DATA``, one
       beat
   * - SNP down
     - block to core
     - ``SNP_SHARED``, ``SNP_INV``
   * - RSP down
     - block to core
     - ``COMP``, ``WB_GO``, ``WB_STALE``, ``AT_GO``
   * - DAT down
     - block to core
     - ``DATA_S``, ``DATA_E``, ``DATA_AT``, two beats per line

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
sweep are done. The block counts credit pulses from the third rising edge of
``clk`` at which ``rst_n`` is sampled high, when its synchronized reset has
been released, and ignores any pulse sampled earlier. A core returns its own
initial credits for SNP down, RSP down and DAT down from that edge on. It
must return at least 1, 1 and 2 of them, and at most 15 per channel. After
that, every receiver returns one credit per flit buffer it frees.

The block has no timeout on credits. A core that holds back SNP down, RSP down
or DAT down credits stalls the work of every tracker that waits on it.

Lines and beats
---------------

A line travels as two data flits on one channel. Beat 0 carries bytes 0 to 31
and beat 1 carries bytes 32 to 63, with byte 0 in data bits ``[7:0]``. Beat 0
is always sent first, and the two beats of a line are consecutive flits on
that channel. They need not be in consecutive cycles, but no flit of another
line comes between them. Every field other than the beat number and the data
is the same in both beats. ``AT_DATA`` is a single flit with beat number 0,
and it never comes between the two beats of a line.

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
       ``REQ_WRITEBACK`` 3, ``REQ_EVICT`` 4, ``REQ_ATOMIC`` 5, values 6
       and 7 reserved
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

.. list-table:: DAT up (``UDAT_W`` = 267)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - beat
     - ``[0]``
     - 0 for bytes 0 to 31, 1 for bytes 32 to 63. Always 0 in ``AT_DATA``
   * - kind
     - ``[1]``
     - ``UDAT_KIND_LINE`` 0 for a beat of write-back or snoop data,
       ``UDAT_KIND_AT`` 1 for ``AT_DATA``
   * - slice
     - ``[4:2]``
     - Slice ID of the snoop, the ``WB_GO`` or the ``AT_GO``
   * - trk
     - ``[10:5]``
     - Tracker ID of the snoop, the ``WB_GO`` or the ``AT_GO``
   * - data
     - ``[266:11]``
     - 32 bytes, or the ``AT_DATA`` payload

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
     - ``DRSP_COMP`` 0, ``DRSP_WB_GO`` 1, ``DRSP_WB_STALE`` 2,
       ``DRSP_AT_GO`` 3
   * - rid
     - ``[6:2]``
     - Request ID of the request being answered
   * - slice
     - ``[9:7]``
     - Slice ID of the tracker
   * - trk
     - ``[15:10]``
     - Tracker ID

.. list-table:: DAT down (``DDAT_W`` = 274)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - op
     - ``[1:0]``
     - ``DDAT_DATA_S`` 0, ``DDAT_DATA_E`` 1, ``DDAT_DATA_AT`` 2, value 3
       is never sent
   * - err
     - ``[2]``
     - Error flag. The data must not be installed, and for ``DATA_AT`` the
       operation was not performed
   * - beat
     - ``[3]``
     - 0 for bytes 0 to 31, 1 for bytes 32 to 63
   * - rid
     - ``[8:4]``
     - Request ID of the request being answered
   * - slice
     - ``[11:9]``
     - Slice ID of the tracker
   * - trk
     - ``[17:12]``
     - Tracker ID
   * - data
     - ``[273:18]``
     - 32 bytes

The block sets the error flag on both beats of a line or on neither. A core
model should still treat a line as bad when either beat has the flag.

.. list-table:: ``AT_DATA`` payload, in the data field of DAT up (``AT_W`` = 140)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - operand
     - ``[63:0]``
     - Operand, or the swap value of ``CAS``, in its low ``size`` bytes.
       Higher bytes are ignored
   * - compare
     - ``[127:64]``
     - Compare value of ``CAS`` in its low ``size`` bytes, ignored by every
       other operation
   * - func
     - ``[131:128]``
     - ``AT_ADD`` 0, ``AT_CLR`` 1, ``AT_SET`` 2, ``AT_EOR`` 3, ``AT_SMAX``
       4, ``AT_SMIN`` 5, ``AT_UMAX`` 6, ``AT_UMIN`` 7, ``AT_SWAP`` 8,
       ``AT_CAS`` 9, values 10 to 15 undefined
   * - size
     - ``[133:132]``
     - Log2 of the operand size: 0 for 1 byte, 1 for 2, 2 for 4, 3 for 8
   * - offset
     - ``[139:134]``
     - Byte offset of the operand's lowest byte in the line. It must be a
       multiple of the size
   * - reserved
     - ``[255:140]``
     - 0

``DATA_AT`` is two beats like a line. The old value of the operand's
``size`` bytes is zero-extended into data bits ``[63:0]`` of beat 0, and
every other data bit of both beats is 0. When the error flag is set, every
data bit is 0.

Sinking rules
-------------

The channels are kept from deadlocking each other by these rules:

* The block always sinks RSP up and DAT up. A tracker owns buffer space for
  every snoop response and every line of data that it has asked for, and for
  the ``AT_DATA`` of its ``AT_GO``. The block drains these channels without
  waiting on any other channel.
* A core always sinks RSP down and DAT down. It reserves space for the answer
  when it sends a request.
* A core always answers every snoop, whatever it has outstanding, and sends
  ``AT_DATA`` for every ``AT_GO``, whatever it has received. Neither may wait
  for a response, a data line or a credit on REQ up.
* Only REQ up may wait for tracker space inside the block.

A core therefore needs RSP up and DAT up credits to answer a snoop or an
``AT_GO``. The block returns them independently of any request, so this never
closes a loop.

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
   * - ``ATOMIC``
     - any
     - ``AT_GO``, then the core sends ``AT_DATA``. ``DATA_AT`` with the old
       value
     - I

The block answers ``RD_SHARED`` with ``DATA_E`` when no core other than the
requester is left in the core-valid vector once any snoop it needed is
answered, and with ``DATA_S`` otherwise. A core that dropped a clean line
silently still counts until a snoop removes it. A read that misses always gets ``DATA_E``.

A read or upgrade that finds other cores recorded sends them snoops first:
``SNP_SHARED`` to an exclusive holder for ``RD_SHARED``, and ``SNP_INV`` to
every other recorded core for ``RD_UNIQUE`` and ``UPGRADE``. The answer is
sent only after every snoop has been answered. Dirty data returned by a
snoop is written to the array with the dirty bit set and is the data of the
answer. A read that misses back-invalidates the holders of its victim line
with ``SNP_INV``. Its answer may be sent before those snoops are answered,
and its tracker retires only after all of them.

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
answer and its ``COMP_ACK``, nor in a cycle in which the answer arrives.

When a ``DATA_S`` or ``DATA_E`` has the error flag set, the core installs
nothing and the line stays in I. The core still sends ``COMP_ACK``. This
applies to an ``UPGRADE`` answered with data too, so the core ends in I and
its old shared copy is gone.

A ``WRITEBACK`` is sent when a core gives up a line in M. The core moves the
line to its write-back buffer and answers snoops from there until the
write-back ends. The block answers ``WB_GO`` when the directory records the
requester as the single, exclusive holder of the line, and ``WB_STALE``
otherwise, including when the line is not in the cache. ``WB_GO`` means the
block takes the data. The core sends the
two beats on DAT up with the slice and tracker IDs of the ``WB_GO`` and then
frees its buffer. ``WB_STALE`` means a snoop has already taken the data, and
the core frees its buffer without sending anything. No ``COMP_ACK`` follows
either answer.

An ``EVICT`` is a hint that a clean line (E or S) was dropped. It gets no
answer. A core may also drop clean lines without telling the block. The
core-valid vector in the directory is therefore a superset of the cores that
hold a line, and a core may get a snoop for a line it no longer holds.

An ``ATOMIC`` asks the home slice of the line to perform one operation on
its copy of the line and to return the old value. A core may send it in any
state of the line. The block answers ``AT_GO`` as soon as the request has a
tracker, also while the request waits behind another request for the line.
The core then sends ``AT_DATA`` with the slice and tracker IDs of the
``AT_GO``, carrying the operation and its operands (see `Atomic
operations`_). The block answers ``DATA_AT`` once the operation is performed.
No ``COMP_ACK`` follows, because ``DATA_AT`` gives the core no copy of the
line.

Before the operation the block takes the line from every core that the
directory records, the requester included. Each gets ``SNP_INV`` and answers
it as the snoop table says, and the requester answers while its ``ATOMIC``
is outstanding. Dirty data returned by a snoop is written to the array with
the dirty bit set, and the operation acts on that data. A line that misses
is filled from memory first, as for a read, with the same victim choice and
back-invalidation. After the operation the line is valid in the cache and no
core is recorded, so the requester ends in I.

An ``ATOMIC`` stays outstanding at the core until the core has both taken
its ``DATA_AT`` and sent its ``AT_DATA``. Until then its request ID stays in
use, and it is the one outstanding request of its line, so the core sends no
``WRITEBACK`` or ``EVICT`` of the line meanwhile. A core that holds the line
in E or M may still store to it until the atomic's ``SNP_INV`` arrives, and
it answers that snoop with the data as the snoop table says.

The core answers every ``AT_GO`` with exactly one ``AT_DATA`` and waits for
nothing else before it sends it. ``AT_GO`` and ``DATA_AT`` can reach the core
in either order, because a ``DATA_AT`` with the error flag may be sent before
the operand has arrived (see `Errors`_). ``AT_GO`` and the ``SNP_INV`` of the
requester's own copy can also arrive in either order. The tracker retires
only after the ``AT_DATA`` has arrived, whatever the outcome.

The block ignores the requester's own bit in the core-valid vector for
``RD_SHARED`` and ``RD_UNIQUE``. A core that sends a read holds no copy, so
the block never snoops the requester of a read.

Atomic operations
-----------------

An operation acts on 2\ :sup:`size` bytes of the line, starting at byte
``offset``. The operand must be naturally aligned (``offset`` a multiple of
2\ :sup:`size`), so it always lies inside one 64-bit word of the line. In the
table, *w* is 8 * 2\ :sup:`size` bits, *old* is the *w*-bit little-endian
value at ``offset`` (the byte at ``offset`` is its least significant byte),
and *a* and *c* are the low *w* bits of the operand and compare fields. Bits
of the operand and compare fields above *w* are ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - func
     - Name
     - New value at ``offset``
   * - 0
     - ``AT_ADD``
     - (*old* + *a*) mod 2\ :sup:`w`. The carry out of bit *w* - 1 is lost
       and no other byte changes
   * - 1
     - ``AT_CLR``
     - *old* AND NOT *a*
   * - 2
     - ``AT_SET``
     - *old* OR *a*
   * - 3
     - ``AT_EOR``
     - *old* XOR *a*
   * - 4
     - ``AT_SMAX``
     - The larger of *old* and *a*, both read as *w*-bit two's complement
       numbers whose sign is bit *w* - 1 (bit 7, 15, 31 or 63 for a size
       of 0, 1, 2 or 3)
   * - 5
     - ``AT_SMIN``
     - The smaller of *old* and *a*, read as for ``AT_SMAX``
   * - 6
     - ``AT_UMAX``
     - The larger of *old* and *a*, read as unsigned *w*-bit numbers
   * - 7
     - ``AT_UMIN``
     - The smaller of *old* and *a*, read as unsigned *w*-bit numbers
   * - 8
     - ``AT_SWAP``
     - *a*
   * - 9
     - ``AT_CAS``
     - *a* when *old* equals *c* in all *w* bits. Otherwise nothing is
       written

Every operation returns *old* in ``DATA_AT``, zero-extended to 64 bits in
data bits ``[63:0]`` of beat 0 wherever the operand sits in the line. Every
operation except a ``CAS`` that does not match writes the line and sets its
dirty bit, also when the new value equals *old*. A ``CAS`` that does not
match changes neither the line nor its dirty bit and is answered without
error. Bytes outside the operand never change. A func of 10 to 15, or an
offset that is not a multiple of 2\ :sup:`size`, is answered with the error
flag (see `Errors`_).

.. list-table:: Examples
   :header-rows: 1
   :widths: 12 8 8 22 22 28

   * - func
     - size
     - offset
     - Bytes at ``offset``, before
     - Operand fields
     - After, and ``DATA_AT`` bits ``[63:0]``
   * - ``AT_SMAX``
     - 0
     - 0x05
     - 0x80
     - operand 0x0000_0000_0000_017F
     - 0x7F, returns 0x80
   * - ``AT_UMAX``
     - 0
     - 0x05
     - 0x80
     - operand 0x7F
     - 0x80, written with the dirty bit set, returns 0x80
   * - ``AT_SMIN``
     - 1
     - 0x3A
     - 0x01, 0x00 (value 0x0001)
     - operand 0xFFFF
     - 0xFFFF, returns 0x0001
   * - ``AT_ADD``
     - 2
     - 0x10
     - 0xFE, 0xFF, 0xFF, 0xFF
     - operand 0x0000_0003
     - 0x0000_0001 and byte 0x14 unchanged, returns 0xFFFF_FFFE
   * - ``AT_CAS``
     - 3
     - 0x08
     - value 5
     - compare 5, operand 9
     - 9, returns 5
   * - ``AT_CAS``
     - 3
     - 0x08
     - value 5
     - compare 4, operand 9
     - 5, nothing written, returns 5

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
     - I, read or ``ATOMIC`` of the line outstanding
     - 0
     - 0
     - I, still waiting for its answer

A core in S with an ``UPGRADE`` outstanding answers from its S state. When the
snoop was an ``SNP_INV``, the core is in I when the upgrade is answered, and
the answer is ``DATA_E``. A core that holds the line in S, E or M with an
``ATOMIC`` outstanding answers from that state too, and the ``ATOMIC`` goes
on unchanged.

The block has at most one snoop of a given line outstanding at a core at a
time. Snoops of different lines may be answered in any order.

Rules for a core
----------------

A core model must keep these rules. A test that breaks one is not valid.

* It sends a flit on a channel only while it holds a credit for that channel.
* It has at most one outstanding request per line. A read or upgrade is
  outstanding until its ``COMP_ACK`` is sent. A ``WRITEBACK`` is outstanding
  until its ``WB_GO`` data is sent or its ``WB_STALE`` has arrived. An
  ``ATOMIC`` is outstanding until its ``DATA_AT`` has arrived and its
  ``AT_DATA`` is sent, in either order. No ``WRITEBACK`` or ``EVICT`` of its
  line is sent meanwhile.
* Request IDs are unique among the core's outstanding requests. An
  ``EVICT`` is never outstanding, so its request ID is free once it is sent.
* It sends ``RD_SHARED`` and ``RD_UNIQUE`` from I, ``UPGRADE`` from S,
  ``WRITEBACK`` from M, ``EVICT`` from E or S and ``ATOMIC`` from any state.
* It sends exactly one ``AT_DATA`` for each ``AT_GO``, after the ``AT_GO``
  has arrived, with its slice and tracker IDs. It sends it also when the
  ``DATA_AT`` came first.
* It sends no other flit on DAT up between the two beats of a line, and so
  never an ``AT_DATA``.
* It sends each ``COMP_ACK`` after it has installed the line, or at once when
  the error flag is set.
* It answers every snoop as the snoop table says, and sends each ``AT_DATA``,
  without waiting on REQ up or on any answer from the block.
* It sinks every flit on RSP down and DAT down.

The requests of one core to one slice are looked up in the order the core
sent them. Requests to different slices, and requests of different cores,
have no order.

Unexpected messages
-------------------

The block logs a protocol error in the slice's error log, drops the flit and
returns its credit in these cases:

* a REQ up flit with a reserved opcode (6 or 7)
* a ``COMP_ACK`` that no tracker expects from that core, because the tracker
  is idle, has not sent an answer to that core or already has the
  ``COMP_ACK``
* a ``SNP_RESP`` that no tracker expects from that core
* a DAT up beat that no tracker expects from that core, or a beat 1 that does
  not follow a beat 0 of the same tracker
* an ``AT_DATA`` that no tracker expects from that core, because the tracker
  has not sent ``AT_GO`` to that core or already has its ``AT_DATA``, and an
  ``AT_DATA`` with beat 1. A line beat (kind 0) sent to a tracker that
  expects only ``AT_DATA`` is likewise unexpected
* an RSP up or DAT up flit whose slice ID is not below ``NUM_SLICES``

The slice named by the flit logs it. A REQ up flit with a reserved opcode
and a flit with an out-of-range slice ID are logged by slice 0, except beat
1 of a DAT up line whose beat 0 named a slice of the build. That beat goes
no further than the slice of beat 0, which logs it as a slice ID error, and
a tracker that expected the line still waits for a whole line. Nothing else
changes, and no tracker state is touched.

Registers
=========

The registers sit behind an APB4 slave with a 16-bit byte address and 32-bit
data. Every register is one aligned 32-bit word. Address bits ``[1:0]``,
``apb_pstrb`` and ``apb_pprot`` are ignored, so every write writes the whole
word. Offsets and field positions are named in ``kl_regmap.vh`` for the RTL
and in ``sw/include/kl_llc_regs.h`` for software.

APB transfers
-------------

Global registers answer with no wait state to a transfer whose setup phase
is at or after the third rising edge of ``clk`` at which ``rst_n`` is
sampled high, when the block's synchronized reset has been released. A
transfer whose setup phase comes earlier waits, with ``apb_pready`` low, and
answers within 16 cycles of its access phase. A register in a slice window
answers after the slice has been reached over the internal register bus, with
``apb_pready`` low for at most 16 cycles of the access phase. ``apb_pslverr``
is asserted with ``apb_pready`` in these cases, and the write then changes
nothing:

* an unmapped address, including a slice window above ``NUM_SLICES - 1`` and
  an unused word inside a window
* a way-mask write whose bits ``[NUM_WAYS-1:0]`` are all zero
* a quota write outside 1 to 61
* an epoch-size write outside 10 to 16
* a maintenance start while maintenance cannot be started (see
  `Maintenance registers`_)

A write to a read-only register, or to read-only bits, is ignored and answers
without error. Reserved bits read as 0 and are ignored on writes, so the
range checks look at the field alone. APB answers normally during the
initialization sweep. While ``rst_n`` is low, ``apb_pready`` and
``apb_pslverr`` are low and no transfer completes.

Access types in the tables are RO (read only), RW (read and write), W1C
(write 1 to clear a bit) and WO (write only, reads as 0).

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 24 8 18 40

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``REG_ID``
     - RO
     - 0x4B4C4C43
     - Fixed block ID
   * - 0x004
     - ``REG_VERSION``
     - RO
     - 0x00010002
     - Major version in ``[31:16]``, minor in ``[15:0]``
   * - 0x008
     - ``REG_BUILD``
     - RO
     - build
     - ``NUM_SLICES`` in ``[7:0]``, ``NUM_WAYS`` in ``[15:8]``,
       ``NUM_CORES`` in ``[23:16]``, log2(``NUM_SETS``) in ``[31:24]``
   * - 0x010
     - ``REG_INIT_STATUS``
     - RO
     - 0
     - Bit *s* is set once slice *s* has finished its initialization sweep.
       Bit 31 is set once every slice has
   * - 0x020
     - ``REG_IRQ_STATUS``
     - W1C
     - 0
     - Bit 0 initialization done, bit 1 maintenance done, bit 2 error logged
   * - 0x024
     - ``REG_IRQ_ENABLE``
     - RW
     - 0
     - One enable per status bit
   * - 0x030
     - ``REG_STASH_CLASS``
     - RW
     - 0
     - Class in ``[3:0]`` that stash writes allocate into
   * - 0x034
     - ``REG_EPOCH_LOG2``
     - RW
     - 12
     - Epoch size log2 in ``[4:0]``, 10 to 16
   * - 0x038
     - ``REG_SCRUB_CTRL``
     - RW
     - 0
     - Bit 0 enables patrol scrub
   * - 0x03C
     - ``REG_SCRUB_INTERVAL``
     - RW
     - 0x0400
     - Cycles between two scrub lookups of a slice, minus one, in ``[15:0]``
   * - 0x040 + 4\ *c*
     - ``REG_WAY_MASK``\ (*c*)
     - RW
     - all ways
     - Way mask of class *c* in ``[NUM_WAYS-1:0]``, *c* = 0 to 15
   * - 0x080 + 4\ *c*
     - ``REG_QUOTA``\ (*c*)
     - RW
     - 61
     - General-tracker quota of class *c* in ``[6:0]``, 1 to 61
   * - 0x0C0 + 4\ *c*
     - ``REG_MBW``\ (*c*)
     - RW
     - 0x00003FFF
     - Memory bandwidth regulator of class *c*: ``RATE`` in ``[7:0]``,
       ``BURST`` in ``[13:8]``, ``EN`` in bit 16 (see `Memory bandwidth
       regulator`_)
   * - 0x100
     - ``REG_MNT_CTRL``
     - RW
     - 0
     - Maintenance operation and start
   * - 0x104
     - ``REG_MNT_STATUS``
     - RO, W1C
     - 0
     - Maintenance busy and done
   * - 0x108
     - ``REG_MNT_SETWAY``
     - RW
     - 0
     - Slice, set and way of a set/way operation
   * - 0x110
     - ``REG_MNT_START_LO``
     - RW
     - 0
     - First line of a range, ``PA[31:6]`` in ``[31:6]``
   * - 0x114
     - ``REG_MNT_START_HI``
     - RW
     - 0
     - First line of a range, ``PA[43:32]`` in ``[11:0]``
   * - 0x118
     - ``REG_MNT_END_LO``
     - RW
     - 0
     - Last line of a range, ``PA[31:6]`` in ``[31:6]``
   * - 0x11C
     - ``REG_MNT_END_HI``
     - RW
     - 0
     - Last line of a range, ``PA[43:32]`` in ``[11:0]``

The interrupt output is high while any bit of ``REG_IRQ_STATUS`` is set
together with its enable. Status bit 0 is set when ``REG_INIT_STATUS`` bit 31
becomes set, bit 1 when a maintenance operation completes and bit 2 whenever a
slice logs an error (see `Error log`_). A status bit that is set again in the
cycle in which it is cleared stays set.

A way-mask write takes effect for lookups that reach victim choice after the
write completes. A quota write takes effect for requests admitted after the
write completes. A class whose trackers in use exceed a lowered quota keeps
them until they retire.

Maintenance registers
---------------------

Software starts one maintenance operation at a time by writing
``REG_MNT_CTRL`` with the start bit set, after it has written the set/way or
range registers that the operation needs. The block takes the operation's
fields when the start is accepted, so later writes to ``REG_MNT_SETWAY`` and
the range registers do not change an operation that is running.

.. list-table:: ``REG_MNT_CTRL``
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Name
     - Meaning
   * - ``[1:0]``
     - op
     - 1 clean, 2 invalidate, 3 clean and invalidate, 0 reserved
   * - ``[3:2]``
     - scope
     - 0 one set and way, 1 all sets and ways, 2 address range, 3 reserved
   * - ``[31]``
     - start
     - Write 1 to start. Reads as 0

A start answers ``PSLVERR`` and changes nothing, including the op and scope
fields, in any of these cases:

* an operation is running (busy is set)
* the op or the scope is reserved
* the initialization sweep has not finished (``REG_INIT_STATUS`` bit 31 is
  clear)
* a set/way operation names a slice, set or way outside the build
* a range operation has its last line below its first line

A write to ``REG_MNT_CTRL`` with the start bit clear stores op and scope and
answers without error, whatever their values.

.. list-table:: ``REG_MNT_STATUS``
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Name
     - Meaning
   * - ``[0]``
     - busy
     - RO. Set by an accepted start, cleared when the operation completes
   * - ``[1]``
     - done
     - W1C. Cleared by an accepted start, set when the operation completes

Busy and done change in the cycle in which the start's APB transfer
completes, so the next transfer already reads busy. When the operation
completes, busy clears, done sets and interrupt status bit 1 sets, all in one
cycle. A write of 1 to done while busy is set changes nothing.

``REG_MNT_SETWAY`` holds the set in ``[15:0]``, the way in ``[19:16]`` and the
slice in ``[26:24]``. A range covers every line from the first to the last
line given, both included. Address bits ``[5:0]`` are ignored.

Slice windows
-------------

Slice *s* has a window of 256 words at byte offset 0x1000 + *s* * 0x400.
Word *w* of the window is at 0x1000 + *s* * 0x400 + 4 *w*. Windows of slices
that the build does not have are unmapped.

Counters are 32 bits, count up from 0 after reset and wrap from 0xFFFFFFFF to
0. A write of 1 to bit 0 of ``SREG_CNT_CLEAR`` clears every event counter of
the slice (words 0x00 to 0x07, 0x0A and 0x0B, the per-class hit and miss
counters and the regulator counters). A
write of 1 to bit 0 of ``SREG_ERR_CLEAR`` clears the error log and its
counters. Occupancy, escape points and winners are state and are not
cleared. A counter that counts in the cycle in which it is cleared reads 0
after the clear.

.. list-table::
   :header-rows: 1
   :widths: 12 24 8 56

   * - Word
     - Name
     - Access
     - Contents
   * - 0x00
     - ``SREG_LOOKUPS``
     - RO
     - Lookup results of any kind, including re-entries, chained lookups,
       maintenance and scrub
   * - 0x01
     - ``SREG_HITS``
     - RO
     - Demand hits (see `Replacement`_)
   * - 0x02
     - ``SREG_MISSES``
     - RO
     - Demand lookups that allocate a way
   * - 0x03
     - ``SREG_FILLS``
     - RO
     - Allocations of a way, by demand misses and stash writes
   * - 0x04
     - ``SREG_EVICTIONS``
     - RO
     - Allocations whose victim way held a valid line
   * - 0x05
     - ``SREG_WRITEBACKS``
     - RO
     - Write bursts accepted by memory (``AW`` handshakes)
   * - 0x06
     - ``SREG_SNOOPS``
     - RO
     - Snoop flits sent, one per core snooped
   * - 0x07
     - ``SREG_BACKINV``
     - RO
     - Snoop flits sent to back-invalidate a victim, also counted in
       ``SREG_SNOOPS``
   * - 0x08
     - ``SREG_ESCAPE``
     - RO
     - Escape points ep0 in ``[3:0]``, ep1 in ``[7:4]``, ep2 in ``[11:8]``
   * - 0x09
     - ``SREG_WINNERS``
     - RO
     - Winning policy of class *c* in bits ``[2c+1:2c]``: 0 P0, 1 P1, 2 P2,
       3 LRU
   * - 0x0A
     - ``SREG_ATOMICS``
     - RO
     - Atomics performed, counted as each ``DATA_AT`` without the error flag
       enters the slice's data-out queue. A ``CAS`` that does not match
       counts here
   * - 0x0B
     - ``SREG_ATOMIC_ERRORS``
     - RO
     - Atomics answered with a ``DATA_AT`` that has the error flag
   * - 0x0F
     - ``SREG_CNT_CLEAR``
     - WO
     - Bit 0 clears the event counters
   * - 0x10 + *c*
     - ``SREG_OCC``\ (*c*)
     - RO
     - Lines in the slice, valid or pending, whose owning class is *c*, in
       ``[15:0]``
   * - 0x20 + *c*
     - ``SREG_CLS_HITS``\ (*c*)
     - RO
     - Demand hits by class *c*
   * - 0x30 + *c*
     - ``SREG_CLS_MISSES``\ (*c*)
     - RO
     - Demand lookups by class *c* that allocate a way
   * - 0x40
     - ``SREG_ERR_INFO``
     - RO
     - First error type in ``[3:0]``, its syndrome in ``[15:8]``, overflow in
       bit 31
   * - 0x41
     - ``SREG_ERR_LOC``
     - RO
     - Set of the first error in ``[15:0]``, way in ``[19:16]``
   * - 0x42
     - ``SREG_ERR_LINE_LO``
     - RO
     - Line address of the first error, bits ``[31:0]`` (``PA[37:6]``)
   * - 0x43
     - ``SREG_ERR_LINE_HI``
     - RO
     - Line address of the first error, bits ``[37:32]`` in ``[5:0]``
   * - 0x48 + *t* - 1
     - ``SREG_ERR_CNT``\ (*t*)
     - RO
     - Errors of type *t*, for *t* = 1 to 9
   * - 0x5F
     - ``SREG_ERR_CLEAR``
     - WO
     - Bit 0 clears the error log and its counters
   * - 0x60 + *c*
     - ``SREG_MBW_RD``\ (*c*)
     - RO
     - Lines charged to class *c* for memory reads
   * - 0x70 + *c*
     - ``SREG_MBW_WR``\ (*c*)
     - RO
     - Lines charged to class *c* for memory writes
   * - 0x80 + *c*
     - ``SREG_MBW_HELD``\ (*c*)
     - RO
     - Cycles in which class *c* was not allowed and had an ask waiting
       in the cycle before

Every other word of a window is unmapped.

The owning class of a line is the class of the request that allocated it. It
does not change on hits. Occupancy of the class rises by one at allocation and
falls by one when the line is evicted or invalidated by maintenance, by a tag
error, by a failed fill or by an uncorrectable error that an atomic or a
partial write finds in a clean line.

Error log
---------

Each slice keeps its own log. The first error after reset or after a clear is
recorded with its type, syndrome, set, way and line. Any later error sets the
overflow bit and leaves the record alone. Every error, first or not, adds one
to the counter of its type and sets interrupt status bit 2. When two errors
arrive in the same cycle, both are counted and the one with the lower type
number is recorded. Between two errors of one type the choice is free.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Type
     - Name
     - Meaning and syndrome
   * - 1
     - ``ERR_TAG_CE``
     - Tag entry single-bit error, corrected. SECDED syndrome in ``[6:0]``
   * - 2
     - ``ERR_TAG_UE``
     - Tag entry double-bit error, entry rewritten invalid. SECDED syndrome
       in ``[6:0]``. Bit 7 is set when the raw entry read as valid and
       dirty, which means a dirty line may have been lost
   * - 3
     - ``ERR_TAG_HARD``
     - Single-bit error seen again on the replay of a corrected lookup.
       Syndrome as for type 1
   * - 4
     - ``ERR_DATA_CE``
     - Data single-bit error, corrected. SECDED syndrome of the first failing
       64-bit word
   * - 5
     - ``ERR_DATA_UE``
     - Data double-bit error. Syndrome as for type 4
   * - 6
     - ``ERR_MEM_RD``
     - Memory read answered ``SLVERR`` or ``DECERR``. ``RRESP`` of the first
       failing beat in ``[1:0]``
   * - 7
     - ``ERR_MEM_WR``
     - Memory write answered ``SLVERR`` or ``DECERR``, and the line written
       is lost. ``BRESP`` in ``[1:0]``
   * - 8
     - ``ERR_PROTOCOL``
     - Unexpected message from a core. Kind in ``[3:0]`` (1 reserved
       opcode, 2 ``COMP_ACK``, 3 ``SNP_RESP``, 4 DAT up beat or ``AT_DATA``,
       5 slice ID, 6 atomic with an undefined func or a misaligned offset),
       core in ``[7:4]``
   * - 9
     - ``ERR_REPL_PARITY``
     - Replacement state of a set failed parity and was reset

Set, way and line are those of the line concerned. For a memory error the
way is that of the fill or victim. For a protocol error the set, way and line
are 0, except that a reserved REQ opcode records the line of the flit and
kind 6 records the line of the ``ATOMIC``.

Memory master
=============

Each slice has its own AXI4 master. Every burst is one line: two beats of 32
bytes (``AxLEN`` = 1, ``AxSIZE`` = 5, ``AxBURST`` = INCR) at a line-aligned
address. ``ARID`` is the index of the tracker that reads, and ``AWID`` is the
index of the eviction-buffer entry that writes, so at most 64 reads and 64
writes of a slice are outstanding at a time and no two of them share an ID.
``WSTRB`` is all ones for victims and cleans. Only dirty data is written. A
clean victim is never written to memory, even when a core held it
exclusively and answered its snoop without data. A partial device write that
missed carries the device's own strobes. ``RREADY`` and ``BREADY`` are high
in every cycle once the block is out of reset. The write data of a burst may
be sent before, with or after its address.

The memory must meet these requirements:

* It must not interleave the R beats of different bursts (read data
  interleaving depth of 1). Both beats of one read come back together, in
  order, with ``RLAST`` on beat 1.
* It answers every read and every write. A response may come back in any
  order with respect to other IDs.
* Reads and writes to the same line are never outstanding together, so the
  memory needs no ordering between them. A read of a line waits in the block
  until an earlier write of that line has its response.

A read with ``SLVERR`` or ``DECERR`` on either beat ends the fill. The
requester gets ``DATA_E`` with the error flag set, the way returns to
invalid, and the error is logged as ``ERR_MEM_RD``. The line in memory is
not touched.

A write with ``SLVERR`` or ``DECERR`` is logged as ``ERR_MEM_WR``, and its
eviction-buffer entry is freed. The block does not retry, and the data of
that write is lost. Once ``ERR_MEM_WR`` is logged for a line, software must
treat the data of that line as lost, even while a read still returns it.
Memory keeps the copy it held before the write (memory's older copy). A
request for the line that arrives while the write is outstanding waits for
its response, as for any write in the eviction buffer. What a core or device
read of the line returns afterwards depends on where the write came from:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Source of the failed write
     - Later reads of the line
   * - Victim write-back of a miss or a stash allocation
     - The line left the cache when it was chosen as victim. Reads miss and
       return memory's older copy
   * - Clean
     - The line stays in the array, valid and clean, with the data that
       memory refused. Reads hit and return that data while the line stays,
       and a core that kept the line in S when it answered the clean's snoop
       holds the same data. The line is not written again when it is later evicted or
       invalidated, so from then on reads return memory's older copy
   * - Clean and invalidate, of any scope (a flush)
     - The line left the cache when it was invalidated. Reads miss and
       return memory's older copy
   * - Device write without the stash hint, line not resident
     - The array is not changed, and reads return memory's older copy
       without the device's bytes. The line was performed when it entered
       the eviction buffer, so its ``BRESP`` can be ``OKAY`` and only the
       error log reports the loss
   * - Device's bytes after a failed merge read, or after a re-run that
       found an uncorrectable word again
     - The way was already invalid. Reads return memory's older copy
       without the device's bytes, and ``BRESP`` is ``SLVERR``

A line kept by a clean becomes dirty again when a core writes it back or a
device writes it. Its next write to memory then carries the whole line as the
array holds it, the refused bytes included.

Dirty data is kept in exactly one place until memory acknowledges its write.
That place is the data array (line dirty), an eviction-buffer entry, or a
single core that holds the line in M. A dirty line moves into the eviction
buffer when it is evicted or cleaned, and it leaves the buffer only with an
``OKAY`` write response, or with an error response that is logged.

Stash slave
===========

The stash slave takes bursts with ``AxBURST`` INCR or WRAP and ``AxSIZE`` = 5
(32 bytes per beat). It splits each accepted burst into line operations and
sends each to the line's home slice. Reads and writes are independent: AXI
gives them no order between each other, and the block adds none.

Bursts
------

Beat *i* of a burst addresses the 32 bytes at ``A + 32*i`` for INCR, where
``A`` is ``AxADDR`` with bits ``[4:0]`` cleared. For WRAP the beat address
wraps inside the aligned block of ``32*(AxLEN+1)`` bytes that holds ``A``.
Address bits ``[4:0]`` are ignored, so you select bytes with ``WSTRB`` alone,
and a read beat always returns the whole 32 bytes. INCR bursts are not
checked against the 4 KiB boundary, and addresses simply keep counting.

The beats of a burst are split into line operations in beat order. An
operation ends after a beat in the second half of a line (address bit 5
set) and after the last beat of the burst, so it carries one or two beats of
one line. A WRAP burst that starts in the second half of a line therefore
sends that half as one operation and the first half, which comes last, as
another. This holds for a 64-byte WRAP burst too, which makes two operations
on one line.

A burst is refused when any of these holds:

* ``AxBURST`` is FIXED or the reserved value 3
* ``AxSIZE`` is not 5
* ``AxBURST`` is WRAP and ``AxLEN`` is not 1, 3, 7 or 15

A refused burst performs no write and no read and sends nothing to a slice.
The W beats of a refused write are accepted and dropped, and ``BRESP`` is
``SLVERR``. A refused read returns ``AxLEN`` + 1 beats, each with ``RRESP``
``SLVERR`` and ``RDATA`` zero. Refused bursts keep their place in the order
rules below.

The unit takes ``AWLEN`` + 1 W beats for a write burst and does not use
``WLAST``. It accepts a W beat only after it has accepted the AW transfer of
that beat's burst. ``BRESP`` and ``RRESP`` are ``OKAY`` or ``SLVERR``, never
``EXOKAY`` or ``DECERR``.

Capacity
--------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Resource
     - Number
   * - Write bursts accepted whose B response has not yet been driven
     - 16
   * - Write line operations assembled and not yet performed
     - 32
   * - Read bursts accepted and not yet split
     - 4
   * - Read line operations issued and not yet returned on R
     - 32

``AWREADY`` is low while 16 write bursts are held, not counting one whose B
response is waiting for ``BREADY``, and ``ARREADY`` while four read bursts
wait to be split. ``WREADY`` is low while all 32 write line operations are
held, and it can rise up to two cycles after one of them is performed. While
write line operations are free, the port takes one W beat per cycle. A refused
read burst also holds read line operations, split as an INCR burst of its
address and length would be, until its beats are returned on R.

Because the lines of one ID are performed one at a time, the write
throughput of the port depends on the IDs in use. The stash unit offers
the next line of an ID to its slice three cycles after the cycle in which
the completion of the previous one arrives. With a round trip of *R* cycles from one line of an ID
to the next, the port takes a W beat per cycle only while the held write
line operations belong to at least *R*/2 IDs. Long bursts of few IDs fill
the 32 write line operations with lines that wait for their predecessors,
and ``WREADY`` then falls.

Writes
------

A write with ``AWUSER[0]`` set (the stash hint) allocates into the class held
in ``REG_STASH_CLASS``, replacing a victim as a demand miss does. The class is
read when the line operation is issued, so a register write takes effect for
operations issued after it completes. A write without the hint updates the
line where it is resident and otherwise goes to memory through the eviction
buffer without allocating. A write that covers a whole line (both beats with
all strobes set) needs no memory read. A partial write is merged into the
line under its strobes, reading the line from memory first when it is not
resident. When that memory read fails, the device's bytes are written to
memory with their own strobes, and ``BRESP`` reports that write. A line
operation whose strobes are all zero is completed by the stash unit itself
with ``OKAY``, in its place in the order of its ID, and no slice sees it.

A line operation is performed when its tracker is at the head of its chain,
every snoop it sent has been answered (so no core holds an old copy) and the
line is in the array or in the eviction buffer. Before a stash write is
performed, every core copy of the line is invalidated with ``SNP_INV``, and
dirty data from an M holder is merged under the device's bytes.

Writes with the same ``AWID`` are performed in the order they were accepted,
and at most one line operation of an ID is in the slices at a time. The next
line operation of an ID is issued only after the previous one is performed.
Line operations of different IDs are issued as they become ready, one per
cycle, and overlap in the slices. Operations for different slices do not wait
for each other. A slice that takes no stash operation for a while (because
its trackers are in use, say) holds back only the line operations whose home
it is, the later lines of their IDs and, through the R order below, the read
data behind its reads. The lines that wait for it still count among the 32
write line operations, so ``WREADY`` falls once all of them are such lines.
``BRESP`` is sent once every line of the
burst is performed, and it is ``SLVERR`` when any of its lines had a memory
error. B responses of one ``AWID`` follow the order of acceptance. B
responses of different IDs follow the order in which the bursts finish,
where a burst finishes in the cycle in which it has all its W beats and all
its lines are performed. A burst that finishes while an earlier burst of
its ID is still unanswered is answered after that burst, and then by its
own finishing cycle among the others. Bursts of different IDs that finish in the same
cycle are answered in no fixed order.

A write that finds its line resident updates it in place, with or without
the hint. The line keeps its class, its way and its replacement state. The
exception is a partial write that finds an uncorrectable word in a clean
line, which is served as a miss (see `Errors`_). After
any write that lands in the array the line is valid and dirty and no core
holds it. A write without the hint whose line is not resident leaves the
array unchanged, and its line is performed once it is in the eviction
buffer.

When the memory read of a partial write with the hint fails, the failure is
logged as ``ERR_MEM_RD`` and the way allocated for the line returns to
invalid. The device's bytes are then written to memory with their own
strobes through the eviction buffer, and the line is performed only when
memory has answered that write. Its ``BRESP`` contribution is ``OKAY`` when
memory answered ``OKAY`` and ``SLVERR`` otherwise.

Reads
-----

Reads are coherent and never allocate. A read of a line held by a core in E
or M sends that core ``SNP_SHARED``. Dirty data that comes back is returned
to the device and written to the array with the dirty bit set. A read whose
line has an uncorrectable error, or whose memory read fails, answers
``SLVERR`` for that beat, and ``RDATA`` of that beat has no meaning.

The line operations of every read burst are issued as soon as they are
split and their slice can take them, without waiting for earlier reads, so
reads of different bursts and IDs overlap in the slices and can reach them
in any order. Read data is returned in the order in which the
bursts were accepted, across IDs too, and the beats of one burst are
returned in beat order with no beats of another burst between them. This is
stricter than AXI requires for different IDs.

The error is found per line, so both beats of such a line answer ``SLVERR``,
whichever 64-bit word failed. A device read of a line that cores hold only
in S sends no snoop. A holder in E or M keeps the line in S or I as it
answers ``SNP_SHARED``, and the line keeps its state in the array, with the
dirty bit set when the holder returned data.

Replacement
===========

Each slice runs its own replacement engine, with its own histograms, escape
points, epoch and selectors. This section gives every rule you need to
predict each victim exactly. It follows the Probabilistic Escape LIFO
section of the slides "Pseudo-LIFO: A New Family of Replacement Policies for
Last-level Caches" (M. Chaudhuri), and the selector follows the two-round
decision tree of section III ("Proposed Scheme") of "Effective Replacement
Policy For Last-Level Cache" (H. Kwon, Y. Kim).

State
-----

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - State
     - Scope
     - Contents
   * - Fill position
     - per way
     - ``WB`` bits. The fill positions of a set form a permutation of 0 to
       ``NUM_WAYS`` - 1
   * - Recency rank
     - per way
     - ``WB`` bits, 0 for the most recent and ``NUM_WAYS`` - 1 for the
       oldest, also a permutation
   * - Last-hit position
     - per way
     - ``WB`` bits
   * - Last-hit epoch
     - per way
     - 2 bits
   * - Histogram ``H[0]`` to ``H[NUM_WAYS-1]``
     - per slice
     - 16-bit counters that saturate at 65535
   * - Fill count, epoch number
     - per slice
     - Fills in the current epoch, and a 2-bit epoch number that wraps
   * - Escape points ep0, ep1, ep2
     - per slice
     - 4 bits each
   * - Selector counters A, B, R
     - per slice and class
     - 10-bit counters that saturate at 0 and 1023
   * - Release register
     - per slice
     - 16 bits, the source of the release draw (see `Release draw`_)

After the initialization sweep every way is invalid, with fill position and
recency rank equal to the way number, last-hit position 0 and last-hit epoch
0. The histogram and fill count are 0, the epoch number is 0, the escape
points are ep0 = 1, ep1 = ``NUM_WAYS``/4 and ep2 = ``NUM_WAYS``/2, every
selector counter is 512, and the release register is 0xACE1.

Updates are applied in the order in which the slice's lookups reach victim
choice. A lookup sees every update made by the lookups before it, and none
of those after it.

The effective last-hit position of a way is its last-hit position when its
last-hit epoch equals the current epoch number, and 0 otherwise.

Demand hits
-----------

A demand hit is a lookup by ``RD_SHARED``, ``RD_UNIQUE``, ``UPGRADE`` or
``ATOMIC`` that finds its line valid. Chained, waiting and replayed lookups
are not hits. The re-entry that finally finds the line is. An atomic that is
looked up again after an uncorrectable error in a clean line (see `Errors`_)
counts its first lookup as a hit and its second as a miss. On a demand hit to
way *w* at fill position *s*:

#. Let *p* be the effective last-hit position of *w*. When *s* > *p*, the
   counters ``H[p]`` to ``H[s-1]`` are incremented.
#. The last-hit position of *w* becomes *s*, and its last-hit epoch becomes
   the current epoch number.
#. Every way whose recency rank is smaller than the old rank of *w* is
   incremented, and *w* takes rank 0.

Fill positions do not change on hits. ``WRITEBACK``, ``EVICT``, maintenance,
scrub, device reads and stash writes that hit change no replacement state.
Neither does any invalidation.

Allocation
----------

An allocation is a lookup that takes a victim way *v*, either a demand miss of
a read or an ``ATOMIC``, or a stash write with the hint. With *f* the fill
position of *v*:

#. Every way whose fill position is smaller than *f* is incremented, and *v*
   takes fill position 0.
#. The last-hit position of *v* becomes 0, and its last-hit epoch becomes the
   current epoch number.
#. The recency ranks are updated as on a hit, so *v* takes rank 0.
#. The selector counters of the allocating class are updated when the set is
   a leader set (see `Set dueling`_).
#. The fill count is incremented. When it is then at least 2\ :sup:`N`, the
   epoch ends (see `Epochs and escape points`_).
#. The release register steps (see `Release draw`_).

Allocation happens at victim choice, not when the data arrives. A fill whose
data is still on its way therefore keeps its victim across an epoch end, and
its way is treated like every other way of the new epoch.

Victim choice
-------------

The candidates of a lookup by class *c* are the ways in class *c*'s way mask
that no active tracker owns. A tracker owns a way from its lookup result (a
hit, an allocation, or the way that a maintenance line operation or a scrub
step acts on) until it retires.

#. When there is no candidate, the lookup waits (see `No candidate way`_).
#. When a candidate is invalid, the invalid candidate with the lowest way
   number is the victim.
#. Otherwise the policy in force chooses among the candidates, which are all
   valid.

Policy P\ *i* (*i* = 0, 1, 2) takes, among the candidates whose fill position
is at least ep\ *i* and whose effective last-hit position differs from their
fill position, the one with the smallest fill position. When no candidate
qualifies, or when the lookup's release draw is set, it takes the candidate
with the largest recency rank. Policy LRU (numbered 3) always takes the
candidate with the largest recency rank.

The policy in force is set by the set index. A set whose index bits ``[5:0]``
are 0 is a leader of P0, 21 a leader of P1, 42 a leader of P2 and 63 a
leader of LRU, so each policy has ``NUM_SETS``/64 leader sets. A leader set
always uses its own policy. Every other set (a follower) uses the winner of
the allocating class.

Release draw
------------

A line that passes the escape points without a hit leaves under P\ *i* only
when no shallower candidate qualifies. In a loop larger than the cache the
loop's own lines always qualify above it, so lines that stopped hitting (a
finished stream, an earlier loop) would keep the deep fill positions of
every set for good, and no hit would ever teach the escape points or the
selectors otherwise. The release draw lets such lines go: on about one
allocation in eight, P\ *i* takes the oldest candidate instead, as LRU does.
A line that stopped hitting is soon the oldest of its set and leaves. A
retained line of a live loop that leaves this way is replaced by the line
filled just above it, which sinks into the retention zone in its place.

The release register R steps once on every allocation of the slice, after
that allocation's victim choice, as a Galois shift register with the
polynomial x\ :sup:`16` + x\ :sup:`14` + x\ :sup:`13` + x\ :sup:`11` + 1:
R becomes R >> 1 when bit 0 of R is 0, and (R >> 1) XOR 0xB400 when it is 1.
It never reaches 0, and repeats every 65,535 allocations. The release draw
of a lookup is set when bits [2:0] of R are all 0, with R as the
allocations before the lookup left it. The draw matters only to a lookup
that chooses among valid candidates under P0, P1 or P2.

Set dueling
-----------

Each class *c* has three counters in every slice: A (P0 against P1), B (P2
against LRU) and R (the second round). The round-one winners are
``wa`` = P1 when A >= 512 and P0 otherwise, and ``wb`` = LRU when B >= 512
and P2 otherwise. The winner of class *c* is ``wb`` when R >= 512 and ``wa``
otherwise.

An allocation by class *c* in a leader set of policy *L* updates only class
*c*'s counters, as follows:

* A is incremented when *L* is P0 and decremented when *L* is P1.
* B is incremented when *L* is P2 and decremented when *L* is LRU.
* R is incremented when *L* equals ``wa`` and decremented when *L* equals
  ``wb``, with ``wa`` and ``wb`` taken before this allocation changes A or B.

Allocations in follower sets change no counter. ``SREG_WINNERS`` shows each
class's winner.

Epochs and escape points
------------------------

An epoch is 2\ :sup:`N` allocations into the slice, where N is the value of
``REG_EPOCH_LOG2`` when the epoch ends. At the end of an epoch, for *k* = 0
to ``NUM_WAYS`` - 1:

* ``E[k]`` = N + 1 when ``H[k]`` is 0
* ``E[k]`` = max(0, N - ceil(log2(``H[k]``))) otherwise

The points are taken from the histogram as follows:

#. The lower edge z is the smallest position *k* from 1 to ``NUM_WAYS`` - 1
   with ``H[k]`` < ``H[k-1]``, compared on the counted values, not rounded.
   ``H[k]`` counts the blocks that hit beyond position *k* in the epoch, so
   z is the shallowest position at which a block made its last hit of the
   epoch, and one such block is enough.
#. ep0 = max(1, z - 1), the deepest position above the lower edge.
#. A rise is a position *k* from 1 to ``NUM_WAYS`` - 1 with ``E[k]`` >
   ``E[k-1]``. ep1 is the smallest rise above ep0 and ep2 the second
   smallest.
#. A point that is not found takes its reset value. ep0 is 1 when there is
   no lower edge, which happens only with an empty histogram, because
   ``H[NUM_WAYS-1]`` is always 0. ep1 is ``NUM_WAYS``/4 when no rise lies
   above ep0, and ep2 is ``NUM_WAYS``/2 when fewer than two do.

The points therefore need not be in order. Each policy uses only its own
point, so this does no harm.

Then the histogram and the fill count clear and the epoch number
increments. The new points and the new epoch number apply to every lookup
that reaches victim choice after the allocation that ended the epoch.

As an example, with N = 10 and ``H`` = (40, 40, 3, 0, ...) for eight ways,
``E`` = (4, 4, 8, 11, 11, 11, 11, 11). The lower edge is at 2, so ep0 = 1.
Rises above 1 are at 2 and 3, so ep1 = 2 and ep2 = 3. When every hit of the
epoch landed at position 6 instead, ``H`` = (6, 6, 6, 6, 6, 6, 0, 0), the
lower edge is at 6 and ep0 = 5. The only rise above 5 is at 6, so ep1 = 6
and ep2 takes its reset value 4.

No candidate way
----------------

A demand miss that finds no candidate way gets no victim. Its tracker waits
and re-enters when a tracker of the same set retires. When a tracker of the
set retired between the lookup and the moment its wait was recorded, it
re-enters at once, so no wake-up is lost.

A lookup that has found no candidate on its first try and on 4 re-entries
after it blocks the set. From then on no new lookup of that set is admitted,
except that waiter and trackers already chained on lines of the set, until
the waiter has a way. Because no new tracker can then take a way in the set,
the waiter gets a way at the latest when every tracker that owned a way of
the set or was chained on it has retired. The wait is therefore bounded by
``(5 + TRK_NUM - 1) * T_own`` cycles, where ``T_own`` is the bound on one
tracker's own work in `Tracker retirement bound`_.

Same-address and same-resource outcomes
=======================================

A slice looks up one request per cycle. Requests for one line are served one
at a time, in the order in which the slice admits them, whether they come
from a core, the stash port, maintenance or scrub. Which of several ready
requests the slice admits first is decided by its arbiter and is free,
except that the requests of one core to one slice keep their order.

An ``ATOMIC`` is one step of this order like any other request. From its
lookup until its tracker retires, no other request for the line is served
and no other tracker takes the atomic's way as its victim, so nothing
observes the line between the read and the write of the operation.

A request that finds an active tracker for its line is chained and re-enters
when that tracker retires. These rules decide where it is chained:

* It is chained behind the youngest tracker that requested the same line.
  When there is none, it is chained behind the tracker whose victim is the
  line, until that victim has left its way (see `Waiting for a grant`_). A
  tracker that allocates a way therefore heads two chains, one for its own
  line and one for its victim line, and releases the second once its victim
  is in the eviction buffer or needed no write.
* Every retirement releases the trackers chained behind it, also when the
  tracker finished at its own lookup (an ``EVICT``, or a ``WRITEBACK``
  answered with ``WB_STALE``).
* A set/way operation has no line until its lookup hands it the line of its
  way. It then joins that line's chain as an evicting tracker does: it heads
  the chain when the line has none, and otherwise holds the chain's waiting
  requests until it retires. An operation that drops the line at its lookup,
  with no snoop and no write left, joins no chain.
* A re-entry is not compared with trackers again, because it heads its
  chain. Its line can still have been chosen as another tracker's victim
  while it waited, with the back-invalidation in flight. Such a request is
  held and re-enters only after the evicting tracker has released the
  victim line or retired, so it then misses, or waits for the
  eviction-buffer write of its line. This holds
  also for a request that was waiting for an eviction-buffer write of the
  line when the victim was chosen, because a clean operation leaves the line
  in its way.
* Requests that are ready to re-enter are offered oldest first, in the
  order in which their trackers were allocated. A request whose set is
  blocked by a no-candidate waiter is passed over.
* A wait never misses its wake-up. When the predecessor retired or
  released the victim line, the
  eviction-buffer write completed or a tracker of the set retired between
  the lookup's compare and the recording of its wait, the request re-enters
  at once.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Requests for one line from several cores
     - Served one at a time in admission order. Each later request sees the
       directory as the earlier one left it
   * - Requests for different lines of one set
     - Looked up in admission order. A younger lookup sees the tag and
       replacement updates of every older one
   * - Responses to different requests of one core
     - Order is free
   * - Snoops of different lines to one core
     - Order is free
   * - ``WRITEBACK`` crossing a snoop of the line
     - The core answers the snoop from its write-back buffer with data
       (shared 0, data 1). The snooping tracker takes the dirty data, and the
       ``WRITEBACK`` then gets ``WB_STALE``
   * - ``EVICT`` crossing a snoop of the line
     - The core answers as I (shared 0, data 0). The ``EVICT`` later finds
       the core already removed and changes nothing
   * - ``UPGRADE`` from two cores holding the line in S
     - The first admitted wins. Its tracker sends ``SNP_INV`` to the other
       core, which answers from S and goes to I, and then sends ``COMP``.
       The second upgrade finds its core no longer recorded and is served as
       ``RD_UNIQUE``. It snoops the winner with ``SNP_INV`` and sends
       ``DATA_E`` with the winner's data when the winner had it in M
   * - Back-invalidation of a line while the same core's ``UPGRADE`` of it is
       in flight
     - The core answers the ``SNP_INV`` from S and goes to I. The upgrade
       then misses, allocates and is served as ``RD_UNIQUE`` with
       ``DATA_E``
   * - Read, write or ``ATOMIC`` of a line whose write to memory is still in
       the eviction buffer
     - The request waits until memory has answered that write, and then
       looks the line up again. It reads memory again unless a clean left
       the line in the array
   * - ``ATOMIC`` of one line from several cores
     - Performed one at a time in admission order. Each operation acts on the
       value that the one before it left, so no update is lost. The
       ``DATA_AT`` answers to different cores have no order among themselves
   * - ``ATOMIC`` from a core that holds the line in S, E or M
     - The core gets ``SNP_INV`` for its own copy while its ``ATOMIC`` is
       outstanding and answers from its state, with the line when it is in
       M. The operation acts on the returned data, and the core ends in I
   * - ``ATOMIC`` while another core holds the line in M
     - ``SNP_INV`` to the holder. Its data is written to the array with the
       dirty bit set, the operation acts on that data, and the holder ends
       in I
   * - ``ATOMIC`` and a read or ``UPGRADE`` of the line from another core
     - Admission order. When the read or upgrade is first, the atomic waits
       for its ``COMP_ACK`` and then invalidates the new holder. When the
       atomic is first, the read or upgrade waits until the atomic's tracker
       retires and finds the new value with no core recorded. An
       ``UPGRADE`` from a core that the atomic invalidated is served as
       ``RD_UNIQUE``
   * - ``ATOMIC`` and a ``WRITEBACK`` of the line from another core
     - When the ``WRITEBACK`` is first, it gets ``WB_GO``, its data is
       written to the array with the dirty bit set, and the atomic then
       finds no holder and acts on that data. When the atomic is first, its
       ``SNP_INV`` is answered from the write-back buffer with the data, the
       atomic acts on that data, and the ``WRITEBACK`` gets ``WB_STALE``
   * - ``ATOMIC`` and an ``EVICT`` of the line from another core
     - An ``EVICT`` that is first removes its core, which then gets no
       snoop. One that crosses the atomic's ``SNP_INV`` is handled as
       ``EVICT`` crossing a snoop of the line
   * - ``ATOMIC`` of a line that another tracker has chosen as its victim
     - The holders of the line, the requester included, answer the
       back-invalidation as any snoop. The atomic waits until the evicting
       tracker has released the victim line or retired, and until memory
       has answered the write of the line when it was dirty. It then misses
       and fills the line from memory
   * - Victim choice versus a line under an atomic
     - A way that an atomic's tracker owns is never a candidate, so the line
       is not back-invalidated or evicted until that tracker retires. After
       a fill read error the tracker still owns the invalid way until its
       ``AT_DATA`` arrives
   * - Re-run of an atomic or partial stash write after an uncorrectable
       word in a clean line
     - The tracker gives up the invalidated way before it re-enters, so the
       re-run can choose that way as its victim and, with a one-way class
       mask, does not wait on itself. The request re-runs at most once. The
       outcome of a second uncorrectable word is given under `Errors`_
   * - ``AT_GO`` versus ``DATA_AT`` and versus the ``SNP_INV`` of the
       requester's own copy
     - Either order. A ``DATA_AT`` with the error flag can arrive before
       ``AT_GO``, and the core still answers the ``AT_GO`` with its
       ``AT_DATA``
   * - ``ATOMIC`` and a device write of the line, with or without the stash
       hint
     - Admission order. A write that is first is performed before the
       operation, which acts on the device's bytes. One that comes later
       waits until the atomic's tracker retires and is merged over the new
       value
   * - Snoop of another request reaching a core whose ``ATOMIC`` of the line
       is outstanding
     - The core answers from its state as the snoop table gives, and the
       ``ATOMIC`` goes on unchanged. The atomic is served after that
       request and acts on the line as that request left it
   * - ``ATOMIC`` and a device read of the line
     - Admission order. A device read that comes later returns the new
       value
   * - ``ATOMIC`` and a maintenance operation or scrub step on the line
     - Admission order. A clean that comes later writes the new value to
       memory. An invalidate that comes later discards it, so memory keeps
       its older copy. A set/way operation or scrub step that comes later
       waits for the atomic's tracker to retire, as for any owned way. An
       operation or step that is first acts on the line before the atomic,
       which then finds the line as that operation left it
   * - ``AT_DATA`` sent while its ``ATOMIC`` waits behind another request
       for the line
     - The operand is kept by the tracker, and the operation is performed
       when the atomic's turn comes
   * - Stash write versus core copies of the line
     - Every core copy is invalidated before the write is performed. Dirty
       data from an M holder is merged under the device's bytes
   * - Device read versus a core holding the line in E or M
     - ``SNP_SHARED`` to the holder. Dirty data is returned to the device and
       written to the array with the dirty bit set
   * - Maintenance or scrub versus an in-flight miss or snoop of the line
     - The operation is chained behind the tracker and acts on the line as
       that tracker leaves it. A clean completes only after memory has
       acknowledged the data
   * - Set/way maintenance or scrub of a way that a tracker owns
     - The operation waits for that tracker to retire and then re-enters
   * - Way-mask change versus lines outside the new mask
     - The lines stay and keep hitting until they are replaced. A victim
       already chosen stays chosen
   * - Quota lowered below a class's trackers in use
     - The trackers keep running. New requests of the class wait until the
       count is below the quota
   * - Epoch end during a leader-set fill
     - The fill keeps its victim and counts in the new epoch
   * - Demand miss with no candidate way
     - Waits as given under `No candidate way`_
   * - APB read of a counter that is counting
     - The value of one cycle during the access is returned

Errors
======

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Tag entry single-bit error
     - Corrected, written back and logged (``ERR_TAG_CE``). The lookup is
       replayed once and compares on the corrected entry
   * - Single-bit error again on the replay
     - Logged as ``ERR_TAG_HARD``. The lookup completes with the corrected
       entry and is not replayed again
   * - Tag entry double-bit error
     - Logged (``ERR_TAG_UE``) and rewritten as invalid. The lookup treats
       the way as invalid. A dirty line held there is lost, and the log
       marks it. Cores holding the line are not told, because its address
       is unknown
   * - Data single-bit error
     - Corrected on the way out and logged (``ERR_DATA_CE``)
   * - Data double-bit error on a read hit
     - ``DATA_S`` or ``DATA_E`` with the error flag, logged
       (``ERR_DATA_UE``). The core stays in I and is not added to the
       core-valid vector. The line stays in the array as it was
   * - Data double-bit error in a dirty victim
     - Logged and written back to memory unchanged
   * - Partial write into a dirty line with an uncorrectable word
     - A word that had an uncorrectable error and is not fully overwritten is
       written back with the poison code: the merged data with its SECDED
       check byte XOR ``0x03``, which reads as uncorrectable. A fully
       overwritten word, and a word that had a corrected error, are written
       clean. The merge read logs its error as a read does
   * - Partial write or atomic that reads a clean line (dirty bit clear) with
       an uncorrectable word
     - Nothing is written. The way is invalidated without a write-back, which
       lowers the occupancy of its class, and the error is logged
       (``ERR_DATA_UE``). The tracker gives up the way before the request is
       looked up again, so the re-run's victim choice can take that way. The
       request then misses and is served from memory's copy as a miss of its
       kind. An atomic gets no second ``AT_GO``
   * - The re-run finds an uncorrectable word again in the clean line it has
       just filled
     - A request re-runs at most once. Nothing is written, the way is
       invalidated without a write-back and the error is logged
       (``ERR_DATA_UE``) again. An atomic is answered with a ``DATA_AT`` that
       has the error flag. A partial stash write sends the device's bytes to
       memory with their own strobes through the eviction buffer, as after a
       failed merge read
   * - Atomic whose 64-bit word holding the operand is uncorrectable in a
       dirty line
     - Nothing is written, the word stays poisoned and the line stays dirty.
       ``DATA_AT`` has the error flag, and the error is logged
       (``ERR_DATA_UE``)
   * - Atomic in a dirty line whose uncorrectable words do not hold the
       operand
     - The operation is performed and answered without error. The
       uncorrectable words are written back with the poison code, as for a
       partial write, and the error is logged (``ERR_DATA_UE``)
   * - Atomic with a func of 10 to 15, or an offset that is not a multiple
       of 2\ :sup:`size`
     - The lookup and its work run as usual, so holders are invalidated and
       a miss is filled. The line is then neither read for the operation nor
       written, and its dirty bit is unchanged. ``DATA_AT`` has the error
       flag, and the error is logged (``ERR_PROTOCOL``, kind 6)
   * - Memory read error
     - ``DATA_E`` with the error flag, or ``DATA_AT`` with the error flag for
       an atomic, which is then not performed. The way returns to invalid,
       logged (``ERR_MEM_RD``). The requester is not recorded. An atomic's
       tracker keeps the line, and owns its invalid way, until its
       ``AT_DATA`` has arrived
   * - Memory write error
     - Logged (``ERR_MEM_WR``), the eviction-buffer entry is freed and the
       data written is lost. What later reads return is given under
       `Memory master`_
   * - Replacement state parity error
     - The set's replacement state is reset as after the initialization
       sweep and logged (``ERR_REPL_PARITY``)
   * - Unexpected message from a core
     - Dropped, credit returned, logged (``ERR_PROTOCOL``)

A requester that gets error-flagged data is removed from the core-valid
vector, so an ``UPGRADE`` answered that way leaves the core out of it too.
The holders that an atomic invalidated stay invalidated whatever its
outcome.

Because a request re-runs at most once, a way with a permanent double-bit
fault costs an atomic or a partial stash write one extra fill. The atomic is
then answered with the error flag, and the stash write's bytes go to memory.

Maintenance
===========

A maintenance operation acts on each line it covers as the table gives. The
line operations of one maintenance operation run in parallel, in any order,
among core requests, which keep being admitted.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Operation
     - Effect on each valid line covered
   * - Clean
     - A holder recorded in E or M is sent ``SNP_SHARED``. A dirty line, in
       the array or returned by the holder, is written to memory and left
       valid and clean. The holder stays recorded when its answer keeps the
       line. Other holders are not snooped. The line stays valid and clean
       also when memory answers the write with an error
   * - Invalidate
     - Every holder is sent ``SNP_INV`` and the line is invalidated. Dirty
       data, in the array or returned by a holder, is discarded, so memory
       keeps its older copy
   * - Clean and invalidate
     - Every holder is sent ``SNP_INV``. Dirty data, in the array or returned
       by a holder, is written to memory, and the line is invalidated

A way that holds no valid line is left alone. An invalidated line lowers the
occupancy of its owning class by one. Maintenance lookups count in
``SREG_LOOKUPS`` and their snoops in ``SREG_SNOOPS``, their writes to memory
count in ``SREG_WRITEBACKS``, and they change no replacement state and no
other counter. How many lookups an operation adds is free.

Scopes
------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Scope
     - Lines covered
   * - Set/way
     - The line in way ``REG_MNT_SETWAY`` of the given set of the given slice
   * - All
     - The line in every way of every set of every slice
   * - Range
     - Every line whose address lies between the first and the last line
       address, both included, in whichever slice it lives

Each slice walks its own lines. An all operation, and a range of more than
``NUM_SLICES * NUM_SETS * NUM_WAYS`` lines, visit every set and way of the
slice. A smaller range visits, for each aligned group of ``NUM_SLICES`` lines
inside it, the one line of the group that the slice holds.

A line that is filled after the walk has visited its set and way, or its
address, is not covered. A line that is being filled when the walk visits it
is covered, as given below.

Same-line rules
---------------

* A line operation by address that finds an active tracker for its line is
  chained behind it, like a core request, and acts on the line as that
  tracker leaves it. A range operation therefore covers a line filled by a
  miss that was in flight when the walk reached it.
* A line operation by set and way learns its line from the tag entry. When a
  tracker owns the way (a fill in flight, a hit being served, a snoop
  flow), the operation waits until a tracker of that set retires and then
  looks the way up again. It never acts on a way while a tracker owns it, so
  an older write can never overwrite the data of a newer owner.
* From its lookup until it retires, a line operation that must snoop or write
  holds the line like any tracker: requests for the line are chained behind
  it.
* A line that already sits in the eviction buffer is not in any way. Its
  write is still covered by the completion rule below.

Completion
----------

An operation completes when every slice that takes part has finished. A
set/way operation involves the named slice only; all and range operations
involve every slice. A slice has finished an invalidate once its last line
operation has retired. A slice has finished a clean or a clean-and-invalidate
once its last line operation has retired and memory has answered the write
of every eviction-buffer entry that was in use in that cycle. The operation's
completion (busy clear, done and interrupt status bit 1 set) follows the last
slice's finish by at most 4 cycles.

A start is refused during the initialization sweep, so no operation reads
unswept tags. A reset abandons a running operation, and ``REG_MNT_STATUS``
reads 0 after it.

Patrol scrub
------------

While ``REG_SCRUB_CTRL`` bit 0 is set, each slice scrubs one way of one set
per step. A step's lookup is admitted at least ``REG_SCRUB_INTERVAL`` + 1
cycles after the previous step's lookup, and never before that lookup's
result is back, which is 6 cycles after it was admitted. With nothing else to
admit and no tracker needed, steps are exactly max(``REG_SCRUB_INTERVAL`` + 1,
6) cycles apart. A step that needs a tracker ends when its tracker is
admitted. The
steps visit sets 0 to ``NUM_SETS`` - 1 of way 0, then of way 1, and so on,
and start again at set 0 of way 0. Clearing the enable stops the walk after
the step in flight, and setting it again continues where it stopped. Reset
starts the walk again at set 0 of way 0.

A step looks up its set. When the way holds a valid line that no tracker
owns, its data is read and checked. A step whose way a tracker owns waits
for that tracker, as a set/way maintenance operation does.

The read and check of a line take a snoop-driven tracker. While a
maintenance operation runs in the slice, from the cycle the slice starts it
until the slice has finished it, a step that needs a tracker waits and is
admitted only afterwards. A scrub tracker admitted before the start runs
to its end. This leaves both snoop-driven trackers to the operation, at the
cost of a scrub pause as long as the operation.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Data read by scrub
     - Outcome
   * - No error
     - Nothing changes
   * - Single-bit errors only
     - The corrected line is written back to the array, and the error is
       logged as ``ERR_DATA_CE`` with the line's set, way and line address
   * - A double-bit error
     - Logged as ``ERR_DATA_UE`` with the line's set, way and line address.
       The line is left as it is

Scrub never snoops, never changes a tag entry except to correct a
single-bit tag error, as any lookup does, and changes no replacement state.
Its lookups count in ``SREG_LOOKUPS``. Core requests, re-entries,
maintenance and stash operations go ahead of scrub at admission.

Reset and initialization
========================

While ``rst_n`` is low, every control flop of the block is in reset. All
valid outputs, credit outputs, ready outputs, ``apb_pready`` and ``irq`` are
low, and no port accepts a transfer. Everything in flight is abandoned, and
the data in the array and buffers is lost. The block has one clock and one
reset domain, so it has no partial reset. The core models, the memory model
and the device model must be reset with the block, and a core returns its
initial credits as given under `Credits`_. A reset of the block alone while
cores hold lines or memory has bursts in flight is not supported. An atomic in
flight is abandoned like any other request. Whether its write reached the
array makes no difference, because no line is valid after the sweep. The core
gets no ``DATA_AT`` for it, and the reset core model sends no ``AT_DATA`` for
an ``AT_GO`` it got before the reset.

When ``rst_n`` rises, each slice sweeps its tag and replacement banks. Every
entry is written invalid with a correct code, and the replacement state is
set as given under Replacement. The four banks sweep in parallel, so the
sweep takes ``NUM_SETS``/4 cycles plus a few cycles of pipeline (512 cycles
at 2,048 sets). The data array needs no sweep, because no line is read before
it is filled. During the sweep:

* no core credit is returned, so no request can be sent
* the stash port holds ``stash_awready``, ``stash_wready`` and
  ``stash_arready`` low
* maintenance cannot be started
* APB answers normally, and ``REG_INIT_STATUS`` shows the progress
* ``mem_rready`` and ``mem_bready`` are high, and no burst is issued

Once every slice has finished, the block returns its initial credits to
every core on every up channel, as pulses in consecutive cycles starting at
the same cycle for all cores and channels. A core may send a flit in the
first cycle after its first credit pulse, and the block takes it and looks
it up without any further wait. The register block, scrub and maintenance
are also usable from that point. The stash port can raise ``stash_awready``,
``stash_wready`` and ``stash_arready`` from the cycle of the first credit
pulse, and it takes a transfer offered in that cycle.

Latency targets
===============

Acceptance is the cycle in which the slice admits a request. Unloaded, a
slice admits a request 2 cycles after its REQ flit is at the core port, and
a read hit delivers its first DAT down beat at the core port within 12
cycles of acceptance.

Under saturating read hits from every core, each slice sends data toward
the cores in at least 90% of cycles. This target assumes that every core
keeps 16 reads outstanding to lines of its own, spread over every slice,
grants 15 DAT down credits and returns the credit of each beat in the cycle
after the beat. A core's read-hit latency at the 99th percentile stays
within twice its unloaded value while the other cores stream misses in
other classes, provided the quotas of the other classes add up to at most
61 minus the number of requests the measured core keeps outstanding in one
slice.

Unloaded, an ``ATOMIC`` that hits a line no core holds delivers its first
``DATA_AT`` beat at the core port within 24 cycles of acceptance, when the
core sends ``AT_DATA`` in the cycle after ``AT_GO`` reaches it. Atomics from
16 cores to one line, each core keeping one outstanding and answering each
``AT_GO`` in the next cycle, with reads of other lines of the same set mixed
in, are performed at a rate of at least one per 20 cycles.

A read miss delivers its first ``DATA`` beat at the core port at most 4
cycles after the first R beat of its line at the memory master, or after
the second R beat when the two are not in consecutive cycles, provided the
DAT down channel toward that core is free and the slice's data-out queue
has room for the line. The data does not wait for the array write of the
line, for the read of its victim or for the back-invalidation of the
victim's holders.

The slice posts its request for the DAT down channel with the first R
beat. When the second beat does not follow in the next cycle, that request
finds no line and is dropped, and the slice posts it again with the second
beat. A gap between the beats therefore delays the line by the gap alone.

The data-out queue holds 16 lines. Every admitted read and ``ATOMIC``
reserves an entry in it, which a hit keeps until its line leaves and a miss
gives back at its lookup. Under saturating read hits all entries can be
reserved or in use. A fill, or the ``DATA_AT`` of an atomic that missed,
that finds no room waits in its tracker, and from then on the slice admits
no read or atomic until the queue has taken that line. The first
``DATA`` beat then reaches the core at most ``T_out`` cycles (see Tracker
retirement bound) after the second R beat, so a fill never waits for hits
without limit.

Trackers
========

Each slice has 64 trackers in three pools. A request holds one tracker from
its admission to its retirement and is not admitted while its pool has no
free tracker.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Pool
     - Trackers
     - Used by
   * - General
     - 61
     - Core reads, upgrades and atomics, stash operations, and write-backs
       and evicts when the write-back pool is in use. Class quotas apply
       here
   * - Write-back
     - 1
     - Core ``WRITEBACK`` and ``EVICT``
   * - Snoop-driven
     - 2
     - Maintenance line operations and patrol scrub

The write-back reserve keeps a tracker that no read can take, so a core can
give up a dirty line while every general tracker is held, also when its
class is at its quota. The snoop-driven reserve lets maintenance and scrub
progress under any load of core requests. It holds two trackers, so a flush
keeps two line operations in flight. Scrub takes no tracker of this pool
while a maintenance operation runs in its slice (see Patrol scrub). The
message model of the core port shows the pools free of deadlock with one
write-back tracker, and also with none.

A tracker whose last owed message is a ``COMP_ACK`` retires at most 2 cycles
after the later of the ``COMP_ACK`` arriving at the slice, its line being
written to the data array (where it writes one) and its final directory write
being taken by the tag array. A write-back tracker retires at most 2 cycles
after its line is written to the data array. An atomic's tracker retires at
most 2 cycles after the latest of its ``AT_DATA`` arriving, its line being
written to the data array (where the operation writes), its final directory
write being taken and its ``DATA_AT`` being taken by the data-out queue. It
never retires before its ``AT_DATA`` has arrived, on any path, so a late
``AT_DATA`` always finds its own tracker. A line counts as written when the
data array sends it to the RAM, not when it enters a write queue, so a hit
that reads the way after the retirement gets the new line.

A fill issues its final directory write once both R beats of its line have
arrived and its victim and snoops are done. The write waits for neither the
``COMP_ACK`` nor the array write, so for a miss without a victim both writes
are normally done before the ``COMP_ACK`` arrives. When either beat carries an
error, this write returns the way to invalid without the requester, and no
array write is made. A write-back issues its final directory write when its
line arrives. An atomic issues it once the read-modify-write has reported
whether it wrote, so that the write can set the dirty bit, or once its lookup
work is done when the operation is not performed. Other trackers issue that
write after their last message and retire once it is taken. Every tracker
keeps each request for its line chained until the tag array has taken its
final directory write, so a request for the line admitted after a retirement
always sees the new entry.

Memory bandwidth regulator
==========================

Each slice limits the memory bandwidth that each class of service takes
through its memory master, so that a class that streams misses cannot fill
the memory's queues and raise the miss latency of the other classes. The
limit is a token bucket per class in every slice. A tracker whose work sends
lines to or from memory asks the regulator once and is charged at its grant
for every line of that work. While its class is over its limit, the ask is
held. A held read waits before its AXI read is issued, and a held device
write waits before it enters the eviction buffer. A write that has entered
the eviction buffer is never held, so the buffer always drains.

The limit applies per slice. Lines hash evenly over the slices, so a class
can take up to ``NUM_SLICES`` times its rate from the whole block. After
reset every class is unregulated, and a class that is not regulated still
asks and is granted as soon as the arbiter reaches it.

Settings
--------

Each class has one register, ``REG_MBW``\ (*c*) (see `Global registers`_),
with three fields.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Field
     - Bits
     - Meaning
   * - ``RATE``
     - ``[7:0]``
     - Refill of (``RATE`` + 1)/256 lines per cycle in each slice
   * - ``BURST``
     - ``[13:8]``
     - Largest balance, ``BURST`` + 1 lines
   * - ``EN``
     - 16
     - Regulate the class. While it is clear, the class is never held and its
       balance stays full

Every value is legal. The smallest rate is 1/256 of a line per cycle, so no
setting stops a class. A write whose APB access phase completes in cycle *t*
is used by every slice from cycle *t* + 2 on.

Balance
-------

Each slice keeps a balance per class in units of 1/256 of a line. A grant
charges its class *k* lines, where *k* is 1 or 2, and the charge and the
refill are applied together at the end of the cycle. With ``CAP`` =
256 * (``BURST`` + 1):

* While ``EN`` is clear, the next balance is ``CAP``.
* While ``EN`` is set, the next balance is
  min(balance + ``RATE`` + 1 - 256 * *k*, ``CAP``), with *k* = 0 in a cycle
  in which the class is not granted.

A class is allowed in a cycle when ``EN`` is clear or its balance is zero or
more. Only an allowed class is granted, and at most one grant is made per
slice and cycle, so the balance never falls below -512 (two lines). In the
first cycle in which a slice uses new settings, the balance is still the
one formed under the old settings, and the cap of the new ones applies from
its update at the end of that cycle. Over any *n* consecutive cycles that
start after that first cycle, in which the settings of a regulated class
do not change, a slice charges that class at most ``BURST`` + 3 +
*n* (``RATE`` + 1)/256 lines. A class that has been charged becomes allowed
again within 2 * ceil(256/(``RATE`` + 1)) cycles.

The charge is counted at the grant. A read's AXI read is issued in the cycle
of its grant, so each ``AR`` handshake at the memory port of a slice follows
the grant of its tracker (``ARID``). A victim's write can reach memory before
the grant that pays for it (see `Waiting for a grant`_).

Charges
-------

A tracker asks once its lookup has decided the work, and the victim, if
any, is known. A request that is chained, or that waits for a way or an
eviction-buffer write, asks only after the lookup that decides its work.
The charge is the sum of a read line and a write line from this table.

.. list-table::
   :header-rows: 1
   :widths: 50 15 35

   * - Work of the tracker
     - Read line
     - Write line
   * - A core read (``RD_SHARED``, ``RD_UNIQUE``, or ``UPGRADE`` served as
       a read) or an ``ATOMIC`` that misses, and the re-run as a miss after
       an uncorrectable error in a clean line
     - 1
     - 1 when the victim needs an eviction-buffer entry
   * - Device read that misses
     - 1
     - 0
   * - Partial device write with the stash hint that misses
     - 1
     - 1 when the victim needs an eviction-buffer entry
   * - Whole-line device write with the stash hint that misses
     - 0
     - 1 when the victim needs an eviction-buffer entry, and no ask
       otherwise
   * - Device write without the stash hint whose line is not resident
     - 0
     - 1
   * - ``WRITEBACK``, ``EVICT``, any hit, device writes that find the line,
       maintenance and scrub
     - no ask
     - no ask

A victim needs an eviction-buffer entry when it is dirty or a core holds it
in E or M, as recorded in the directory at the lookup. Such a victim is
charged even when its holder answers the back-invalidation with clean data.
Every write is charged to the class of the tracker whose work caused it, so
one class's writes never hold back another class.

Every device line operation, read or write, with or without the stash hint,
takes its tracker in the class held in ``REG_STASH_CLASS`` when the stash
unit issues the operation. It counts against that class's tracker quota and
is charged to that class.

A re-run as a miss after an uncorrectable error asks again and is charged
again. An AXI error response gives no charge back. When the merge read of a
partial device write fails, the device's bytes go to memory with no further
ask.

Grant order
-----------

Each slice grants at most one ask per cycle. It chooses, in round-robin
order, among the allowed classes that have asks, and then, in round-robin
order over the tracker numbers with a pointer of that class's own, among the
class's asks. A grant whose work reads memory also needs the memory master
to take the AXI read. Between two grants of a class that asks and is allowed
throughout, at most 15 grants go to other classes. The pointer of a class
passes each tracker at most once before it reaches a waiting ask, so an ask
waits behind at most 63 grants of its own class. Trackers are allocated
afresh as the class's misses retire, so an ask can wait behind more grants
of its class than the class holds trackers at any one time.

Waiting for a grant
-------------------

A held ask delays only the work that follows its grant.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Work
     - What waits for the grant
   * - Core read, ``ATOMIC``, device read or partial hinted device write
       that misses
     - The AXI read of the line, and so the fill and the answer
   * - Device write without the stash hint whose line is not resident
     - Its entry into the eviction buffer, and so the moment it is
       performed and its ``BRESP``
   * - Whole-line hinted device write that misses with a victim that needs
       an eviction-buffer entry
     - The retirement of its tracker

Hits, snoops, ``WRITEBACK`` and ``EVICT``, the choice of a victim and its
eviction-buffer entry, the back-invalidation of the victim, the victim's
move into the eviction buffer and its write to memory never wait for a
grant.

A tracker whose ask is held keeps its own line, so a request for that line
is chained behind it as behind any miss. Its victim line is released as
soon as the victim has left its way: every back-invalidation is answered and
the victim's data is in the eviction buffer, or the victim turned out to
need no write. From then on the tracker is no longer compared with requests
for the victim line, and the requests that were chained behind it for that
line re-enter as they would at its retirement. Such a request waits for the eviction-buffer write of
the line when the buffer holds it, and otherwise misses and reads memory.
This release is made for every tracker, whether its ask is held or not.

Changing the settings
---------------------

A settings change never loses, repeats or charges twice an ask. From the
cycle in which a slice uses new settings:

* a new ``RATE`` applies to the next refill;
* a smaller ``BURST`` clamps the balance at the next update;
* setting ``EN`` starts the class with a full balance, because its balance
  was full while ``EN`` was clear;
* clearing ``EN`` allows the class at once, so its held asks can be granted
  in that cycle.

A reset of the block returns every register to its reset value and every
balance to full. Held asks are lost with their trackers, as all tracker
state is.

Counters
--------

Each slice counts, per class, the lines charged for reads
(``SREG_MBW_RD``), the lines charged for writes (``SREG_MBW_WR``), and the
cycles in which the class was not allowed and had an ask waiting in the
cycle before (``SREG_MBW_HELD``). The held count therefore includes the
cycle after a grant that took the class's last waiting ask and its
balance below zero. They are event counters of the slice window (see
`Slice windows`_). The read and write counters count at the grant, so once
the block is idle they hold exactly the sums of the table in `Charges`_.
``SREG_MBW_HELD`` stays 0 for a class that is not regulated.

Tracker retirement bound
========================

Every tracker retires within a bound set by the memory and core response
limits of the environment. Once you know those limits, the bound follows
from the formula below. Terms marked as assumptions are requirements on the
memory and core models, not properties of the block.

.. list-table::
   :header-rows: 1
   :widths: 15 55 30

   * - Term
     - Meaning
     - Source
   * - ``L_mem``
     - Cycles from ``ARVALID`` or ``AWVALID`` until the last R beat or the B
       response of that burst, including any backpressure
     - Assumption on the memory
   * - ``L_core``
     - Cycles from a snoop, response or data line reaching a core until its
       answer (``SNP_RESP`` with data, ``COMP_ACK``, write-back data or
       ``AT_DATA``) has been sent, including waits for credits
     - Assumption on the core
   * - ``L_cred``
     - Cycles a core takes to return a credit for a down channel once a flit
       has arrived
     - Assumption on the core
   * - ``T_pipe``
     - 6 cycles, admission to the replacement update (P0 to P5)
     - Block
   * - ``T_snp``
     - ``NUM_CORES`` + ``L_core``. One snoop is sent per cycle, and the last
       answer arrives ``L_core`` after the last snoop
     - Block and assumption
   * - ``T_evb``
     - ``L_mem`` + 2 * ``EVB_NUM``. Waiting for a free eviction-buffer
       entry, when all 64 are queued to memory ahead of it
     - Block and assumption
   * - ``T_out``
     - 2 * ``TRK_NUM`` + 2 * ``NUM_SLICES`` + ``L_cred``. Waiting for the
       slice's data-out queue and the core port's arbiter
     - Block and assumption
   * - ``T_mrg``
     - 16 * ``TRK_NUM``. Waiting for the merge slot of the data array and
       using it, when every other tracker has an atomic or a partial write
       queued for the slot, each holding it for at most 16 cycles
     - Block
   * - ``C``
     - min(2 * ``NUM_CORES`` + 66, ``TRK_NUM``), the longest chain on one
       line (per core one outstanding request and one ``EVICT``, one
       maintenance and one scrub operation, and the 32 write and 32 read line
       operations that the stash port can have in the slices). Every chained
       request holds a tracker, so a chain is never longer than ``TRK_NUM``
     - Block

One tracker's own work, from its first lookup to retirement, is bounded by:

``T_own = T_pipe + T_evb + max(L_mem, T_snp) + T_out + L_core``

A tracker of a regulated class also waits for its grant (see `Memory
bandwidth regulator`_). Each ask of such a tracker adds

``T_mbw = TRK_NUM * (2 * ceil(256 / (RATE + 1)) + 20)``

to ``T_own``, where ``RATE`` is the class's setting. It counts at most 63
grants of the class ahead of the ask and the ask's own, each after a refill
of up to two lines, up to 15 grants of other classes and the arbiter's
stages, while the memory master takes every AXI read at once. A re-run as a miss asks twice and adds it twice. A class that is
not regulated adds nothing.

A stash write whose memory read fails also waits for a second eviction-buffer
entry and for memory to answer its write, so for it ``T_own`` grows by
``T_evb + L_mem``. Use that larger value for ``T_own`` wherever stash writes
can meet memory read errors.

An atomic's tracker sends ``AT_GO`` when it is allocated, and the ``AT_GO``
waits for the core port no longer than a data line does, so the operand has
arrived within ``T_out + L_core`` of admission. The read-modify-write waits
for that and for the lookup's own work, then for the merge slot, and the
``DATA_AT`` then waits for data out. No ``COMP_ACK`` follows, so an atomic's
own work is bounded by:

``T_own_at = T_pipe + T_evb + max(L_mem, T_snp, T_out + L_core) + T_mrg + T_out``

The same bound holds when the atomic ends with an error, because its
tracker still waits for the ``AT_DATA``. An atomic or partial stash write
that is looked up again after an uncorrectable error in a clean line does
its own work twice and waits for one re-entry in between. It re-runs at most
once, also when the way has a permanent fault. Use the larger of these
values for ``T_own`` wherever atomics can occur.

A request that is ready to re-enter is passed over only by older ones. When
the ingress takes an offered re-entry at least once in every ``R`` cycles,
and no tracker re-enters twice while the request waits, the request
re-enters within ``TRK_NUM * R`` cycles of being ready. With the cycle from
the predecessor's retirement to the request being ready, each wait in a
chain lasts:

``T_reent = TRK_NUM * R + 1``

``R`` depends on the traffic at the ingress (the set interlock, the core age
limit and the return-buffer space of reads), and no bound for it is given
here. A chained tracker waits for at most ``C - 1`` predecessors, so each
tracker retires within:

``T_retire = C * (T_own + T_reent)``

The no-candidate wait adds at most ``(5 + TRK_NUM - 1) * T_own``. A set/way
maintenance or scrub operation that waits for the tracker owning its way
follows the same rule as a no-candidate wait, so it adds the same term.

After a fill read error an atomic keeps its invalid way until it retires.
A miss in that set that waits for a way therefore also waits for the core's
``AT_DATA``. ``T_own_at`` covers that wait through its ``T_out + L_core``
term, so the no-candidate term above holds when ``T_own`` is taken as the
larger value wherever atomics can occur.
