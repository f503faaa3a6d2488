===============
Protocol models
===============

The core-port protocol and the slice pipeline that reads and writes the
directory are model-checked with two Murphi models under ``dv/protocol``. The
message model follows every message between two cores and one slice. The
pipeline model follows one set of the slice cycle by cycle, with the write
queue, the busy ways and the waits that the pipeline records. Both are sized
to the smallest case in which requests collide.

Running the models
==================

You run both models with ``make model``, which needs rumur (Debian package
``rumur``). The target is not part of CI. For each model, rumur generates a
verifier in C, which is compiled with
``-O2 -mcx16`` and run on two threads with a limit of five minutes. The
verifier log is kept in ``build/model/<name>.log``. A model fails on any
violated invariant, failed assertion, deadlock or liveness property, and on
the time limit.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Model
     - File
     - States
     - Run time
   * - Message protocol
     - ``kl_protocol.m``
     - 4,471,358
     - 134 s
   * - Message protocol, pool run
     - ``kl_protocol.m`` with 1 general tracker and write-back fallback
     - 569,805
     - 35 s
   * - Slice pipeline
     - ``kl_pipeline.m``
     - 3,585,348
     - 234 s
   * - Slice pipeline, data-array run
     - ``kl_pipeline.m`` with ``DATA_ARRAY`` on and both ways for every
       request
     - 1,282,305
     - 70 s

Run times were measured with two threads. ``make model`` makes the pool run
from the message model, and the data-array run from the pipeline model, by
setting their constants. With a single tracker
for every request, and so no write-back reserve, the message model also
finds no deadlock (203,885 states in 25 s), so the write-back reserve of one
tracker is set by the requirements' reserved entries rather than by a
deadlock.

Message model
=============

The message model holds two cores and two lines that map to the same set of
a one-way slice, so a fill of one line always evicts the other and
back-invalidates its holders.

.. list-table:: Size
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Size
   * - Cores
     - 2, with MESI states and a write-back buffer per line
   * - Lines
     - 2, both in set 0 of a one-way slice
   * - Trackers
     - 2 general, 1 for write-backs and evicts. The pool run has 1 general
       tracker beside the write-back tracker, and write-backs and evicts
       take the general tracker when theirs is in use, as in the slice
   * - Eviction buffer
     - 1 entry
   * - REQ up
     - One request in flight per core, so a core's requests stay in order
   * - Other channels
     - One slot per core, line and channel, with no order between them
   * - Data
     - One value per line, 0 or 1, so each line can be stored to once
   * - Requests
     - At most 3 per core in one run

The slice side contains the directory entry (state, tag, dirty, exclusive,
core-valid vector), the trackers with their chains, snoop collection,
victim choice with back-invalidation, the eviction buffer, memory reads that
may answer with an error and memory writes that may answer with an error.
Lookups are atomic. The cores send every request of the core port, drop
clean lines silently, store to lines in E or M and answer snoops as the
interface specification says.

A message that the receiving state does not expect fails an assertion. This
covers ``COMP`` to a core that has lost its copy, ``WB_GO`` after the
write-back data was given to a snoop, ``WB_STALE`` while the core still holds
the only dirty copy, data for a request that is not outstanding,
``DATA_S`` for a unique read or an upgrade, and an ``SNP_RESP``,
``COMP_ACK`` or data line that no tracker expects.

.. list-table:: Properties
   :header-rows: 1
   :widths: 35 65

   * - Property
     - Check
   * - Exclusive ownership
     - While a core holds a line in E or M, no other core holds it
   * - Directory coverage
     - Every core copy, and every line in a write-back buffer, is in the
       core-valid vector or has an ``SNP_INV`` on its way to the core
   * - Exclusive record
     - A core in E or M is the only core recorded and the entry is marked
       exclusive, unless a snoop is on its way to it
   * - Data
     - Every core copy and every line a core installs holds the newest
       value of the line
   * - Dirty data
     - When the newest value is not in memory, exactly one place holds it
       (the array with the dirty bit, the eviction buffer, a tracker holding
       victim data, a core in M, a write-back buffer, or data on its way up).
       When memory has it, no place holds it as dirty
   * - Deadlock
     - No state is reached in which nothing can move while a tracker is busy,
       a request is unanswered or a message is in flight

Every request comes out of a budget of three per core, so every run ends. A
final state in which everything has been served has a rule that does
nothing, and any other state without an enabled rule is reported as a
deadlock. Liveness properties are not used here, because proving them over
millions of states takes far longer than the time limit.

A memory write that answers with an error loses its line by specification,
so the model then takes the memory value as the newest value.

The model leaves these out to stay within the time limit:

* a double-bit data error on a hit, which answers error-flagged data from
  the array. The core side of an error-flagged answer is covered by the
  memory read error. The rule is kept in the model file behind the
  ``HIT_DATA_ERRORS`` switch and runs past the time limit
* more than one store per line, more than three requests per core and more
  than one request in flight per core. With two requests in flight and no
  budget the model runs past the time limit
* credit counts, because every receiver in the model always sinks
* replacement, several slices, the stash port and maintenance

Pipeline model
==============

The pipeline model holds one set of two ways with two trackers, a tag write
queue of three entries, one replacement bit (the older way), and the lookup
window from P1 to P5. A clock rule moves every stage by one cycle. Tracker
work outside the pipeline (snoop answers, write-back data, memory reads, the
eviction-buffer write response, the finish write and the retirement) happens
between clock edges, in any cycle.

.. list-table:: Size
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Size
   * - Set and ways
     - 1 set of 2 ways
   * - Trackers
     - 2
   * - Cores and lines
     - 2 cores and 2 lines
   * - Way masks
     - Both ways, or way 0 only, chosen per request
   * - Tag write queue
     - 3 entries, plus one pending replacement update
   * - Eviction buffer
     - 1 entry
   * - Data
     - One value per line, 0 or 1
   * - Data array
     - One value per way and a write queue of 1 entry, in the data-array
       run only

The model follows these rules of the plan, cycle by cycle:

* A lookup enters P1 only when no lookup of the set is in P1 to P5 (the set
  interlock).
* At P1 the lookup is compared with the trackers and the eviction buffer,
  and it reads the RAM merged with the write queue. Ways that trackers own
  at P1 are marked busy and stay busy through P4.
* At P3 the ways that trackers own then are added to the busy ways.
* At P4 the lookup hits, allocates a victim (invalid way first, else the
  older way, among the unowned ways of its mask), chains, waits for the
  eviction buffer or waits for a way. An allocation queues its pending tag
  write at P4.
* At P5 the replacement update is queued.
* The queue drains one write in a cycle in which the RAM is not read.
* A tracker queues its finish write before it retires. Retirement releases
  chained and waiting trackers.

The main run hands a read's line to the requester together with the finish
write, and keeps the line data in the directory entry.

The data-array run keeps line data in a data array of its own, written
through a one-entry queue that the array drains in any cycle, because
reads of other sets can hold its bank. Once a tracker has its line, three
steps follow in any order: the final directory write (issued early, before
the ``COMP_ACK`` and the array write), the ``DATA`` answer, and the queueing
of the array write of a fill, a write-back or snooped dirty data. The
tracker retires once all three are done and the array has written its line.
Hits and victims read the data array at P4. To stay within the time limit
this run gives every request both ways, so it leaves the wait for a way to
the main run.

A request is either a read, which takes the line in E, or a write-back of a
line in M. Shared copies are left to the message model.

.. list-table:: Properties
   :header-rows: 1
   :widths: 35 65

   * - Property
     - Check
   * - Current directory
     - At P4, no way that the lookup did not see as busy has had a write
       queued since the read that the lookup did not receive
   * - Current replacement state
     - A victim chosen by age sees the newest replacement update
   * - Way ownership
     - Only the tracker that owns a way writes its entry
   * - One copy per set
     - No two ways hold or wait for the same line. Together with the
       directory check this covers case 1 of the design review, in which a
       younger request passes the compare before an older miss picks its
       line as the victim
   * - Ownership, data, dirty data
     - As in the message model. In the data-array run a ``DATA`` answer
       must carry the newest value, also when it leaves before the final
       write, and dirty data counts in the array only once the array has
       written it
   * - Progress
     - From every state, every tracker can retire (liveness)

The model file has switches that remove one mechanism each. With one of
the first five off, the model fails, which shows that its checks can fail:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Switch
     - Failure when off
   * - ``BUSY_FROM_P1``
     - Stale directory entry used at P4
   * - ``CHAIN_WAKE``
     - A chained tracker never re-enters
   * - ``EVB_WAKE``
     - A tracker waiting for the eviction buffer never re-enters
   * - ``NOWAY_WAKE``
     - A tracker waiting for a way never re-enters
   * - ``RETIRE_AFTER_WRITE``
     - With ``DATA_ARRAY`` on, a tracker that retires once its array write
       is queued lets a re-entered read hit the way before the array has the
       line (requester got a stale value)
   * - ``INTERLOCK_P5``
     - No failure. A lookup that enters while the older one is in P5 reads
       the replacement state without the older update, but with two ways
       the older lookup's way is always busy for it, and the one-bit state
       has no read-modify-write that could lose the update. The interlock
       stays over P1 to P5, because the full replacement state of a set is
       read, modified and written as a whole

Findings
========

Each finding below was a counterexample of one of the models. The rule that
closes it is in the interface specification, and the make target in the
last column runs the directed top-level test of the case. The verification
guide describes these tests under Protocol-model tests.

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Finding
     - Rule
     - Directed test target
   * - A tracker that finished at its own lookup (an ``EVICT``, a
       ``WRITEBACK`` answered ``WB_STALE``) did not release the tracker
       chained behind it, which then hung
     - Every retirement releases its chain, including one at lookup
     - ``tb-cex-chain-after-evict``: core A reads X, sends ``EVICT`` X and a
       read of X while core B reads X, so B's read chains behind the
       ``EVICT``
   * - A fill heads two chains. Looking for the tail of all chains at once
       missed the tail of the line's own chain, and two trackers worked on
       one line
     - The tail is found per line
     - ``tb-cex-two-chains``: a miss to Y that evicts X, followed within a few
       cycles by a read of X and a read of Y from other cores
   * - A line was chosen as a victim while a request for it waited to
       re-enter, and two trackers then worked on one line. In a set of two
       or more ways the re-entry, which skipped the compare, could allocate
       another way and grant E while the back-invalidation of the line was
       still in flight. The present model sizes (one way in the message
       model, two trackers in the pipeline model) no longer reach this case
     - A request waiting to re-enter is held while its line is another
       tracker's victim, and re-enters after that tracker retires (the
       model compared the re-entry again instead; both close the case)
     - ``tb-cex-victim-while-waiting``: core A's read of X is chained behind
       core B's read of X, and core C's miss to Y in the same set takes X's
       way when B retires
   * - A new request chained behind the tracker evicting its line, not
       behind the youngest tracker that requested it. A core's read of X
       then overtook its own ``EVICT`` of X, and the ``EVICT`` removed the
       core from the vector after the read had granted it the line
     - Chain behind the youngest requester of the line first, and behind
       the evicting tracker only when there is none
     - ``tb-cex-evict-then-read``: core A sends ``EVICT`` X and then a read of
       X while a miss of another core to the same set evicts X
   * - A chained lookup whose predecessor retired between P1 and P4 waited
       for a retirement that had already happened
     - Waits recorded at P4 check for the wake-up since P1
     - ``tb-cex-chain-window``: a read of X admitted 1 to 3 cycles before the
       ``COMP_ACK`` of the tracker it chains behind
   * - A lookup that matched the eviction buffer at P1 recorded its wait
       after the write response had arrived and hung
     - Same rule
     - ``tb-cex-evb-window``: a read of a line whose write response arrives 1
       to 3 cycles after the read is admitted
   * - A lookup with no candidate way recorded its wait after the
       retirement that freed a way and hung
     - Same rule, as the no-candidate rule states
     - ``tb-cex-noway-window``: a one-way class mask, two misses owning the
       way, and a third miss admitted so that the owner retires between its
       P3 and P4
   * - With busy ways sampled only at P3, a finish write queued after the
       read by a tracker that retired before P3 left the lookup with an old
       entry of a way it saw as free (case 15 of the design review)
     - Ways owned at P1 stay busy through P4
     - ``tb-cex-finish-window``: a fill completes (finish write and
       retirement) 0 to 3 cycles after the admission of a miss to the same
       set

The last four windows are a matter of RTL timing, so their tests sweep the
distance between the two events cycle by cycle.

Decisions
=========

Writing the models needed these decisions. Each one is stated as a rule of
the interface specification:

* The directory entry is updated when the answer is sent. The line stays
  locked by its tracker until ``COMP_ACK``, so no lookup sees the change
  early.
* A read ignores the requester's own bit in the core-valid vector and never
  snoops the requester, because a core that sends a read holds no copy.
* ``WRITEBACK`` gets ``WB_GO`` only when the requester is the single,
  exclusive core in the vector. A ``WRITEBACK`` that misses gets
  ``WB_STALE``.
* ``RD_SHARED`` is answered with ``DATA_E`` when no core kept the line after
  its snoop, and with ``DATA_S`` otherwise.
* A requester that gets error-flagged data is not recorded.
* A victim that is dirty or held exclusively gets an eviction-buffer entry at
  allocation. The entry is freed without a memory write when no dirty data
  comes back.
* Snoop data for a hit is written to the array with the dirty bit set
  before the answer is sent.
* The model sends a fill's answer only after the back-invalidation of its
  victim is complete. The specification also allows the answer earlier,
  because the two concern different lines. The model does not cover that
  order.
* A memory write error loses the line, which the log records.
