Microarchitecture
=================

Kithara-LLC is a shared, inclusive last-level cache built from identical
slices. Each slice holds 2,048 sets of 16 ways at the default size, keeps the
directory of its lines in the tag entries, runs one tag lookup per cycle and
owns 64 transaction trackers and an AXI4 master toward memory. A fabric at the
top level joins the core ports, the register block and the slices. The block
runs on one clock at 384 MHz (2.604 ns) with one active-low asynchronous
reset.

This page describes how the block is built. What you see at the ports and
registers is specified in the interface specification; where the two differ,
the interface specification is the one to follow.

Top level
---------

``kl_llc`` contains the fabric (``kl_fab``), the register block
(``kl_regs``) and one ``kl_slice`` per slice. The fabric holds the credit
endpoints of every core port, hashes each request to its home slice
(``kl_hash``), routes responses and data toward the slices by the slice field
of the flit, and arbitrates snoops, responses and data toward each core.

.. code-block:: text

      core ports (16)             APB
           |                       |
      +----v-----------------------v----+
      |  kl_fab          kl_regs        |
      +--+------+------+------+---------+
         |      |      |      |    register bus, configuration
      +--v--+ +-v---+     +---v-+
      |slice| |slice| ... |slice|   kl_slice x NUM_SLICES
      +--+--+ +--+--+     +--+--+
         |       |           |
       AXI4    AXI4        AXI4      memory masters

A slice contains these units.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Job
   * - ``kl_ingress``
     - Per-core request buffers, arbitration among re-entries, maintenance,
       stash, core requests and scrub, tracker allocation and admission
       rules
   * - ``kl_pipe``
     - Lookup pipeline P1 to P5: tracker and eviction-buffer compare, tag
       compare, error check, hit or miss, action decision, tag writes.
       ``kl_pipe_hit`` and ``kl_pipe_mnt`` form the P3 actions of core and
       of maintenance lookups, ``kl_pipe_res`` holds the P4 registers and
       the result, and ``kl_pipe_line`` rebuilds line addresses
   * - ``kl_tag``
     - Tag and directory array, replacement-state array, per-bank write
       queues, initialization sweep
   * - ``kl_repl``
     - Victim choice, fill stack, recency, hit histograms, escape points,
       the release register and per-class set dueling
   * - ``kl_data``
     - Data array with SECDED per 64 bits, hit reads, tracker reads and
       writes, the merge slot for device lines and atomics, and the write
       slot for scrub corrections
   * - ``kl_atom``
     - The arithmetic of an atomic on one 64-bit word, two register stages
       inside the merge slot
   * - ``kl_stq``
     - Stash queue in front of the aux arbiter
   * - ``kl_aux_arb``
     - Choice among maintenance, stash and scrub for the aux slot of ingress
   * - ``kl_mnt_walk``, ``kl_scrub``
     - Maintenance walker and patrol scrub, which offer line operations and
       probes to the aux arbiter
   * - ``kl_trk_stash``
     - Device lines and handles of stash operations, their reads toward the
       array and the eviction buffer, and the completion flits
   * - ``kl_trk``
     - 64 trackers with their line buffers, chains, waits and every
       transaction flow. ``kl_trk_table`` holds the entries and chains,
       ``kl_trk_start`` decodes the flow start of a result once for all
       entries, ``kl_trk_flow``, ``kl_trk_step`` and ``kl_trk_fin`` run the
       flows, ``kl_trk_req`` drives the request ports and ``kl_trk_err``
       returns occupancy and logs errors
   * - ``kl_snp``
     - Snoop jobs, one snoop per cycle, response collection
   * - ``kl_evb``
     - 64-line eviction buffer holding dirty data until memory acknowledges
       it
   * - ``kl_axim``
     - AXI4 memory master
   * - ``kl_dout``
     - Return buffer and data-out scheduling toward the fabric
   * - ``kl_qos``
     - Per-class occupancy counters
   * - ``kl_sregs``
     - The slice's counters and error log behind the register bus

Shared primitives carry the prefix ``kl_lib_``: FIFOs, arbiters, SECDED
encoders and decoders, and the RAM and reset-synchronizer wrappers.

The units of a slice and the encodings that pass between them are fixed in
``rtl/slice/kl_slice.v`` and ``rtl/include/kl_slice_defs.vh``.

Lookup pipeline
---------------

Every operation on a line is a lookup. Ingress admits at most one lookup per
cycle and allocates its tracker in the same cycle. The pipeline never stalls
between P1 and D4, so a lookup's timing is fixed once it is admitted.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Cycle
     - Stage
     - Work
   * - 0
     - P0
     - Admission and tracker allocation
   * - 1
     - P1
     - Tag and replacement-state read issued to the set's bank; line compare
       against every tracker and eviction-buffer entry issued; ways owned by
       trackers in the set sampled
   * - 2
     - P2
     - Tag RAM output registered, with queued writes forwarded; compare
       results registered
   * - 3
     - P3
     - Tag compare on raw bits, syndrome check, directory read-out,
       candidate ways handed to the replacement engine
   * - 4
     - P4
     - Hit or miss, victim choice, action decision, hit data read issued,
       tag write queued, result to the tracker
   * - 5
     - P5
     - Replacement-state write queued
   * - 5
     - D0
     - Hit data read registered, data-array slot choice
   * - 6 to 8
     - D1 to D3
     - Data-array address distribution, macro access, data return register
   * - 9
     - D4
     - SECDED check and correction per 64 bits, data-out request posted
   * - 10
     - R0
     - Fabric grant, first beat leaves the slice
   * - 11
     - F0
     - First beat registered at the core port

A read hit therefore delivers its first beat 11 cycles after the slice admits
it, within the 12-cycle budget of the requirements. The hit read is registered
at D0 before it takes its slot, because the result flags of P4 cannot reach
the enables of every macro column in the same cycle. The data-out request is
posted from the D3 announcement of the data array, so the fabric's registered
grant is ready when the corrected line is.

Set interlock
~~~~~~~~~~~~~

Ingress holds back a lookup whose set matches a lookup in P1 to P5. A
lookup's tag and replacement-state writes are queued by P5 and are forwarded
to every later read, so the next lookup of the set sees them. The interlock
means that a victim chosen at P4 is recorded in its tracker before any
younger lookup of that set reads the tags, and it removes any same-cycle loop
through victim choice and the fill-stack update.

Busy ways
~~~~~~~~~

A tracker owns its way from its P4 result until it retires. The pipeline
samples the ways of the set that trackers own at P1 and keeps them busy
through P4, even if the owner retires in between. Because of the set
interlock no new owner of the same set can appear during that window, so the
sample covers every owner. A tracker queues its final directory write before
it retires, and the tag read of a later lookup takes that write from the
queue. Together these rules close the case in which a lookup would evict a
line using a directory entry that a finishing tracker had just changed.

Chains and waits
~~~~~~~~~~~~~~~~

A fresh lookup whose line matches the request line or victim line of an
active tracker chains behind the youngest tracker of that line. Its result is
discarded, and it re-enters, first in priority, when its predecessor retires.
A re-entry does not compare against trackers again, because it is the head of
its chain. A lookup whose line is still in the eviction buffer waits for that
entry's write response and then re-enters.

A miss that finds no candidate way waits for the next retirement of a tracker
in its set. If no tracker of the set is active when the wait is recorded
(counting a retirement in the same cycle), it re-enters at once. After four
attempts that fail, the set is blocked to every new lookup except the waiter,
so a stream of chained requests to another line in the set cannot starve it.

Tag errors
~~~~~~~~~~

A tag entry with a single-bit error is corrected and written back, and the
lookup is replayed once. The replay compares on the corrected entry, and
ingress leaves one cycle empty behind it for that slower compare. An error
seen again on the replay is logged as a hard error. An entry with a
double-bit error is logged and rewritten invalid, and the lookup continues as
a miss.

Admission
---------

Ingress admits a lookup only when all of these hold.

* The initialization sweep is done.
* No lookup of the same set is in P1 to P5, and the set is not blocked for a
  starving waiter.
* The tag bank of the set has room in its write queues for the writes of
  every lookup already in flight to that bank.
* A tracker is free in the lookup's pool, and for the general pool the
  class's quota is not reached.
* For a read or an atomic, an entry of the return buffer can be reserved.
* The data array has not asked for an empty slot.

Priority goes to tracker re-entries, then maintenance, stash and core
requests, then patrol scrub, with an age count so a core's request is not
held back indefinitely. The aux slot (maintenance or stash, chosen in turn by
``kl_aux_arb``) and the core heads take turns when both can be admitted, so
core requests keep flowing during a flush. Scrub goes after the cores unless
it has waited 128 cycles. Among cores the choice is round robin, skipping a
core whose head request cannot be admitted.

Stash path
----------

The stash unit (``kl_stash``) sits at the top level beside the fabric. It
splits each AXI burst into line operations and sends every operation, with
its data, to the line's home slice. The operation is one flit on a bus that
all slices share, with one valid per slice, so the unit issues at most one
line operation per cycle. The bus is credited per slice: each slice grants
one credit for every entry of its stash queue after its tag sweep and
returns one as ingress takes an operation, and the unit sends an operation
only to a slice that has a credit left. A slice always takes what it is
sent, so the bus never stalls, and a slice whose queue stays full holds back
only the operations for itself. The layout is ``STQ_*`` in
``rtl/include/kl_msg.vh``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Contents
   * - op
     - ``OP_DEV_RD``, ``OP_DEV_WR`` (no hint) or ``OP_STASH_WR`` (hint)
   * - handle
     - The unit's slot for the operation. Reads use handles below
       ``STQ_RD_HANDLES``
   * - class
     - ``REG_STASH_CLASS`` for a hinted write, else 0
   * - full
     - Both beats carry every strobe, so the line needs no read
   * - line
     - Line address
   * - strobes, data
     - 64 byte strobes and the 64-byte line, beat 0 in the low half

A slice answers a write with one completion flit (``STC_*``) once the write
is performed, carrying the handle and ``OKAY`` or ``SLVERR``. The unit always
accepts completions, one per slice per cycle. A read is answered with the
two beats of ``DATA_*`` toward the stash destination of the data-out switch.
The flit's RID field carries the handle and the error flag of each beat tells
the unit to answer that beat with ``SLVERR``. A read gets no completion flit.

Inside the unit, accepted write bursts take one of 16 burst entries, and
their W beats are assembled line by line into 32 write slots, each with a
line of data and strobes in a register-file RAM. A slot becomes its ID's
tail when it is filled and records the previous tail as its predecessor, so
the slots of one ID form a chain that is issued one at a time: a slot is
offered only when its predecessor has completed. Burst entries are chained
by ID in the same way, so B responses of one ID keep their order.
Completions are taken as the slices send them, from the slices' registers,
and a slot whose predecessor completed is offered in the next cycle. Each W
beat is registered before it is placed in a slot, so the W handshake
reaches only the beat counter, the burst queue and the valid flags of that
register. A slot is filled from the register one cycle after its beat is
accepted, records the home slice of its line in the same cycle, hashed from
the registered line address, and can be offered in the next cycle.
Read bursts wait in a four-deep queue and are split into 32 read slots kept
as a ring in acceptance order, and each read slot also keeps its line and
home slice until it is issued. A line read is offered from the cycle after
it is split, once its slice is known.

The issue stage (``kl_stash_issue``) counts the credits of every slice and
uses one as an operation is staged. Every slot keeps a registered room flag,
set while its slice has at least two free credits, because an operation
taken in the same cycle is counted only once it is staged. The last free
credit of a slice therefore stays unused, and at most three operations are
on their way to one slice. A round-robin arbiter in each path picks among
the offered slots whose slice has room, and the issue stage takes the write
or the read pick, in turn when both are there, into a stage register. The
write path reads the line from its RAM at its pick, so the data is on the
RAM output while the operation is staged, and the bus register is loaded
from the stage in the next cycle. The unit thus puts the next line of an ID
on the bus three cycles after the cycle in which the completion of the
previous one arrives. Line reads are issued in the order of the picks, which
can differ from the order of acceptance, and data beats are written into a
second RAM by handle and beat. R is returned from the head of the ring once
both beats of its line are in. The unit gives the data-out switch eight beat
credits after the sweep and returns one for every beat it takes.

.. list-table:: Slice ports of the stash path
   :header-rows: 1
   :widths: 25 15 60

   * - Port
     - Direction
     - Meaning
   * - ``stq_valid``
     - in
     - A line operation for this slice is on ``stq_flit``
   * - ``stq_flit[STQ_W-1:0]``
     - in
     - The shared operation flit, driven from a register of the stash unit.
       The slice always takes it
   * - ``slice_stq_credit``
     - out
     - One credit of the slice's stash queue, from a register of the slice
   * - ``slice_stc_valid``
     - out
     - A write completion is on ``slice_stc_flit``, always accepted. Both
       come from registers of the slice, because the stash unit uses them
       in the cycle they arrive
   * - ``slice_stc_flit[STC_W-1:0]``
     - out
     - Handle and response of the completed write

Inside the slice, ``kl_stq`` holds four operations (``STQ_DEPTH``), the head
in a register of its own so that ingress reads it from flops and the others
in a FIFO behind it. It offers its head to ``kl_aux_arb`` as the stash
source, which passes it to the aux slot of ingress in turn with maintenance.
It grants its four credits one per cycle after the tag sweep, and returns
each later credit in the cycle after ingress takes an operation. A credit
therefore comes back to the unit five cycles after it was used at best, and
three credits in use let a slice take up to 0.6 operations per cycle. When
ingress admits the head, the tracker it allocates takes the handle and
whole-line flag, and ``kl_trk_stash`` writes the strobes and data into a RAM
of one line per tracker at the tracker's index. The tracker then runs one of
four flows that the pipeline chooses at P4.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Action
     - Flow
   * - ``ACT_STASH_HIT``
     - Write to a resident line. ``SNP_INV`` goes to every holder. Dirty data
       from an M holder is written to the array first when the write is
       partial. The device line then goes to the merge slot of the data array
   * - ``ACT_STASH_FILL``
     - Hinted write that misses. The victim is handled as for a demand miss.
       Once the victim read has left the array (and, for a partial write,
       the memory line is in and written to the way), the device line goes
       to the merge slot
   * - ``ACT_DEV_MEM``
     - Write without the hint that misses. The device line goes with its
       strobes into an eviction-buffer entry reserved for its own line
   * - ``ACT_DEV_RD``
     - Device read. A hit snoops an E or M holder with ``SNP_SHARED``, writes
       returned dirty data to the array and reads the line toward the stash
       destination. A miss reads memory and sends the line from the tracker
       buffer without writing the array

The merge slot of ``kl_data`` takes one device line at a time. A whole line
is encoded and written in the cycle it arrives when the read slot leaves its
bank free, and otherwise waits in the slot for the next write slot. Either
way it goes ahead of the tracker queue. A partial line first reads its way
in the read slot, after the hit read and ahead of the tracker queue. At D4 the corrected
old line and the device bytes are merged under the strobes and every word is
encoded again, and a word whose old value was uncorrectable and whose bytes
are not all covered is given the poison code. The bank of the merge takes no
other write from the merge read until the merge write. A merge read answers
nothing at D4, apart from its error event. Because the merge can pass the
tracker queue, a tracker sends its line to the merge slot only when no other
request of its own to that way is still queued (its victim read has reached
D4 and its earlier array write is done).

Scrub corrections have a write slot of their own in ``kl_data``. A
corrected line waits there for a write slot after the merge writes and
ahead of the tracker queue.

Maintenance
-----------

The engine is split between the top level and the slices. ``kl_mnt``, in the
register block's reset domain, checks a start, holds busy and done, sends the
operation to every slice that takes part and waits for each one's finish.
Each slice runs a ``kl_mnt_walk`` that turns the operation into line
operations for the aux slot of ingress.

A walker offers its lines as probes. A probe is a lookup without a tracker:
it reads the tags, decides at P4 what the line needs, and acts at once when
the answer is nothing or a plain tag write (an invalidate of a line with no
holder and no dirty data). Its result goes back to the walker. A probe that
finds work for a tracker (a snoop, a write to memory), a way that a tracker
owns, or an active tracker for its line changes nothing and is queued in
the walker's retry queue. Retries go out as normal line operations in the
snoop-driven pool, which run their flows in parallel, up to two at a time.
One probe can be admitted per cycle, and the walk steps through sets before
ways, so neighbouring lookups never meet the set interlock.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Walk
     - Lines offered
   * - Set/way
     - The one way, by set and way (``OP_SW_*``)
   * - All, or a range larger than the slice
     - Every set of way 0, then of way 1 and so on, by set and way. For a
       range the pipeline acts only on lines inside it
   * - Range no larger than the slice
     - The slice's one line of each aligned group of ``NUM_SLICES`` lines
       in the range, by address (``OP_MNT_*``)

A line operation by set and way skips the tracker compare at P1, because it
has no line yet. At P3 it takes the entry of its way. When a tracker owns the
way, the result is a wait for a retirement in the set, as for a miss without
a candidate, so a late write of old data can never follow a newer owner's
data. Otherwise the line found there is handed to the tracker as its victim
line (result ``RES_MNT``), which makes every later request for the line, and
every request waiting to re-enter for it, chain behind the tracker. A line
operation by address chains at P1 like a core request.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Action
     - Tracker flow
   * - ``ACT_MNT_CLEAN``
     - ``SNP_SHARED`` to an E or M holder. Returned data is written to the
       array, then a dirty line is read from the array into an
       eviction-buffer entry, which is committed. The tag is rewritten clean
   * - ``ACT_MNT_INV``
     - ``SNP_INV`` to every holder, returned data is dropped in the tracker
       buffer, and the tag is rewritten invalid
   * - ``ACT_MNT_FLUSH``
     - The victim flow of a fill without the fill: an entry is reserved
       before ``SNP_INV`` when the line is dirty or held exclusive, the data
       goes to it from the holder or the array, and the tag is rewritten
       invalid

A walker is finished when its walk is over, no probe is in flight, its
retry queue is empty and no maintenance tracker is active. For an
invalidate it reports at once. For a clean it takes a snapshot of the
eviction buffer's busy flags and reports when every entry of the snapshot
has been freed by its write response. A dirty victim that a set/way walk
never finds because it already sits in the buffer is therefore covered too.

Arrays
------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Array
     - Organization
   * - Tag and directory
     - Four set-interleaved banks. Each bank keeps the entries of every way
       of a set in one word of a RAM with a bit write mask, so writing one
       way needs no read of the others, and the set's replacement state in a
       second RAM of the same kind. A read takes both RAMs of the bank.
       Writes wait in per-bank queues and drain when the bank is not read.
   * - Data
     - Four set-interleaved banks of single-port RAMs, each word a whole
       line of eight 72-bit SECDED words. One read and one write per cycle on
       different banks. The hit read always gets its bank at D0.
   * - Stash lines
     - One 1R1W RAM of 64 words of 64 strobes and a line, written at
       admission
   * - Tracker buffers
     - One 1R1W RAM of 64 line-wide words. AXI read beats and core data beats
       are assembled into line registers that share its write port.
   * - Operand store
     - One 1R1W RAM of 64 words of ``AT_W`` (140) bits, written as
       ``AT_DATA`` arrives
   * - Eviction buffer
     - One single-port RAM of 64 line-wide words with byte strobes.
   * - Return buffer
     - ``RB_NUM`` lines in front of the fabric, with per-destination queues.

An array over 4,096 bits maps onto ASAP7 macros through the
``kl_lib_ram_sp`` wrapper (fakeram, one port) and the ``kl_lib_ram_1r1w``
wrapper (fakeregfile, one read and one write port). Smaller arrays are
flops. Byte merging in the data array and the buffers is done in logic.

The tag banks use ``kl_lib_ram_masked``, which builds an array of any size
from fakeregfile macros, because only those macros have a bit write mask.
The wrapper picks the macro that needs the fewest instances, so the tag array
sits in macros at every build.

.. list-table:: Tag array macros
   :header-rows: 1
   :widths: 28 12 14 22 12

   * - Build (slices, sets, ways, cores)
     - Rows per bank
     - Tag word (bits)
     - Macros per bank, tags and state
     - Macros per slice
   * - 8, 2048, 16, 16 (default)
     - 512
     - 880
     - 56 and 16 of 128x64
     - 288
   * - 1, 64, 8, 4
     - 16
     - 408
     - 9 and 3 of 32x46
     - 48
   * - 2, 128, 16, 8
     - 32
     - 848
     - 19 and 6 of 32x46
     - 100
   * - 4, 256, 8, 16
     - 64
     - 472
     - 8 and 2 of 64x64
     - 40
   * - 8, 256, 16, 16 (layout size)
     - 64
     - 928
     - 15 and 4 of 64x64
     - 76

A bank drains a queued write only in a cycle without a read, although the
macros have a separate write port. A write beside a read of the same row
would leave the queue before the read could take it by forwarding, and the
admission room of each bank is counted for one access per cycle. The write
of each cycle is chosen in the cycle before and held in registers that drive
the macro pins. Because the read of P1 is known from the admission at P0,
the choice gives the same drains, cycle for cycle, as a choice made from the
read itself.

At the default size a slice holds about 18.9 Mbit of data with its check
bits, 1.9 Mbit of tags and 0.4 Mbit of replacement state.

Trackers
--------

The 64 trackers of a slice form three pools.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Pool
     - Trackers
     - Used by
   * - General
     - 61
     - Core reads, upgrades and atomics and stash operations, under
       per-class quotas
   * - Write-back
     - 1
     - Core ``WRITEBACK`` and ``EVICT`` (they fall back to the general pool
       when it is in use)
   * - Snoop-driven
     - 2
     - Maintenance and scrub operations

A tracker holds its request, the chosen way, the victim line and its
directory state, a line buffer, its chain link and its progress. The lookup
result at P4 carries an action that the pipeline decided from the request and
the directory entry, and the tracker carries it out: it sends snoop jobs,
memory reads, data-array reads and writes, lines toward the core, and the
final directory write. A tracker retires when the last message it is owed
has arrived.

The reserves are the smallest that keep the requirements' reserved entries
and the maintenance engine's two line operations in flight. The message
model shows them free of deadlock, and the interface specification gives
the reason for each.

A fill's line goes to data out in the cycle its last R beat leaves the
memory master (``kl_trk_buf`` offers it, and ``kl_dout`` takes it when it
has an unreserved entry and no buffered tracker line is written in that
cycle). The first R beat already posts the fabric request, so the grant
meets the line when the beats come back to back. The line is also written
to the tracker buffer. When the victim read has already been accepted, or
the victim needs none, the line goes to the data array through the
array-write queue of ``kl_trk_buf`` at once. From that point on, the
tracker makes one buffer read for whatever the line still lacks: the
array write, if the line did not enter the queue, and data out, if data
out did not take the line as it arrived. A refused line therefore always
reaches data out, also when its array write went through the queue. Write-back lines from DAT up use the
same array-write queue, so they never wait behind a buffer read that is
held by data out. A line that finds the queue full, or taken by the other
source in that cycle, takes the buffer path.

A fill issues its final directory write once the buffer has both R beats
of its line and their responses, and its victim and snoops are done. An
error on either beat makes that write the invalidating one, and the fill
then makes no array write. A write-back issues its final directory write
when its line arrives. Either write runs in parallel with the array write
and the ``COMP_ACK``. An array write is done when the data array sends it
from its queue to the RAM (``dat_wr_done_valid``), and a fill or
write-back does not retire before that, so no hit read after the
retirement can reach the way ahead of the write. The tracker counts a
``COMP_ACK`` in the cycle it arrives, so it is done one cycle later and
retires in the next.

A victim that is dirty, or that has an exclusive holder, gets an
eviction-buffer entry reserved before its back-invalidation is sent. The
victim's snoop data or its array read goes into that entry, never into the
tracker buffer, which belongs to the fill. The fill is written to the array
only after the victim read has been accepted by the data array, which keeps
requests to one set in order. The fill's data out does not wait for it.

Tracker retirement bound
~~~~~~~~~~~~~~~~~~~~~~~~

The interface specification gives the bound as a formula of the memory and
core response limits. With the limits of the testbench models (a memory that
answers within 256 cycles, cores that answer within 64 and return a credit
within 16) and the default build, one tracker's own work takes at most
``T_own`` = 6 + 384 + 256 + 160 + 64 = 870 cycles. A stash write whose memory
read fails waits for a second eviction-buffer entry and its own memory write,
which raises ``T_own`` to 870 + 384 + 256 = 1,510 cycles. The cores,
maintenance, scrub and 64 stash line operations could put 98 requests on one
line, but every chained request holds a tracker, so a chain holds at most 64.
An atomic waits for its operand and the merge slot, and its own work takes
at most ``T_own_at`` = 6 + 384 + max(256, 80, 224) + 1,024 + 160 = 1,830
cycles. One that is fetched again after an uncorrectable error in a clean
line does that twice, 3,660 cycles and one re-entry wait, and it is fetched
again at most once. Every tracker
therefore retires within 64 x 3,660 = 234,240 cycles plus the re-entry
waits, and a miss that waits for a candidate way adds at most 68 x 3,660 =
248,880 cycles. The
bound checker ``kl_chk_trk`` works this bound out from the limits that the
testbench gives it, with the re-entry waits taken from the take limit that
it measures, and fails a tracker that stays active for longer.

Far atomics
-----------

An ``ATOMIC`` runs as a read that takes the line exclusively for the LLC
itself, followed by one read-modify-write in the data array. Ingress admits
it like a read: a general tracker under the class quota and a reserved
return-buffer entry. The tracker sends ``AT_GO`` from its allocation,
whether or not its lookup chains behind an older tracker of the line, so the
operand is usually in by the time the line is free.

``AT_DATA`` is routed by the fabric like any DAT up flit. In the slice the
kind bit steers it past the line assemblers into the operand store, a 1R1W
RAM of 64 words of ``AT_W`` (140) bits behind ``kl_lib_ram_1r1w``, indexed
by tracker. The store has its own write port, so ``AT_DATA`` always sinks.
As the flit is written, the tracker records that its operand has arrived
and whether the func and the alignment are valid, so the merge request
later needs no decode.

The pipeline decides one of two flows at P4. Neither uses the P4 hit read,
because the merge slot reads the line again once it is current.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Action
     - Flow
   * - ``ACT_AT_HIT``
     - Line resident. With holders, one snoop job sends ``SNP_INV`` to every
       recorded core, the requester included, and data returned by an M
       holder is written to the array with the dirty bit set
   * - ``ACT_AT_FILL``
     - Miss. The victim is chosen in the requester's class and handled as
       for a read miss (eviction-buffer entry, back-invalidation), the line
       is read from memory and written to the way. Nothing goes to data out
       from the fill

Once the operand is in and the line is current in the array (snoop data or
fill written, which the tracker sees as ``dat_wr_done_valid``), the tracker
sends one request to the merge slot of ``kl_data`` with
``trk_mrg_atomic`` set, the operand fields on ``trk_mrg_at`` and the line's
dirty bit on ``trk_mrg_dirty``. An atomic with a bad func or alignment makes
no merge request. The merge slot treats the request as a partial line whose
new bytes come from ``kl_atom``. It reads the way in the read slot, corrects
the line at D4, passes the target word to ``kl_atom``, and writes the line
back with the result in place and the poison code in any other word that
was uncorrectable. The bank takes no other write between the read and the
write. The slot answers on ``dat_mrg_done_valid`` with these flags.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Flag
     - Meaning for the tracker
   * - ``dat_mrg_done_wrote``
     - The line was written. The final directory write sets the dirty bit
   * - ``dat_mrg_done_refetch``
     - Uncorrectable word in a clean line, nothing written. The tracker
       rewrites the tag invalid without a write-back, gives up the way and
       re-enters ingress as a miss, keeping its operand and sending no
       second ``AT_GO``. On the re-run the flag is taken as a failure: an
       atomic answers with the error flag, and a partial stash write sends
       its bytes to memory through the eviction buffer
   * - ``dat_mrg_done_at_err``
     - Uncorrectable target word in a dirty line, nothing written. The
       ``DATA_AT`` carries the error flag
   * - ``dat_mrg_done_old``
     - The old value, zero-extended, which becomes beat 0 of ``DATA_AT``

A ``CAS`` that does not match answers with none of the first three flags
set. The tracker hands ``DATA_AT`` to ``kl_dout`` and issues its final
directory write, which leaves the line valid with no core recorded and the
exclusive bit clear, and sets the dirty bit when the slot wrote. Partial stash merges use the
same ``trk_mrg_dirty`` and ``dat_mrg_done_refetch``, so a clean line with
an uncorrectable word is fetched again for them too, instead of being
written back with poison and marked dirty.

At D3 ``kl_data`` picks the target word of the corrected line by
``offset[5:3]`` and registers it whole, together with its field shifted
down by ``offset[2:0]`` bytes and trimmed to the size, both operands
trimmed to the size, and the sign bit of the size for ``SMAX`` and ``SMIN``
(zero for every other func). It hands these to ``kl_atom``, which has two
register stages and takes one operation per cycle. The first stage adds
the lower and upper 32-bit halves apart, the upper half both with and
without a carry in, compares the halves for an unsigned less-than, and
compares the field with the compare value for ``CAS``. For ``SMAX`` and
``SMIN`` the sign bit is inverted on both sides of the less-than compare,
which turns the signed order into the unsigned one, so one comparator
serves both kinds at every size. The second stage joins the halves of the
sum by the carry of the lower half and those of the compare, picks the
result by func, clears the write flag of a ``CAS`` that does not match and
places the new bytes into the word under the size mask. Both stages start
from registers. The first is the longer, a 32-bit add that arrives at about
2.2 ns of the 2.604 ns clock at the slow corner in slice synthesis.

The tracker holds the chain of its line from admission until the array
write is done, so every other request for the line, from any source, sees
the atomic as one step of the chain and nothing observes the line between
the read and the write. It retires once the write is done (or the slot has
answered that nothing is written), ``DATA_AT`` is in ``kl_dout`` and its
``AT_DATA`` has arrived. The last condition holds on every path, including
a fill that fails with a memory read error, so a late ``AT_DATA`` can never
land on a reused tracker. The tracker file gives ``kl_sregs`` a one-cycle
pulse as each ``DATA_AT`` is handed over, ``trk_atom_done`` without the
error flag and ``trk_atom_err`` with it.

Memory bandwidth regulator
--------------------------

Each slice holds a token bucket per class in ``kl_mbw`` and grants memory
work through one arbiter in the tracker file, ``kl_trk_mgnt``, which
replaces the plain AR arbiter. A tracker raises one ask per flow, after the
lookup that decides its work, with two charge bits: ``mem_rd`` when the
grant issues the line's AXI read, and ``mem_wr`` when the flow causes a
memory write (a victim that needed an eviction-buffer entry, or a device
write without the hint that goes to memory). The ask and both bits hold
until the grant. The interface specification gives the charge of every
flow.

Settings
~~~~~~~~

The register block keeps ``REG_MBW`` of each class and sends the 16
settings of 15 bits (``EN``, ``BURST``, ``RATE``) on ``cfg_mbw``. Every
slice registers them once at its input, so a write is used two cycles after
its APB access phase in every slice.

Balances
~~~~~~~~

``kl_mbw`` keeps a 16-bit signed balance per class in 1/256 of a line.
Every cycle it forms three next balances per class from flops, for charges
of zero, one and two lines, each clamped at the class's cap, and the grant
of the cycle only selects among them. The allow bit of a class is the
inverse of the balance's sign bit, or set while ``EN`` is clear, so it is a
flop output too. No loop runs from a grant through the adders back into the
arbiter in one cycle.

Grant arbiter
~~~~~~~~~~~~~

``kl_trk_mgnt`` works in three register stages. The first registers a flag
per class that has asks, formed as an OR over the class's own trackers. In
the second, the class pointer picks the next allowed class after the last
one searched that has asks, and the arbiter registers that class's tracker
match and the trackers above its own pointer. In the third, the registered
match selects the class's asks, a search in groups of 16 trackers finds the
first ask above the class's pointer (or the first one when none is above),
and the found tracker with its line and charge bits is loaded into an offer
register. The offer is granted
while its class is allowed and, for a read, while the memory master takes
the AR. An offer whose class has lost its allow to the grant before it is
dropped and searched again, so that a held class never stalls the others.
Each grant moves the pointer of its class to the granted tracker, so the
pointer passes every tracker at most once before it reaches a waiting ask.
A miss takes three cycles from its ask to its AR, two more than through the
plain AR arbiter of earlier releases.

Held work
~~~~~~~~~

An ask that is held delays only what follows its grant. Fills, atomic
misses, device reads and partial hinted writes wait with their AR. A device
write without the hint commits to its eviction-buffer entry only after the
grant, and a whole-line hinted write whose victim needs an entry retires
only after it. Victim choice, the eviction-buffer reservation, the
back-invalidation and the victim's move and write never wait.

Victim release
~~~~~~~~~~~~~~

Once a fill's victim has left its way (every back-invalidation answered and
its data committed to the eviction buffer, or the entry dropped), the
tracker sets ``vic_gone``. The chain unit then stops matching the victim
line at P1 and wakes the trackers that were chained behind it on that line.
From then on the eviction-buffer compare orders requests for the line, so a
held read of one class never locks another class's evicted line for its
whole wait.

Counters
~~~~~~~~

``kl_sregs`` counts, per class, the read and write lines of every grant and
the cycles in which the class has an ask (``mbw_ask_cls``, registered in the
arbiter, so one cycle late) while its allow bit is clear. The grant and
held inputs are registered once, and each counter has its own increment.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Figure
   * - Read hit, acceptance to first core-port beat
     - 11 cycles by construction, target at most 12
   * - Saturating read hits, slice data-out busy
     - two beats per hit at one hit every two cycles; target at least 90%
   * - Miss throughput per slice
     - 61 general trackers over a miss lifetime of about 146 cycles carry
       about 0.42 misses per cycle, against the 0.5 the requirements size
       64 trackers for at a 128-cycle round trip. The memory round trip of
       129 cycles at the master alone bounds 64 trackers to 0.496
   * - Dirty evictions per slice
     - 64 buffer lines over about 160 cycles from reservation to write
       response, about 0.4 per cycle
   * - Tag write queue
     - every admitted lookup finds room for its writes; tracker writes wait
       instead
   * - Atomic hitting a line no core holds, acceptance to first ``DATA_AT``
       beat, core answering ``AT_GO`` in one cycle
     - lookup P0 to P4 beside the ``AT_GO`` and ``AT_DATA`` round trip, then
       the operand read, the merge read, D1 to D4, two ``kl_atom`` stages
       and R0 to F0, about 18 cycles by count. Target at most 24
   * - Atomics from 16 cores to one line
     - one per chain step: re-entry, P0 to P4, merge read, D1 to D4, two
       ``kl_atom`` stages, write and retirement, about 15 cycles by count,
       with a lost cycle for a hit read on the bank, slot arbitration or the
       set interlock. Target at least one per 20 cycles

The measured figures, with the make target that measured each, are in the
README.
