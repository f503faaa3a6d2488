===============
Protocol models
===============

The core-port protocol and the slice pipeline that reads and writes the
directory are model-checked with two Murphi models under ``dv/protocol``. The
message model follows every message between two cores and one slice, with
far atomics in runs of their own. The pipeline model follows one set of the
slice cycle by cycle, with the write queue, the busy ways and the waits that
the pipeline records. Both are sized to the smallest case in which requests
collide.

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
     - 135 s
   * - Message protocol, pool run
     - ``kl_protocol.m`` with 1 general tracker and write-back fallback
     - 569,805
     - 16 s
   * - Message protocol, atomic run
     - ``kl_protocol.m`` with ``ATOMICS`` on, 2 requests per core and no
       memory write errors
     - 1,766,566
     - 64 s
   * - Message protocol, atomic error run
     - The atomic run with ``AT_DATA_ERRORS`` on
     - 2,340,229
     - 107 s
   * - Slice pipeline
     - ``kl_pipeline.m``
     - 3,585,348
     - 215 s
   * - Slice pipeline, data-array run
     - ``kl_pipeline.m`` with ``DATA_ARRAY`` on and both ways for every
       request
     - 1,282,305
     - 74 s

Run times were measured with two threads. The machine was shared with other
jobs, and under such load the main message run took up to 256 s. At a load
average of about 40 on eight cores, one ``make model`` took 169, 29, 119 and
172 s for the four message runs, and the main pipeline run then failed on the
time limit. Run again without the limit at the same load, it passed in 799 s
(286 s of processor time), and at a load of about 35 ``make
model-kl_pipeline`` passed in 240 s. The data-array run passed in 108 s. At
that load the six runs take about 14 minutes in a row.

``make model`` makes the pool run and the two atomic runs from the message
model, and the data-array run from the pipeline model, by setting their
constants.
With a single tracker for every request, and so no write-back reserve, the
message model also finds no deadlock (203,885 states in 25 s), so the
write-back reserve of one tracker is set by the requirements' reserved
entries rather than by a deadlock.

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
Each lookup is one step of the model. The cores send every request of the core port, drop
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

Far atomics
-----------

With ``ATOMICS`` set, a core may also send ``ATOMIC`` for a line that it
holds in any state or not at all, as long as it has no other request for
that line outstanding. The tracker sends ``AT_GO`` in the step that allocates
it, also when its lookup chains. The core answers ``AT_GO`` with ``AT_DATA``
at once, and the message may then take any time to arrive. The lookup
invalidates every holder, the requester included, writes dirty snoop data to
the array, and a miss fills the way as for a read, with or without a memory
read error. Once the operand is in and the line is in the array, one step
performs the read-modify-write: it adds one to the line's value, sets the
dirty bit and leaves the entry valid with no holder. ``DATA_AT`` then leaves
with the old value, and the tracker retires when it has left. ``DATA_AT`` is
not answered by ``COMP_ACK``.

The atomic runs differ from the main run in these sizes:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Size
   * - Requests
     - At most 2 per core, reads, write-backs, evicts and atomics alike
   * - Data
     - Values 0 to 5 per line, one store per line and run, so a value
       never wraps
   * - Memory errors
     - Read errors only

The error run (``AT_DATA_ERRORS``) adds the two outcomes of an uncorrectable
word at the read-modify-write. In a clean line the way is invalidated without
a write-back, and the atomic runs again as a miss. In any line the operation
can also be refused, which writes nothing, leaves the dirty bit as it was and
answers ``DATA_AT`` with the error flag. The refusal stands for an undefined
operation and a misaligned operand too, which end the same way.

.. list-table:: Atomic properties
   :header-rows: 1
   :widths: 35 65

   * - Property
     - Check
   * - No lost update
     - Once everything is served, the newest value of every line (a core in
       M, else the array, else memory) equals the number of stores and
       performed atomics to it, modulo the value range. The main run
       checks the same count for stores, and a memory write error there
       restarts it from the memory value
   * - Unexpected messages
     - ``AT_GO`` with no atomic outstanding, ``DATA_AT`` before the core sent
       its operand, and ``AT_DATA`` that its tracker does not expect (another
       tracker, a second operand or a tracker that has retired) fail an
       assertion. So does a read-modify-write of a line that is not in the
       array or that a core still holds
   * - Ownership, data, dirty data, deadlock
     - As in the main run. Because the dirty-data check compares values,
       the atomic runs keep values from wrapping, so that an old memory
       value cannot pass for the newest one

Each atomic run must also reach the cases below, or it fails. rumur lists
how often each was reached in the log.

* The atomic invalidates its requester in S, in E and in M.
* The atomic invalidates another core in M.
* The atomic takes its data from a write-back buffer, and it chains behind a
  write-back.
* An atomic whose operand is already in chains behind another atomic.
* The atomic misses and evicts a dirty victim, waits for the eviction
  buffer, and waits for a way.
* A fill read error is answered while the core still has its ``AT_GO`` to
  take.
* A line is updated three times and everything is served.
* In the error run, an atomic runs again as a miss, and an atomic is refused.

The atomic runs leave out these cases to stay within the time limit:

* more than two requests per core, so at most four atomics per run. A run
  with ``AT_EXTRA`` at 1, which lets each core send a third request if it
  is an atomic, and values 0 to 7, was stopped at a limit of 15 minutes
  after 21.5 million states with no error, so it is not part of
  ``make model``
* memory write errors, which the main run covers
* the operations themselves and ``CAS`` without a match, because the model
  only counts updates
* poison, so a refused line keeps its value, and a hit on it is answered
  without an error
* the return-buffer reservation and the class quota at admission
* stash writes and maintenance that meet an atomic
* the timing of the atomic in the slice (its re-entry, the merge slot and
  the array write), which the pipeline model does not cover either
* the re-run limit, because the model does not count re-runs, and a
  ``DATA_AT`` with the error flag sent before the operand has arrived (see
  Decisions)
* everything that the main run leaves out, listed above

The model file has two switches that remove one atomic rule each. The
atomic run fails with either of them off:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Switch
     - Failure when off
   * - ``AT_ANSWER_WAITS``
     - After a fill read error, ``DATA_AT`` reaches the core before the core
       has taken its ``AT_GO`` (assertion)
   * - ``AT_REFETCH_FREES_WAY``
     - In the error run, an atomic that runs again as a miss waits for its
       own way (deadlock)

Edited copies of the atomic runs were run once to show that the other checks
can fail. They are not kept in the repository.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Edit
     - Failure
   * - The atomic does not invalidate its requester
     - Assertion that no core holds the line at the read-modify-write
   * - The read-modify-write runs before the snoop answers are in
     - The same assertion, and with it removed, the data check (a core
       copy differs from the newest value)
   * - A refused atomic sets the dirty bit (case 15 of the design review)
     - Dirty-data check
   * - The read-modify-write writes the old value back
     - Dirty-data check, and with that check removed, the update count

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

Far-atomic findings
-------------------

The atomic runs found the cases below before the RTL of the atomic tracker
was written. The middle column gives the rule that settles each one in the
interface specification, and the last column the make target of its
directed top-level test.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Finding
     - Rule
     - Directed test
   * - A fill read error was answered with ``DATA_AT`` at once, while the
       core's ``AT_GO`` was still on its way. A core that took ``DATA_AT``
       as the end of its atomic sent a new ``ATOMIC`` of the line, and a
       second ``AT_GO`` of the line met the first at the core. A core that
       drops the late ``AT_GO`` leaves the tracker waiting for ``AT_DATA``
     - The core rule settles it. An ``ATOMIC`` stays outstanding at the
       core, its request ID in use and its line's one outstanding request,
       until the core has both taken ``DATA_AT`` and sent ``AT_DATA``. A core
       answers every ``AT_GO`` with exactly one ``AT_DATA``, whatever else it
       has received. The RTL may send an error-flagged ``DATA_AT`` before the
       operand has arrived, and its tracker still retires only after the
       ``AT_DATA``
     - ``tb-cex-at-error-before-operand``: core A's ``ATOMIC`` misses,
       memory answers the fill with ``SLVERR`` at a latency of 0, and core
       A's model holds its ``AT_DATA`` from 4 cycles before the
       error-flagged ``DATA_AT`` to 64 cycles after it, with a second
       ``ATOMIC`` of the line queued behind the first. Core A must answer
       the ``AT_GO`` also when ``DATA_AT`` came first, the second
       ``ATOMIC`` must be performed on memory's value with its own operand,
       and no tracker may be busy at the end
   * - An atomic that found an uncorrectable word in a clean line
       invalidated its way and re-entered as a miss while it still owned
       the way. With no other candidate way it waited for a retirement in
       its set, its own included, and hung
     - The tracker gives up its way when it invalidates it, before it
       re-enters, so the re-run's victim choice can take that way. A partial
       stash write does the same. A request re-runs at most once
     - ``tb-cex-at-refetch-own-way``: a one-way mask for core A's class,
       line X clean in that way with a double-bit error in one word, and
       core A's ``ATOMIC`` to X. The way must be invalidated without a
       write-back, X read from memory again, the operation performed on
       the memory value and answered without the error flag, and
       ``ERR_DATA_UE`` logged. ``tb-cex-stash-refetch-own-way`` runs the
       same case with a partial stash write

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

The atomic runs needed these further decisions:

* An ``ATOMIC`` is the outstanding request of its line at the core until
  the core has both taken ``DATA_AT`` and sent ``AT_DATA``, in either order.
  Its request ID stays in use, and the core sends no other request for the
  line meanwhile, ``WRITEBACK`` and ``EVICT`` included. It may still store to an
  E or M copy until the ``SNP_INV`` of the atomic arrives, and answers that
  snoop with the data.
* The core answers every ``AT_GO`` with exactly one ``AT_DATA``, without
  waiting for ``DATA_AT``, a snoop or a credit on REQ up. The ``AT_GO`` and
  the ``SNP_INV`` to the requester arrive in either order, and so do the
  ``AT_GO`` and the ``DATA_AT``.
* A request of the line chained behind an atomic re-enters when the atomic
  retires, that is after its array write, its ``DATA_AT`` and its
  ``AT_DATA``.
* A fill for an atomic is written to the array before the read-modify-write.
  The final directory write leaves the line valid, with no holder and the
  exclusive bit clear.
* After a fill read error the atomic keeps its invalid way until it retires.
  A miss of the set that needs that way waits for the core's ``AT_DATA``,
  so its retirement bound adds the core's response limit for ``AT_GO``.
* A refused atomic writes nothing and leaves the dirty bit as it was.
* A request runs again as a miss at most once. When the re-run finds an
  uncorrectable word again, an atomic is answered with the error flag and
  a partial stash write sends its bytes to memory with their strobes. The
  model does not count re-runs, so it does not check this limit.

The model sends ``DATA_AT`` only after the ``AT_DATA`` has arrived
(``AT_ANSWER_WAITS``), and its core fails an assertion on a ``DATA_AT``
that comes first. The RTL may send an error-flagged ``DATA_AT`` earlier,
which the core rule above allows, so the model does not cover that order.
