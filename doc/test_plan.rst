Test plan
=========

This plan maps every requirement, invariant, corner case and design-review
finding of Kithara-LLC to the test or check that covers it, and lists the
cover points that the top-level tests must reach. The tests themselves are
described under Testbench and tests in the verification guide. A target
named ``tb-*`` is a top-level test, ``test-model``, ``test-repl-target``
and the ``test-repl-loop-*``, ``test-repl-after-*`` and
``test-repl-recover-*`` targets are tests of the reference model, and a
``kl_chk_*`` name is a bound checker that runs in every simulation.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Target
     - Covered by
     - Pass condition
   * - Read hit at most 12 cycles from acceptance to the first data beat,
       unloaded
     - ``tb-hit-latency``, ``tb-hit-latency-s8``
     - Largest measured latency is 12 or less. The figure is printed
   * - Each slice's data-out channel at least 90% busy under saturating read
       hits from 16 cores
     - ``tb-hit-bandwidth``
     - Lowest slice figure is 90% or more. Every slice's figure is printed
   * - One core's 99th-percentile hit latency within twice its unloaded
       value while 15 cores stream misses in other classes
     - ``tb-hit-isolation``
     - Loaded p99 is at most twice the unloaded p99, under the quota rule of
       the specification (other classes hold 45 trackers, the measured core
       keeps 2 outstanding). Both figures are printed
   * - One miss every two cycles per slice against a 128-cycle memory
       round trip, the rate that the requirements size 64 trackers for
     - ``tb-miss-throughput``
     - Lowest slice carries 0.5 misses per cycle or more while 16 cores
       stream misses. Every slice's rate, the trackers in use and the miss
       lifetime by part are printed
   * - Pseudo-LIFO at most 85% of LRU's misses on the nested-loop trace, and
       the RTL's count equal to the model's
     - ``test-repl-target`` for the ratio, and ``tb-loop-trace``, which
       drives the whole trace through the block and compares its miss and
       hit counters, escape points and winner with the model. The
       scoreboard also compares every RTL hit, miss and victim with the
       model in every top-level test
     - Ratio 0.85 or less. RTL miss count equal to the model's. No
       scoreboard error
   * - Pseudo-LIFO at most 85% of LRU's misses on a plain loop with only
       far reuse, keeping a share of the loop in every pass
     - ``test-repl-loop-256x16``, ``test-repl-loop-128x16`` and
       ``test-repl-loop-64x8`` (16 passes of 1.5 times the slice capacity
       in line order, from reset)
     - Ratio 0.85 or less. Every pass after the first misses fewer lines
       than it reads. Misses of every pass and points after every epoch
       are printed
   * - The same limit on the same loop when the slice starts full of lines
       that never hit again, keeping a share of the loop from the third
       pass on
     - ``test-repl-after-stream-256x16`` and ``-64x8`` (a stream of twice
       the slice capacity, then the loop), ``test-repl-after-loop-256x16``
       and ``-64x8`` (16 passes of another loop, the stream, then the
       loop), all with an epoch of 4,096 allocations
     - Ratio 0.85 or less over the loop's 16 passes, LRU counted by the
       model on the same accesses. Every pass from the third misses fewer
       lines than it reads. Misses of every phase and pass are printed
   * - The RTL's miss count equal to the model's on the 256-set, 16-way
       plain loop, with the same limit and a retained share of the loop in
       every pass after the first
     - ``tb-loop-plain``, which drives the loop through the block as
       ``tb-loop-trace`` drives its trace
     - Ratio 0.85 or less. Every pass after the first misses fewer lines
       than it reads, in the model and in the block. RTL miss count equal
       to the model's, access by access
   * - The RTL's miss count equal to the model's on the same loop after a
       stream of twice the slice capacity, with pseudo-LIFO at most 85% of
       LRU's misses over the loop's 16 passes
     - ``tb-loop-after-stream`` at 1 slice, 256 sets, 16 ways and 4 cores
       with the reset epoch (8,192 stream lines read once, then 16 passes
       over 6,144 other lines), which drives the trace through the block as
       ``tb-loop-plain`` drives its loop
     - Ratio of the passes 0.85 or less. Every pass after the first misses
       fewer lines than it reads, in the model and in the block. RTL miss
       count equal to the model's, access by access, and escape points
       equal after the stream and after every pass
   * - Pseudo-LIFO at most 85% of LRU's misses on a plain loop that
       follows a state in which dead lines or saturated selectors hold it
       back
     - ``test-repl-recover-a-256x16`` to ``test-repl-recover-e-64x8``, one
       target for each case and geometry of `Replacement recovery`_
       (``make test-repl-recover`` runs all ten), and
       ``test-repl-recover-full`` outside CI
     - The state after setup is as the case gives it. LRU misses every
       access of the loop. Ratio 0.85 or less over the 16 passes. Every
       pass of the second half misses fewer lines than it reads
   * - The maintenance engine never works one line at a time, and a large
       range takes no longer than a whole-slice walk
     - ``tb-mnt-flush-cycles`` (one full slice of 256 sets and 16 ways, half
       the lines dirty, an eighth held M by cores)
     - More than one line operation in flight at the peak, and the range
       of 16 times the slice's capacity done in no more cycles than the
       all-lines walk. Both figures are printed
   * - Atomic that hits a line no core holds at most 24 cycles from
       acceptance to the first ``DATA_AT`` beat, the core answering
       ``AT_GO`` in one cycle
     - ``tb-at-latency``
     - Largest measured latency is 24 or less. The figure is printed
   * - Atomics from 16 cores to one line at least one per 20 cycles, with
       reads of other lines of the same set mixed in
     - ``tb-at-hotline``, ``-s2``, ``-s4`` and ``-s8``
     - One atomic per 20 cycles or more on the hot line, which must then
       hold the number of ``ADD`` operations of 1 sent to it. The rate is
       printed

Replacement recovery
--------------------

The recovery tests drive the reference model alone, one pseudo-LIFO engine
and one LRU engine on the same accesses. Each case sets up a state by
traffic, checks that the state was reached, and then reads a loop of 1.5
times the capacity in line order for 16 passes. No case writes model state
directly, because traffic reaches every state below. Case e sets the way
masks of two classes, as software does. Each case runs at 256 sets of 16
ways and at 64 sets of 8 ways, one class with every way and epochs of
2\ :sup:`12` allocations, unless the table says otherwise. The log gives
the misses of both engines in every pass, with the escape points, the
winner and the selector counters.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Case
     - Setup traffic
     - State checked after setup
   * - a
     - Twice as many lines as ways into every leader set of P0, P1 and P2,
       in line order
     - Those sets are full and every other set is empty. B and R rise to
       640 at 256 sets and 528 at 64 sets. They cannot stay at 512,
       because without allocations in LRU leader sets R never falls and
       every P1 allocation raises it
   * - b
     - A stream of twice the capacity in line order
     - Every set is full, the escape points have their reset values, and
       A, B and R are 512
   * - c
     - The stream of case b, then one read of every resident line in line
       order
     - Every way's last-hit position equals its fill position, in the
       present epoch number. At 64 sets the epoch is 2\ :sup:`10`
       allocations, the shortest that ``REG_EPOCH_LOG2`` takes, so that
       the epoch number comes round within the loop
   * - d
     - Lines into every leader set of P0, P1 and P2 in line order until B
       and R saturate (128 lines a set at 256 sets, 511 at 64 sets)
     - B and R are 1023 and the winner is LRU. A stays at 512 or 513,
       because the P0 and P1 leaders allocate alike
   * - e
     - A stream in class 2 on the upper half of the ways, interleaved
       access by access with the loop in class 1 on the lower half, for 4
       passes of the loop. The measured passes then run the loop alone
     - Every way of the upper half holds a stream line. The loop covers
       1.5 times the half that its class may use

``test-repl-recover-full`` runs case b at 2,048 sets of 16 ways with a
stream of one capacity and 10 passes, and applies the same checks. Case b
at 256 sets also has a Verilator build,
``test-repl-recover-b-256x16-vl``.

Functions
---------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Function
     - Covered by
   * - Reads, upgrades, write-backs and evicts from every core, with data
       checked against the model
     - ``tb-random``, ``tb-random-s8``, ``tb-random-s1``, ``tb-smoke``
   * - Snoops and back-invalidation of victims held in cores
     - ``tb-random``, ``tb-dirty-victims``, ``tb-same-set-race``
   * - Way masks, quotas and occupancy per class
     - ``tb-narrow-mask``, ``tb-narrow-random``, ``tb-mask-shrink``,
       ``tb-hit-isolation``
   * - Memory read and write errors
     - ``tb-mem-error``, ``tb-mem-error-s8``, ``tb-fill-error``, and
       ``tb-mnt-mem-error`` and ``-s8`` with maintenance (4% of reads and
       10% of writes refused)
   * - Later reads of a line whose memory write was refused, for each
       source of the write: victim write-back, clean, flush, device write
       without the hint, device bytes after a failed merge read
     - ``tb-clean-write-error`` and ``-s4`` (clean, victim and flush, with
       reads before and after the line leaves the array),
       ``tb-device-write-error`` and ``-s2``, ``tb-stash-merge-fail``,
       ``tb-errlog-kinds`` (a plain clean), and the refused-line rule of the
       scoreboard in every test with write errors
   * - Backpressure on every memory channel and every credit a core returns
     - ``tb-backpressure``
   * - Cores that return only the least initial credits (1 SNP down,
       1 RSP down and 2 DAT down) from the first edge at which the block
       counts them, under random traffic
     - ``tb-min-credits``
   * - Reset in mid-traffic and an access in the first cycle after credits
       return
     - ``tb-reset-mid``, and ``tb-stress-reset`` with the reset during a
       flush of all lines under mixed traffic
   * - Core, device, maintenance, scrub and register traffic at once, with
       memory latency spread, reordered reads, backpressure and delayed
       snoop answers, ending with every credit returned
     - ``tb-stress-s1``, ``-s2``, ``-s4`` and ``-s8``, and the seeds that
       found faults (``tb-stress-s1-victim``, ``tb-stress-s4-chain``,
       ``tb-stress-s8-chain``)
   * - Device reads and writes of a line whose dirty victim write waits for
       its memory response
     - ``tb-evb-device``
   * - A range probe of a line whose read is chained behind the tracker
       that evicts it, and a read of a line that an active tracker is
       back-invalidating while the ``SNP_INV`` answer is slow
     - ``tb-mnt-range-chained``, ``tb-victim-chain``
   * - Random initial state of every flop
     - ``tb-rand-init``
   * - Registers, refused writes, unmapped addresses, interrupt, counters
     - ``tb-apb``, ``tb-apb-s8``
   * - Register access in the first cycle after reset
     - ``tb-apb-reset``
   * - Build sizes: slices 1, 2, 4, 8, ways 8 and 16, cores 4, 8, 16
     - 1 slice in ``tb-smoke``, ``tb-random-s1``, ``tb-narrow-mask`` and
       ``tb-backinv-upgrade``. 8 slices in ``tb-smoke-s8``,
       ``tb-random-s8``, ``tb-apb-s8`` and the performance tests. 16 ways
       in every ``-s8`` test, ``tb-random-s1``, ``tb-backpressure`` and
       ``tb-mask-shrink``. 16 cores in ``tb-random``, ``tb-mem-error`` and
       every ``-s8`` test. The default build (8 slices, 2,048 sets, 16
       ways, 16 cores) in ``tb-smoke-default`` and ``tb-random-default``
   * - Stash unit: burst splitting in INCR and WRAP order, refused bursts,
       home slice of each line, one line per ID in the slices and ID order,
       different IDs overlapping, B after every line with ``SLVERR``
       collected, R in acceptance and beat order with ``SLVERR`` per beat,
       B and R backpressure, port closed in reset and until the sweep ends,
       first-cycle acceptance, reset in mid-traffic
     - ``test-stash`` (unit testbench with slice stand-ins, 1, 2, 4 and 8
       slices) and ``kl_chk_stash``
   * - A beat per cycle for whole-line hinted writes over several IDs
     - ``test-stash`` (``stash-stream``) at the unit, with slice stand-ins
       that complete a line in 12 to 20 cycles, and ``tb-stash-stream`` at
       the top level (64 bursts of four lines over 16 IDs, 8 slices). The
       top-level test fails unless W takes a beat in every cycle from its
       first beat to its last. ``tb-stash-throughput`` measures lines per
       cycle at the top level with bursts of 2 lines and with bursts of 2, 4
       and 8 lines, over 16 IDs
   * - Stash writes and reads at the top level
     - ``tb-stash-slice`` (1 slice) and ``tb-stash-slice-s2`` (2 slices)
       send one-line bursts through the stash port, with distinct IDs:
       hinted and plain writes, whole and partial, on resident lines, on
       lines a core holds in E or M and on lines not resident, device reads
       that hit, miss or meet an M holder, a failed merge read with and
       without a refused memory write, a failed device read, and (1 slice)
       a partial write over a word with a double-bit error. They check core
       data, memory, ``BRESP`` and ``RRESP`` themselves and run the
       scoreboard silent, because they were written before the reference
       model held stash operations
   * - Every atomic func at every size and offset, with old values and
       operands at the sign and wrap boundaries, and undefined funcs
     - ``test-atom`` (``atom-boundary``, ``atom-random``, ``atom-reset``,
       ``atom-random-init``) against a reference, and ``kl_chk_atom`` in
       every simulation that holds ``kl_atom``
   * - ``ATOMIC`` at the top level: every func at every size at the edges
       of a word and of a line, operand bits above the size ignored, the
       old value in ``DATA_AT`` and the worked examples of the
       specification
     - ``tb-at-ops``, with the test's own reading of the operation table
       beside the model
   * - Each lookup outcome of an atomic (hit with no holder, with cores in
       S, with another core in M, with the requester in S, E or M, and a
       miss over a clean and over a dirty victim) for every func at every
       size, the line held by no core afterwards and written to memory
       only when dirty
     - ``tb-at-lookup``, and ``tb-random`` and ``tb-at-hotline``, which mix
       atomics with reads and write-backs from every core
   * - Same-line outcomes of an atomic with write-backs, upgrades,
       ``EVICT``, back-invalidation, range maintenance and scrub, and with
       stash writes
     - ``tb-at-race`` (a ``WRITEBACK`` from 4 cycles before to 4 after the
       atomic, a back-invalidation from 3 before to 3 after, range
       operations and scrub under atomics and reads from every core),
       ``tb-at-stash``, and ``tb-at-backinv``, ``tb-at-flush``,
       ``tb-at-scrub``, ``tb-at-stash-order``, ``tb-at-upgrade`` and
       ``tb-at-evict``, which assert each order (see Far atomics)
   * - Class quota reached and way mask shrunk with atomics waiting
     - ``tb-at-quota``, ``tb-at-mask-keep``
   * - Atomic errors: undefined func and misaligned offset, uncorrectable
       target word and other word of a dirty line, uncorrectable word in a
       clean line, fill read error, and ``AT_DATA`` from a core that no
       ``AT_GO`` asked or for an idle tracker, a second ``AT_DATA`` for one
       tracker and an ``AT_DATA`` with beat 1
     - ``tb-at-proto-error``, ``tb-at-ded-target``, ``tb-at-ded-other``,
       ``tb-at-ded-clean``, ``tb-stash-ded-clean``,
       ``tb-at-fill-error-late``, ``tb-at-stray``, ``tb-at-data-twice``,
       ``tb-at-data-beat1``
   * - A refused fill answered at the shortest memory latency while the
       core holds ``AT_DATA`` from 4 cycles before the ``DATA_AT`` to 64
       after it, then a second ``ATOMIC`` to the line from the same core.
       Both are answered and no tracker stays busy
     - ``tb-cex-at-error-before-operand``
   * - Per-slice counters of atomics performed and answered with an error
     - ``test-regs`` at the register block, and ``tb-at-counters`` at the
       top level against the model's counts after performed atomics (CAS
       that matches and one that does not among them) and refused ones
   * - Reset with atomics in flight, and an ``ATOMIC`` in the first cycle
       after credits return
     - ``tb-at-reset``
   * - Read-modify-write in the data array, poison code
     - ``data-merge`` (merges among hit reads and tracker traffic, whole and
       partial strobes, read back), ``data-poison`` (merges over words with
       injected single and double errors: covered words written clean,
       partly covered bad words poisoned, later reads flagged),
       ``data-events-poison``, and ``kl_chk_data``, which checks the merge
       handshake, one merge at a time and the bank held from the merge read
       to its write
   * - Stash writes with and without the hint: allocation into
       ``REG_STASH_CLASS`` under its way mask and quota, victims written
       back, resident lines updated in place, misses without the hint sent
       to memory with the device's strobes, partial lines merged
     - ``tb-stash-partial``, ``tb-stash-noalloc``, ``tb-stash-one-way``
       and the random stash tests, against the model
   * - Every core copy invalidated before a stash write is performed, and
       dirty data of an M holder merged under the device's bytes
     - ``tb-stash-partial`` (holders in M, E and S), ``tb-stash-flag`` and
       the random stash tests
   * - Writes of one ``AWID`` performed in order, the next line issued only
       after the previous one is performed, ``BRESP`` after every line
     - ``tb-stash-flag`` (a core that sees the new flag must see the new
       line) and the model's order checks in every stash test
   * - Coherent device reads that never allocate, R in acceptance and beat
       order, ``SLVERR`` for a failed memory read or a poisoned line
     - The random stash tests, ``tb-stash-poison`` and
       ``tb-stash-backpressure``
   * - Refused bursts (FIXED, wrong size, WRAP of a wrong length)
     - ``tb-stash-bad-burst``
   * - A device write and a core ``RD_UNIQUE`` of one line in the same
       cycles
     - ``tb-stash-race``, which sweeps the write from 2 cycles before to 10
       cycles after the read and fails unless both orders occur
   * - B and R backpressure on the stash port
     - ``tb-stash-backpressure``
   * - Stash port closed in reset and during the sweep, reset in
       mid-traffic, a write taken in the first ready cycle
     - ``tb-stash-reset``
   * - Random core and device traffic at 1, 2, 4 and 8 slices
     - ``tb-stash-random-s1``, ``-s2``, ``-s4`` and ``-s8``
   * - Writes of two IDs to one line, and two reads of one line, in the
       slices at once
     - The random stash tests, which fail unless both occur, and the
       shared-line flow of ``test-model`` (case ``stash``)
   * - The lower half of a WRAP burst served before its upper half, with a
       write of the line between them and a second read of the line
     - The WRAP flow of ``test-model`` (case ``stash``) and
       ``tb-stash-reset``
   * - Memory read and write errors under random stash traffic, failed
       merge reads among them
     - ``tb-stash-mem-error`` and ``tb-stash-mem-error-s2``
   * - Stash operations of one slice waiting for trackers while those of
       the other slices are performed and answered
     - ``tb-stash-hol`` (2 slices) and ``tb-stash-hol-s4`` (4 slices)
   * - Maintenance by set and way, over all lines and by range: snoops,
       memory writes, core states and later reads
     - ``tb-mnt-clean-m``, ``tb-mnt-inv-dirty``, ``tb-mnt-inv-all``,
       ``tb-mnt-range-inflight``, ``tb-mnt-sw-owned``, ``tb-mnt-all-random``,
       ``test-model-mnt``
   * - Maintenance registers, refused starts, busy, done and its interrupt
     - ``tb-mnt-regs``, and every maintenance test through its sequence
   * - Patrol scrub: interval, correction of single-bit errors, logging and
       counting of double-bit errors, ways that trackers own
     - ``tb-scrub-ecc``, ``tb-scrub-owned`` for data errors, and
       ``tb-scrub-tag`` for tag errors: single-bit errors in data and check
       bits corrected once and logged, a double-bit error in a dirty entry
       logged with its mark, the way invalidated and the class occupancy
       lowered
   * - Tag errors met by core requests: replay of a corrected lookup, a
       stuck bit, a double-bit error
     - ``tb-tag-lookup``
   * - Memory read and write errors logged with the memory's response code
     - ``tb-errlog-resp``
   * - Maintenance engine and patrol scrub
     - ``test-mnt`` (start rules, busy, done and the interrupt),
       ``tb-mnt-smoke`` and ``tb-mnt-smoke-s4`` (every operation and scope
       against memory and core states), ``tb-mnt-traffic`` (clean under
       dirty-victim traffic), ``tb-scrub-smoke`` (correction and logging)
       and ``tb-mnt-flush-slice`` (its own flush figure), each with its own
       checks and the scoreboard
   * - A fill forwarded to its requester while the write of its dirty
       victim (dirty in the array or held M by a core) still waits for its
       response
     - ``tb-miss-fwd-victim``, which holds the victim's write response and
       fails unless all four fills reach their cores before it is released
   * - A request for a line in the cycles right after its tracker's
       ``COMP_ACK``, while the tracker's final directory write may still be
       queued: reads and ``RD_UNIQUE`` from another core, and a
       ``WRITEBACK`` or ``EVICT`` from the same core
     - ``tb-miss-retire-gap`` sweeps the second request from 0 to 8 cycles
       after the ``COMP_ACK`` and fails unless one lookup is admitted in the
       cycle after the first tracker retires
   * - A back-invalidation of a line whose own tracker is retiring, the line
       held E or M
     - ``tb-miss-backinv-retire`` (gaps of 0 to 5 cycles after the
       ``COMP_ACK``)
   * - Write-backs and a range clean complete while all 61 general
       trackers hold misses
     - ``tb-miss-pool-full``, which fails unless the write-backs and the
       clean finish while the general pool is still full
   * - First ``DATA`` beat of a fill at most 4 cycles after its first R beat
       at the slice's memory port, with data-out idle
     - ``tb-miss-fwd-bound`` (16 misses over 2 slices, the worst case is
       printed)
   * - First ``DATA`` beat at most 4 cycles after the second R beat when
       the two R beats are not in consecutive cycles
     - ``tb-miss-fwd-gap``, with every second R beat 6 cycles late
   * - A fill that finds the data-out queue full waits in its tracker and
       reaches its core within ``T_out`` of its last R beat, while read hits
       keep data out saturated
     - ``tb-miss-fwd-saturated`` (24 misses of core 0 while 15 cores send
       hits), which fails unless data out stays at least 90% busy and some
       fills wait
   * - A fill whose first R beat is ``OKAY`` and whose last is ``SLVERR``,
       with a second core's read of the line chained behind it, into an
       invalid way, over a clean victim and over a dirty victim, the second
       read sent 0 to 40 cycles after the first
     - ``tb-fill-beat-error``, ``tb-fill-beat-error-s2`` and
       ``tb-fill-beat-error-seed3``, which fail when a reader gets data that
       is not memory's without the error flag, when a third read after the
       error does not return memory's data, or when fewer than all but three
       second readers arrive before the first reader's data
   * - A fill or a core ``WRITEBACK`` of a line, with a chained read from
       another core, while three cores hit the other sets of the line's data
       bank (sets equal modulo 4)
     - ``tb-fill-bank-busy`` and ``tb-fill-bank-busy-s2``, which fail when
       the chained read does not return memory's data or the written-back
       line, or when the bank is looked up in fewer than a third of the
       cycles. Data out carries one line every two cycles, so read hits
       cannot take the bank in every cycle
   * - Misses into invalid ways mixed with misses over dirty victims, each
       core's misses among three read hits, so that forwards are refused. The
       memory read latency steps over 12 to 31 cycles from round to round,
       because below 16 cycles every fill beat arrives ahead of the hits
     - ``tb-fill-fwd-refused`` and ``tb-fill-fwd-refused-s2``, which fail
       when a read is not answered, on the watchdogs and the tracker
       retirement bound, and when no fill into an invalid way misses its
       forward
   * - Every class held at its tracker quota, and a quota lowered below the
       trackers a class has in use
     - ``tb-quota-classes``
   * - Unexpected core messages of every kind logged as ``ERR_PROTOCOL``
       with their kind and core, dropped with their credits returned, and a
       clean and invalidate whose memory write is refused
     - ``tb-errlog-kinds``, and ``tb-proto-slice-id`` for RSP up and DAT up
       flits that name a slice outside the build, among them a DAT up line
       whose beat 1 alone does, logged at the slice of the line
   * - Patrol scrub held off the snoop-driven trackers while maintenance
       runs in the slice, and resumed after it
     - ``tb-mnt-flush-scrub`` (a whole-slice flush with scrub at interval
       0, which must keep two line operations in flight)
   * - Reads, an upgrade and an evict that find the requester alone in the
       core-valid vector
     - ``tb-dir-states``
   * - Maintenance completion: done after every write owed at the last
       retirement, not waiting for later writes, and within 4 cycles of the
       finish
     - ``tb-mnt-done-wait``, ``tb-mnt-evb-victim`` and the model's done
       check for the lower side. ``tb-mnt-late-victim`` and
       ``tb-mnt-late-victim-s2`` for later writes,
       and ``tb-mnt-done-bound`` for the 4 cycles, where the finish is a
       write response at the port. The model does not check the upper side,
       because the specification sets the finish by events inside the block

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Invariant
     - Checked by
   * - Valid ways' fill positions in a set always form a permutation
     - The scoreboard holds the replacement state and compares every victim,
       so a fill stack that stops being a permutation shows as a wrong victim
   * - The core-valid vector covers every core copy, and at most one core
       holds the line in E or M
     - The scoreboard, at every message to a core and at ``final_check``.
       The core models fail on ``COMP`` for a line they no longer hold
   * - Dirty data exists in exactly one place until memory acknowledges it
     - The scoreboard, at every memory write and at ``final_check``, in
       every random test and ``tb-dirty-victims``
   * - Every tracker retires within a bound
     - The scoreboard's retirement bound per tracker, the busy bound of
       ``kl_fv_entry`` in every tracker entry, the specification's
       retirement bound in ``kl_chk_trk``, and the testbench watchdog
       (no progress for the longer of 20,000 cycles and one tracker's own
       work fails the test), all taken from the limits that the test gives.
       ``tb-slow-memory`` (memory answering after 4,500 cycles) and
       ``tb-one-way-crowd`` with ``-seed2`` and ``-seed3`` (waits of
       thousands of cycles for the one way of a class) must pass these
       checks. The proofs below cover one entry and the chains, and
       ``formal-trk-entry`` proves that an atomic's entry never retires
       before its ``AT_DATA``

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Corner case
     - Covered by
   * - A back-invalidation hits a line whose upgrade from the same core is
       still in flight
     - ``tb-backinv-upgrade`` sweeps the upgrade from 2 cycles before to 4
       cycles after the miss and fails unless a snoop met the upgrade
   * - An epoch boundary falls during a leader-set fill
     - ``tb-epoch-fill`` ends an epoch 0 to 7 allocations after a held
       leader-set fill, in 16 rounds, and ``tb-epoch-leader`` fails unless an
       epoch ends while a leader-set fill waits for memory. The random tests
       also set the epoch to 2\ :sup:`10` fills and crowd sets that include
       leader sets, and the scoreboard checks every victim across the
       boundary
   * - A class's way mask shrinks while the class still holds lines outside
       the new mask
     - ``tb-mask-shrink``
   * - A double-bit error appears in a dirty victim
     - ``tb-ded-dirty-victim`` (evicted by a miss) and ``tb-mnt-ded-flush``
       (flushed by set and way)
   * - A range flush meets an in-flight miss to the same set
     - ``tb-mnt-range-inflight`` fails unless a maintenance lookup waits while
       the miss is active
   * - An ``ATOMIC`` from a core that holds the line in S, E or M, which
       answers its own ``SNP_INV`` while the atomic is outstanding
     - ``tb-at-lookup``, ``tb-at-own-store`` (a store between the
       ``ATOMIC`` and its snoop), and ``tb-at-backinv`` for a
       back-invalidation that reaches the requester
   * - An ``ATOMIC`` while another core holds the line in M, and while that
       core's ``WRITEBACK`` of the line is in flight
     - ``tb-at-lookup`` for the M holder, ``tb-at-race`` for the
       write-back, which fails unless both ``WB_GO`` and ``WB_STALE``
       occur
   * - An ``AT_DATA`` held back past a fill read error, then another core's
       atomic
     - ``tb-at-fill-error-late``
   * - A ``DATA_AT`` with the error flag that reaches the core before its
       ``AT_GO``, because the core holds back RSP down credits
     - ``tb-cex-at-error-before-operand``, added with the fix
   * - An atomic or partial stash write that re-runs after an uncorrectable
       word in a clean line, with a one-way class mask
     - ``tb-cex-at-refetch-own-way`` and ``tb-cex-stash-refetch-own-way``,
       added with the fix
   * - The re-run finds an uncorrectable word again in the line it filled
     - ``tb-at-ded-stuck`` and ``tb-stash-ded-stuck``, added with the fix

Design-review findings
----------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Finding
     - Covered by
   * - Same-set miss racing a ``WRITEBACK``, ``UPGRADE`` or read of the
       victim line
     - ``tb-same-set-race`` at gaps of 1 to 4 cycles
   * - Narrow class mask with no candidate way, zero mask
     - ``tb-narrow-mask``, ``tb-narrow-random``, ``tb-apb``
   * - Scrub or set/way maintenance racing a tracker
     - ``tb-mnt-sw-owned``, ``tb-scrub-owned``, and the owned-way check of
       the scoreboard in every test. ``tb-mnt-traffic`` runs a set/way walk
       among core traffic with the checkers on
   * - Maintenance done before memory acknowledges the eviction buffer
     - ``tb-mnt-done-wait``, ``tb-mnt-evb-victim``, ``test-model-mnt``, and
       the done check of the scoreboard in every maintenance test. Done
       waiting for writes that start after the last line operation retired
       is caught by ``tb-mnt-late-victim``
   * - Stuck tag bit and endless replay
     - ``tb-tag-lookup`` holds a tag bit stuck under a core read, which
       must replay once, log ``ERR_TAG_CE`` and ``ERR_TAG_HARD`` and hit
   * - Fill ``SLVERR`` followed by another core's ``RD_UNIQUE``
     - ``tb-fill-error``
   * - Dirty or exclusively held victims and the tracker's line buffer
     - ``tb-dirty-victims``
   * - Racing upgrades from two or more cores
     - ``tb-upgrade-race``
   * - Stash ordering across slices
     - ``test-stash`` checks at the unit that lines of one ID go to their
       home slices one at a time in burst order. ``tb-stash-flag`` writes
       A and F of one ID in two slices while cores hold A, and the model
       checks the order of every ID in every stash test
   * - Device read of a missing line whose memory read fails, and the same
       read once memory answers again
     - ``tb-stash-read-fail``
   * - Failed merge read of a partial stash write
     - ``tb-stash-merge-fail``, with the memory write of the device's bytes
       answered ``OKAY`` and ``SLVERR``
   * - Partial write over an uncorrectable word (poison code)
     - ``tb-stash-poison``
   * - Atomic or partial stash write into a clean line with an
       uncorrectable word
     - ``tb-at-ded-clean``, ``tb-stash-ded-clean``
   * - Atomics to one line from 16 cores
     - ``tb-at-hotline``, ``-s2``, ``-s4`` and ``-s8``
   * - Late ``AT_DATA`` after a fill read error and a reused tracker
     - ``tb-at-fill-error-late``, ``formal-trk-entry``
   * - Stash write completion before every snoop is answered, or before an
       M holder's dirty data has arrived
     - ``kl_chk_trk_stash`` in every simulation, exercised by
       ``tb-stash-slice`` and every stash test of the device agent
   * - Miss throughput with 61 general trackers, and latency isolation
       under quotas
     - ``tb-miss-throughput`` measures misses per cycle and the miss
       lifetime, ``tb-hit-isolation`` the latency under quotas
   * - Dirty evictions per cycle with 64 eviction-buffer lines
     - ``tb-evict-throughput`` measures dirty evictions and write-channel
       busy with every victim dirty
   * - Maintenance start during the initialization sweep
     - ``tb-apb-reset`` writes the start right after reset and expects
       ``PSLVERR``. ``tb-mnt-reset`` does the same after a reset in
       mid-flush and then checks that the first start after the sweep works
   * - A fill whose data-out request is refused under saturating hits, and
       R beats that are not in consecutive cycles
     - ``tb-miss-fwd-saturated``, ``tb-miss-fwd-gap``
   * - A flush that shares the snoop-driven trackers with patrol scrub
     - ``tb-mnt-flush-scrub``
   * - A tracker line parked in the eviction buffer's write skid while its
       entry is dropped, freed and reserved by another tracker
     - ``formal-evb-bmc`` with stray writes allowed, and
       ``formal-evb-reach``
   * - DAT up beat 1 naming no slice of the build while its beat 0 does
     - ``tb-proto-slice-id``
   * - A maintenance probe that carries the snoop pool's offer, tracker 0,
       while both snoop-driven trackers are busy
     - ``test-trk-probe-offer``
   * - A set/way operation that becomes a second tail of a line with a
       waiting chain, and an eviction-buffer waiter whose line is taken as
       victim
     - ``formal-trk-chain-serial`` fails with either old rule, and
       ``kl_fv_chain`` in every top-level test
   * - A stream of device writes without the hint in the stash class at
       ``RATE`` 0 while a device read of the class waits, and class 0's
       fills evicting class 1's dirty lines while a read of class 1 waits
     - ``tb-mbw-dev-stream`` and ``tb-mbw-victim-class``
   * - One round-robin pointer over every tracker, which never reaches
       most trackers of a held class of 40 beside the lone tracker of an
       unregulated class
     - ``tb-mbw-lone-tracker`` and ``tb-mbw-lone-tracker-s4``
   * - A class over its limit borrowing bandwidth that no allowed class
       uses
     - ``tb-mbw-isolation`` and ``tb-mbw-isolation-open``
   * - A held read keeping its victim line, another class's line X, locked
       for the whole wait
     - ``tb-mbw-victim-release`` for X dirty, held M, held E and clean
   * - Lines that stopped hitting keep the deep fill positions of every set
       after a stream or an earlier loop, so a later loop misses every line
     - ``test-repl-after-stream-*`` and ``test-repl-after-loop-*`` for the
       ratio, the release draw case of ``test-model`` (the register's
       values and a victim that the draw moves, worked by hand), and the
       reference of ``test-repl``, which compares every victim of the
       engine with the draw applied

Far atomics
-----------

The table maps each item of far-atomic verification to the tests that
stimulate it and to the check that decides it. A test named here reaches its
case on purpose and fails when it does not, unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Item
     - Tests
     - Check that decides it
   * - The core model sends ``ATOMIC`` from any line state, answers
       ``AT_GO`` with one ``AT_DATA`` after a drawn delay within the core
       limit, takes ``DATA_AT``, and answers snoops of the line while its
       atomic is outstanding, its own copy included
     - Every test with atomics. ``tb-at-lookup``, ``tb-at-backinv``,
       ``tb-at-hotline`` and ``tb-random`` for the own copy, and
       ``tb-at-own-store`` for a store into it after the ``ATOMIC`` has
       left
     - The core model fails an ``AT_DATA`` that leaves more than
       ``L_core`` cycles after its ``AT_GO`` (the limit the test gives the
       scoreboard), a second ``AT_GO``, ``DATA_AT`` for another request,
       ``DATA_AT`` while it still holds the line, and beats that disagree
       on the error flag. ``snoop meets own ATOMIC`` is a required cover
       point of these tests, and ``tb-at-own-store`` requires the old value
       to hold the store
   * - The reference model performs each atomic at its place in the
       slice's admission order
     - Every test with atomics
     - The scoreboard performs an atomic when its ``DATA_AT`` arrives or
       its tracker retires, and fails a chained tracker that re-enters
       before its predecessor retires, so a later request of the line sees
       the atomic's result. ``tb-at-hotline`` requires the hot line to hold
       exactly the number of additions, and ``tb-at-backinv``,
       ``tb-at-flush``, ``tb-at-stash-order``, ``tb-at-upgrade`` and
       ``tb-at-evict`` assert each order of a pair through the probes
   * - Every old value and error flag
     - Every test with atomics
     - ``core_data_at`` compares the error flag, the old value and the
       zero bits above it with the model, and ``final_check`` fails a
       ``DATA_AT`` that never arrived
   * - The memory image at the end of every test
     - Every top-level test, and a whole clean at the end of every test
       built on the atomic test base
     - ``final_check`` compares the model's memory, built from the block's
       writes as each is checked, with the latest value of every line that
       no one holds dirty. The atomic tests also clean every line after
       their body and compare the memory model's store with the model's
       value of every line that changed. ``tb-at-stash-order`` does the
       same for its lines, and ``tb-at-stash``, ``tb-stash-ded-clean``,
       ``tb-cex-stash-refetch-own-way`` and ``tb-stash-ded-stuck`` clean
       every line after their body and compare every line that changed
   * - Atomics in the random traffic of every top-level random test
     - ``tb-random`` and its sizes, ``tb-rand-init`` and its sizes,
       ``tb-backpressure``, ``tb-mem-error``, ``tb-dirty-victims``,
       ``tb-reset-mid``, ``tb-narrow-random``, ``tb-mnt-all-random``,
       ``tb-mnt-traffic``, ``tb-mnt-mem-error``, the random stash tests
       and the stress tests
     - ``AT_GO`` and ``DATA_AT`` are required cover points of every test
       whose random mix draws atomics. The throughput and hit tests use
       stream and hit sequences without atomics
   * - A hot-line random test with atomics, reads and write-backs from
       every core on a few lines at 1, 2, 4 and 8 slices
     - ``tb-at-hotline``, ``-s2``, ``-s4`` and ``-s8``
     - The scoreboard, the required points ``snoop meets own ATOMIC``,
       ``WRITEBACK`` and ``WB_GO``, and the sum on the hot line
   * - Every func at every size, at the first and last aligned offsets of
       a word and of a line, at the sign and carry boundaries, and ``CAS``
       that matches and that does not
     - ``tb-at-ops``
     - The test's own reading of the operation table for the old value
       and the value read back, and the worked examples of the
       specification byte for byte
   * - Hit with no holder, with S holders, held M by another core, held by
       the requester, and a miss over a clean and over a dirty victim held
       M
     - ``tb-at-lookup``
     - No error flag, no core left holding the line, a later read that
       snoops nobody, a ``MISS`` result, and exactly one memory write with
       the victim's data for the dirty victim and none for the clean one
   * - A back-invalidation of the atomic's line
     - ``tb-at-backinv``, ``tb-at-race``
     - ``tb-at-backinv`` sweeps the miss that evicts the line from 3
       cycles after to 6 before the atomic, with the line held M by another
       core or by the requester. Both orders must occur for each holder.
       Atomic first: it hits, the miss sees ``NO_WAY`` and then evicts the
       line with the atomic's sum. Eviction first: the atomic is chained
       (at least once per holder) or waits for the buffer, then misses, and
       returns the holder's data. The requester must answer the
       back-invalidation with its ``ATOMIC`` outstanding
   * - An ``UPGRADE`` from the only S holder of the atomic's line, sent
       from 24 cycles after another core's ``ATOMIC`` to 6 cycles before
       it, with the holder answering snoops at once or 30 cycles late
     - ``tb-at-upgrade``
     - Both orders must occur with an ``UPGRADE`` admitted, and each must
       be chained at least once. Upgrade first: ``COMP``, then exactly one
       ``SNP_INV`` reaching the holder in E, the atomic looked up again
       only after the upgrade retired, and a later read that hits, snoops
       nobody and gets ``DATA_E`` with the sum. Atomic first: the snoop
       meets the upgrade in flight, no ``COMP``, ``DATA_E`` with the line
       and the sum, served after the atomic retired. In both the old
       value is the clean line's word. An upgrade that the snoop turned
       into ``RD_UNIQUE`` before it left is counted apart
   * - An ``EVICT`` of a clean copy and an ``ATOMIC`` of the line
     - ``tb-at-evict``
     - Another core in E, and in S beside a third core, evicts from 24
       cycles after the atomic to 6 before it. Both orders must occur for
       each state, and the crossing ``EVICT`` must be chained at least
       once. ``EVICT`` first: the evicting core gets no snoop. Atomic
       first: it gets exactly one ``SNP_INV``, answered from I. The old
       value is the clean word, the S holder beside it is snooped once,
       and a later read hits, snoops nobody and gets ``DATA_E`` with the
       sum. The requester's own ``EVICT`` 0 to 3 cycles ahead of its
       ``ATOMIC`` is the one order that the core rules allow, and the
       ``EVICT`` must be looked up first with no snoop to the requester
   * - A write-back in flight
     - ``tb-at-race``
     - ``WB_GO``, ``WB_STALE`` and ``snoop meets write-back buffer`` are
       required, and the scoreboard checks the data of each order
   * - A range flush
     - ``tb-at-flush``, ``tb-at-race``
     - For clean, invalidate and clean-and-invalidate in each order: with
       the atomic first, done after its retirement and memory and the next
       read as the operation leaves the atomic's value. With the operation
       first, the atomic chained behind the line operation and its old
       value the data the operation left
   * - A stash write and a device read
     - ``tb-at-stash-order``, ``tb-at-stash``
     - With the atomic first, the device write chained, ``BRESP`` after
       the atomic retired and the line the device's bytes over the
       atomic's result. With the write first, the atomic chained and its
       old value the device's bytes over memory's or the M holder's data.
       A device read that comes later returns the atomic's value
   * - Patrol scrub
     - ``tb-at-scrub``, ``tb-at-race``
     - Scrub must reach the atomic's set while the atomic owns the way,
       exactly one corrected error is logged (the atomic's own read of the
       line), and the line holds the atomic's sum
   * - The way mask shrinking and the quota reached with atomics pending
     - ``tb-at-quota``, ``tb-at-mask-keep``
     - Exactly 2 trackers active against a quota of 2. Atomics admitted
       after the mask shrinks hit their lines in their old ways outside the
       mask, and atomics that miss fill inside it, after ``NO_WAY`` when
       pending atomics own those ways
   * - Reset in mid-atomic, and an atomic in the first cycle after reset
     - ``tb-at-reset``
     - Trackers active at the reset, the ``ATOMIC`` sent in the cycle after
       the first credit, and its old value memory's
   * - Undefined func, misaligned size and offset
     - ``tb-at-proto-error``
     - Error flag with zero data, protocol kind 6 with the line logged,
       the holder still invalidated, the miss still filled, the line
       unchanged and the error counters
   * - Uncorrectable target word, and another word, of a dirty line
     - ``tb-at-ded-target``, ``tb-at-ded-other``
     - Error flag only for the target word, ``ERR_DATA_UE`` logged, the bad
       word still flagged on a read and written to memory with its flipped
       bits, and the sum in memory for the other word
   * - Refetch of a clean line with an uncorrectable word, for an atomic
       and for a partial stash write
     - ``tb-at-ded-clean``, ``tb-stash-ded-clean``,
       ``tb-cex-at-refetch-own-way``, ``tb-cex-stash-refetch-own-way``,
       ``tb-at-ded-stuck``, ``tb-stash-ded-stuck``
     - The refetch count of the model, old value and later reads from
       memory's copy without the error flag, and for a stuck word the
       error flag or the device's bytes in memory
   * - Memory read error with ``AT_DATA`` held back past it
     - ``tb-at-fill-error-late``, ``tb-cex-at-error-before-operand``
     - Error flag, the tracker still active after the ``DATA_AT`` until
       the ``AT_DATA`` arrives, one ``ERR_MEM_RD``, the next read a miss
       with memory's data, and a second atomic of the line performed
   * - ``AT_DATA`` from a wrong core
     - ``tb-at-stray``, ``tb-at-data-twice``, ``tb-at-data-beat1``
     - Protocol kind 4 counted once per stray beat and the line holding
       the requester's own operand
   * - Unloaded atomic latency and atomics on one line from 16 cores
     - ``tb-at-latency``, ``tb-at-hotline``, ``-s2``, ``-s4`` and ``-s8``
     - See Targets

Memory bandwidth regulator
--------------------------

The directed regulator tests watch the grant probes of every slice. Their
grant monitor fails a grant to a tracker that holds no request or has no
lookup result since its admission or its last grant, a grant in a class
other than its request's, a grant that charges no line, and a tracker of a
class granted twice while another ask of the class waits. In the tests
whose class gets no new trackers during a wait it also fails an ask that
waits behind ``Q`` or more grants of its class, with ``Q`` the most trackers
the class held meanwhile. The bucket checker of the environment runs in
each of them, and every test ends by comparing the read and write counters
of every slice with the model.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Item
     - Tests
     - Check that decides it
   * - Design review: device writes without the hint at ``RATE`` 0 with a
       device read of the stash class waiting
     - ``tb-mbw-dev-stream``
     - Ten IDs write 40 lines that are not resident. The read must meet
       at least four trackers of the class, take a tracker of the stash
       class, charge one read line, and be granted behind at most ``Q`` - 1
       grants of its class and within ``T_mbw``. Every write line reaches
       memory after its grant. The counters read 1 and 40 lines and a
       nonzero held count
   * - Design review: class 0's fills evicting class 1's dirty lines while
       class 1 reads at ``RATE`` 0
     - ``tb-mbw-victim-class``
     - Sixteen fills of class 0 each charge a read and a write line to
       class 0. Class 1 is granted within 2 * 256 + 16 cycles of its
       previous grant whenever an ask of it waited, so none of class 0's
       victims was charged to it. ``SREG_MBW_WR``\ (1) does not change,
       class 0 counts no held cycle, and memory holds class 1's data
   * - Design review: the lone tracker of an unregulated class beside a
       class of 40 trackers held at ``RATE`` 0
     - ``tb-mbw-lone-tracker``, ``-s4``
     - In every slice each of the 40 trackers is granted once and the lone
       tracker at least 10 times over the run. Every class 1 read is
       answered within ``T_own`` + ``T_mbw`` and every class 0 read within
       ``T_own``, and the class keeps the window bound
   * - Design review: a held read of class 1 whose victim is class 0's line
       X, with a re-read, a ``WRITEBACK`` and an ``EVICT`` of X racing the
       eviction
     - ``tb-mbw-victim-release``
     - Cases for X dirty (re-read at 0 and 40 cycles), held M with a
       ``WRITEBACK`` and held E with an ``EVICT`` at 0 to 8 cycles, and
       clean. The read's victim must be X. The re-read is answered within
       200 cycles plus both memory latencies, the ``WRITEBACK`` answered
       and the ``EVICT`` retired within 200 cycles plus the read latency,
       all before the held read's grant and AXI read. At least one
       ``WRITEBACK`` and one ``EVICT`` must reach the slice, and the model
       checks the data of every line
   * - ``EN`` set and cleared with asks held
     - ``tb-mbw-enable``, ``-s4``
     - After ``EN`` is set on an idle class, the first ``BURST`` + 1 asks
       of every slice are each granted within 6 cycles, the rest are held
       and counted as held. After ``EN`` is cleared every held ask is
       granted within 20 cycles and the held counter stops. Setting
       ``EN`` again gives a full balance again, and setting it in the
       middle of a stream keeps the window bound at 100 and 400 cycles
   * - ``RATE`` lowered and raised, and ``BURST`` shrunk, in mid-stream
     - ``tb-mbw-rate-change``
     - Windows of 2,000 cycles at ``RATE`` 63, 7 and 47 and of 1,000 cycles
       after ``BURST`` shrinks to 0, each from the cycle the slice uses
       the setting. Each keeps the window bound and, with asks waiting in
       at least 95% of it, takes its refill less ``BURST`` + 4 lines. A
       ``BURST`` shrunk from 63 to 1 over a full balance keeps the bound of
       ``BURST`` 1 in the next 150 cycles. The rates are printed
   * - The smallest rate with the class's whole quota held
     - ``tb-mbw-slowest``, ``-s4``
     - 61 misses per slice at ``RATE`` 0 and ``BURST`` 0. Every read
       answered within ``T_own`` + ``T_mbw``, none
       of the last finishing sooner than (61 - 3) * 256 cycles after the
       first was sent, and counters of 61 read lines, no write line and a
       held count of every slice
   * - The stash class regulated
     - ``tb-mbw-stash-order``, ``-s2``
     - Four IDs of unhinted bursts, hinted whole-line and partial writes
       and reads at ``RATE`` 7. Every unhinted line is granted once, in
       burst and beat order within its ID, and reaches memory after its
       grant. Each ``BRESP`` comes after the grants of all its lines. Every
       device operation takes a tracker of the stash class, whole-line
       hinted writes over invalid ways make no ask, and the counters read
       48 write lines and a read line for the partial write and each read.
       The stash model checks the order of every ID and each ``BRESP``
   * - Atomics of a regulated class, and the re-run after an
       uncorrectable word in a clean line
     - ``tb-mbw-atomic``
     - Eight atomic misses charge 8 read lines and 4 write lines for their
       4 dirty victims and return memory's value. A clean line with an
       uncorrectable word costs two memory reads and two charged read
       lines, the fill and the atomic's re-run, with one grant for the
       atomic, also when the word is stuck and the atomic ends with the
       error flag
   * - A range flush meeting held reads of its lines and sets
     - ``tb-mbw-flush``
     - Both classes held at ``RATE`` 0. The flush completes after the
       grants of the held reads it met, writes every dirty line of the
       range with the right data and leaves the reads' lines with no
       holder. No maintenance tracker is ever granted
   * - Reset with asks held, then an access in the first cycle after it
     - ``tb-mbw-reset``, ``-s4``
     - A read of ``REG_MBW``\ (1) set up in the first cycle after the
       reset returns 0x00003FFF within 19 cycles, every class reads its
       reset value and every counter 0. After a second reset, a read of
       the class that was held goes out in the cycle after the first
       credit and is granted within 4 cycles of its ask
   * - Registers and counters
     - ``tb-mbw-regs``, ``-s1``, ``-s8``
     - ``REG_VERSION`` reads 0x00010002. ``REG_MBW`` of every class resets
       to 0x00003FFF and reads back every pattern with the reserved bits
       0, with no refusal. Word 0x90 of a window is unmapped, and a write
       to a counter is ignored. Every counter of every slice starts at 0,
       the held counter grows only while an ask of a regulated class
       waits, and ``SREG_CNT_CLEAR`` of one slice clears its own counters
       alone
   * - Rate accuracy: a regulated class with more demand than its rate, at
       ``RATE`` 0, 15, 31 and 95, at 1, 2, 4 and 8 slices
     - ``tb-mbw-rate-s1``, ``-s2``, ``-s4``, ``-s8``
     - The lines charged in each slice over 20,000 cycles from the class's
       first held ask, counted at the grant probes and as the rise of
       ``SREG_MBW_RD`` plus ``SREG_MBW_WR`` over APB, lie within 2% of
       (``RATE`` + 1)/256 per cycle or within ``BURST`` + 3 lines, whichever
       is larger. Every slice must hold every class within 5,000 cycles.
       Every figure is printed
   * - The charge bound over any stretch of unchanged settings, and the
       setting changes under traffic
     - ``tb-mbw-rate-steps``, and each stretch of the rate and isolation
       runs
     - Between two uses of new settings of a regulated class, a slice
       charges it at most ``BURST`` + 3 + *n* (``RATE`` + 1)/256 lines in
       *n* cycles. ``tb-mbw-rate-steps`` takes class 1 through ``EN`` set,
       ``BURST`` 63 cut to 3 over a full balance, ``RATE`` 31 raised to 95,
       a refill to the cap, ``RATE`` lowered to 7, and ``EN`` cleared with
       asks held, each of which must be granted within 20 cycles of the
       cycle the slice uses the change. ``SREG_MBW_HELD`` of the class must
       then stay still for 1,000 cycles
   * - Isolation: class 0's sparse read misses beside 15 cores of class 1
       streaming misses, memory at one line per cycle for the whole block
     - ``tb-mbw-isolation``, ``tb-mbw-isolation-open``
     - Class 0's mean miss latency with class 1 streaming is at most 1.25
       times its unloaded value with class 1 at ``RATE`` 15, and more than
       1.25 times with class 1 unregulated, which shows that the run can
       fail. Both ratios are printed

Formal proofs
-------------

``make formal`` runs the proofs below. Every property is also bound into
every top-level test. A ``formal-*`` target is a proof, and a ``kl_fv_*``
name is the checker that holds its properties.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Property
     - Covered by
   * - No FIFO entry lost, duplicated or reordered
     - ``formal-fifo-d1`` to ``-d8`` (unbounded), ``kl_fv_fifo`` in every
       FIFO in simulation
   * - A round-robin requester served within N - 1 grants to others
     - ``formal-arb-n2``, ``-n5``, ``-n16`` (unbounded), ``kl_fv_rr_arb``
   * - REQ up credits never past ``CREDITS_REQ``, none before the sweep
       ends, each freed buffer's credit back within 2 cycles, every flit
       delivered once and in order
     - ``formal-fab-req-s1``, ``-s2`` (unbounded), ``kl_fv_fab_req``
   * - RSP up and DAT up: the same credit and delivery rules, every flit to
       the slice it names, delivery within twice (RSP up) or four times
       (DAT up, once a whole line waits) ``NUM_CORES`` cycles, and a DAT up
       beat 1 with a bad slice ID flagged at the slice of its beat 0
     - ``formal-fab-ursp-b1``, ``-b2``, ``formal-fab-udat-b1``, ``-b2``
       (15 cycles from reset), ``kl_fv_fab_up``
   * - APB quiet in reset, error only with ready, no wait state for global
       registers once the synchronized reset is released, at most 16 for
       slice windows and for a transfer begun before the release
     - ``formal-apb`` (unbounded), ``kl_fv_apb``
   * - The next write line of an ``AWID`` leaves only after the previous one
       is performed, and handles are never reused early
     - ``formal-stash-bmc`` (16 cycles from reset) with the cover
       ``formal-stash-reach``, ``kl_fv_stash`` through ``kl_fv_stash_map``
       in simulation
   * - The lookup result grants E or M only to a core that is then the
       line's sole holder, grants S only beside S holders and adds the
       requester, snoops exactly the other holders, and writes no exclusive
       entry with two holders
     - ``formal-dir-pipe`` (unbounded) with the cover ``formal-dir-reach``,
       ``kl_fv_dir`` in every top-level test
   * - A tracker's finish write leaves no other holder after a fill or an
       invalidating snoop, records the requester of every good grant, and
       keeps every core that was not snooped or kept its copy
     - ``formal-dir-fin`` (unbounded), ``kl_fv_fin`` at every tag write
       grant in every top-level test
   * - Every admitted request takes exactly the offered tracker of its pool,
       and that tracker is idle
     - ``formal-trk-pool`` (unbounded), ``kl_fv_pool`` in every top-level
       test
   * - Every tracker request port, the retirement port among them, grants
       one tracker at a time, only one that has requested since its last
       grant, and names it on its output
     - ``formal-trk-port-s0``, ``-s1`` (unbounded), ``kl_fv_trk_port`` in
       every tracker port
   * - Every allocated tracker retires exactly once, holds each request
       until its grant, and sends each response, snoop job, AR and finish
       write once
     - ``formal-trk-entry-safe`` (one entry, unbounded, under its 35 input
       rules), ``kl_fv_entry`` in every tracker entry of every top-level
       test, which also checks the input rules
   * - A chained request looks up again only after its predecessor has
       retired, and chains keep first-in first-out order
     - ``formal-trk-chain-order`` (two sets, 22 cycles from reset) and
       ``formal-trk-chain-serial`` (one set, 28 cycles), bounded. The
       whole slice is not proved. ``kl_fv_chain`` and ``kl_fv_trk`` in
       every top-level test
   * - Pool offers, allocation, freeing once, chained waits, and ready
       re-entries offered oldest first
     - ``formal-trk-chain-pool`` (unbounded), ``kl_fv_chain`` and
       ``kl_fv_wake`` in every top-level test
   * - Class open flags against the active trackers of each class
     - ``formal-trk-chain-class`` (18 cycles from reset), ``kl_fv_chain``
   * - An eviction-buffer entry is offered only when free, sent to memory
       once and only after its commit and its own line, and freed only after
       its write response or a dropped commit, and a tracker line written
       only into an entry its writer still holds
     - ``formal-evb-bmc`` (13 cycles from reset) with the cover
       ``formal-evb-reach``, ``kl_fv_evb`` in every top-level test
   * - Every tracker retires within the bound of the interface
       specification
     - Proved for one entry. ``formal-trk-entry-bound`` shows a busy period
       of at most 38 cycles under the proof's limits, unbounded, and
       ``formal-trk-entry-cover`` reaches 38, so the figure is tight. The
       re-entry wait is bounded only to 34 cycles from reset
       (``formal-trk-chain-wake``, re-entry within 18 cycles), and the
       whole-slice bound ``C * (T_own + T_reent)`` is not proved. In every
       top-level test ``kl_fv_entry`` checks 5,825 cycles within its
       limits, ``kl_fv_wake`` 1,024 cycles from ready to re-entry, and
       ``kl_chk_trk`` the whole-slice bound, worked out from the limits of
       the test and the take limit ``R`` that the run shows
   * - ``kl_atom`` gives the new word, the old value and the write flag of
       the reference expression for every func, size and offset
     - ``formal-atom-ops`` (unbounded), ``kl_chk_atom`` in simulation
   * - An atomic's tracker retires only after its ``AT_DATA`` has arrived,
       on every path
     - ``formal-trk-entry``, ``kl_fv_entry`` in every top-level test
   * - At most one core holds a line in E or M, ``DATA_S`` only after the
       E or M holder is snooped, one snoop of a line per core, none before
       ``COMP_ACK``
     - Not proved at the core ports. ``kl_fv_own`` checks four lines in
       every top-level test

Cover points
------------

Every top-level test prints a ``[COVER]`` line per event it saw, summed over
all cores and slices. A test fails when it misses a point that the table
requires of it, because the point then shows a hole in the test.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Test that must reach it
   * - ``result HIT``, ``result MISS``, ``victim valid``, ``result CHAIN``,
       ``re-entry``, ``WB_GO``, ``SNP_INV in M``, ``SNP_INV in S``
     - ``random`` (``tb-random``, ``tb-random-s8``, ``tb-random-s1``)
   * - ``result EVB_WAIT``
     - ``tb-backpressure``
   * - ``victim valid``, ``SNP_INV in M``
     - ``tb-dirty-victims``
   * - ``result NO_WAY``
     - ``tb-narrow-mask``, ``tb-narrow-random``
   * - ``snoop meets write-back buffer``, ``WB_STALE``, ``result CHAIN``,
       ``re-entry``
     - ``tb-same-set-race``
   * - ``COMP``, ``DATA_E for UPGRADE``, ``snoop meets own UPGRADE``
     - ``tb-upgrade-race``
   * - ``DATA_E for UPGRADE``, ``snoop meets own UPGRADE``
     - ``tb-backinv-upgrade``, ``tb-at-upgrade``
   * - ``COMP``, ``SNP_INV in E``
     - ``tb-at-upgrade``
   * - ``SNP_INV in I``, ``SNP_INV in S``
     - ``tb-at-evict``
   * - ``DATA_E for RD_SHARED with error``
     - ``tb-fill-error``
   * - ``memory read error``, ``memory write error``, an error flag at a core
     - ``tb-mem-error``
   * - ``result REPLAY``
     - ``tb-tag-lookup``
   * - ``AT_GO``, ``DATA_AT``
     - every ``tb-at-*`` test, and ``tb-random``
   * - ``snoop meets own ATOMIC``
     - ``tb-at-lookup``, ``tb-at-hotline``, ``tb-at-backinv``,
       ``tb-at-own-store``, ``tb-random``
   * - ``AT_GO``, ``DATA_AT``
     - Every test that runs random traffic with atomics in its mix
   * - ``result NO_WAY``, ``result CHAIN``
     - ``tb-at-backinv``, and ``tb-at-mask-keep`` for ``NO_WAY``
   * - ``DATA_AT with error``
     - ``tb-at-fill-error-late``

The other points (``result NOALLOC_MISS``, snoops of each type in each core
state) are printed for information.

Covergroups
~~~~~~~~~~~

The cover points below are covergroups of the class ``kl_cov``
(``dv/tb/kl_cov.sv``), which every top-level test samples once per cycle,
one time unit before the models. A sample therefore sees the reference
model as it stood when the block judged the event. The class reads only the
probe interfaces, the core, memory, APB and stash ports, the core models and
the scoreboard. Build with ``--coverage-user`` (``COVERAGE=1``) to get the
bins in Verilator's coverage database. Both simulators also print a
``[CG]`` line per bin reached at the end of a run.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - Covergroup
     - Bins
     - Reached by
   * - ``cg_dir``
     - Core opcode against the directory state of its line when the lookup
       result is judged: not resident, in the eviction buffer, held by
       another tracker, valid with no holder (clean or dirty), the requester
       as the only sharer, other sharers, the requester exclusive, another
       core exclusive. 37 pairs, listed below
     - ``tb-random``, ``tb-mem-error``, ``tb-backpressure`` and
       ``tb-random-s1`` for most pairs, with the exceptions listed below
   * - ``cg_race``
     - One bin per case of Same-address and same-resource outcomes in the
       specification: several cores on one line, lines of one set, answers
       out of request order, snoops of several lines at one core,
       ``WRITEBACK`` or ``EVICT`` crossing a snoop, an ``UPGRADE`` that lost
       its copy, a back-invalidation meeting an ``UPGRADE``, a line in the
       eviction buffer, a stash write or device read meeting core copies,
       maintenance meeting an in-flight tracker, set/way maintenance or
       scrub of an owned way, a hit outside a shrunk mask, a quota lowered
       below the trackers in use, an epoch end during a fill, no candidate
       way, a counter read while trackers work, and each atomic case of the
       table
     - ``tb-random`` and ``tb-backpressure`` for the core races,
       ``tb-stash-random-s2`` for the stash races, ``tb-mnt-inv-dirty`` and
       ``tb-mnt-flush-cycles`` for maintenance, ``tb-narrow-random`` and
       ``tb-mask-shrink`` for masks, ``tb-quota-classes`` for the lowered
       quota, ``tb-apb`` and ``tb-mnt-inv-all`` for the counter read,
       ``tb-epoch-leader`` for the epoch end, ``tb-at-race`` for the atomic
       cases
   * - ``cg_corner``
     - The five corner cases of the requirements
     - ``tb-backinv-upgrade`` and ``tb-narrow-random``, ``tb-random``,
       ``tb-mem-error`` and ``tb-epoch-leader`` (epoch end while a leader
       set waits for its fill), ``tb-mask-shrink``, ``tb-ded-dirty-victim``,
       ``tb-mnt-range-inflight``
   * - ``cg_error``
     - Error types 1 to 8 as a rise of their counter in the log, and where
       the error was met: fill, merge and device reads, victim, maintenance
       and device writes, hits by cores and by the device, dirty victims,
       maintenance flushes, replayed tag lookups and scrub
     - ``tb-tag-lookup``, ``tb-scrub-tag``, ``tb-scrub-ecc``,
       ``tb-ded-hit``, ``tb-ded-dirty-victim``, ``tb-mnt-ded-flush``,
       ``tb-stash-poison``, ``tb-mem-error``, ``tb-stash-mem-error``,
       ``tb-stash-merge-fail``, ``tb-stash-read-fail``, ``tb-errlog-kinds``
   * - ``cg_protocol``
     - The six kinds of protocol error, from ``SREG_ERR_INFO``
     - ``tb-errlog-kinds`` for kinds 1 to 4, ``tb-proto-slice-id`` for
       kind 5 (slice ID), ``tb-at-proto-error`` for kind 6 and
       ``tb-at-stray`` for an unexpected ``AT_DATA`` (kind 4)
   * - ``cg_atomic``
     - Each func against each size (40 bins), each func against each
       lookup outcome (hit with no holder, with cores in S, with another
       core in M, with the requester holding the line, and a miss into an
       invalid way, over a clean victim and over a dirty victim, 70 bins),
       and each func against each size and each of three outcomes (hit with
       no holder, hit with holders, miss, 120 bins). An atomic counts once
       the model has read its line, also when an uncorrectable target word
       stops it
     - ``tb-at-ops`` for func and size, ``tb-at-lookup`` for the outcomes
       at every size
   * - ``cg_at_cas``
     - ``CAS`` that matches and ``CAS`` that does not
     - ``tb-at-ops``
   * - ``cg_at_error``
     - Every atomic case of the specification's error table: undefined
       func, misaligned offset, uncorrectable target word and other word of
       a dirty line, uncorrectable word in a clean line, the same word
       found again after the line is fetched again, and fill read error.
       Also each kind of unexpected ``AT_DATA``: from a core that no
       ``AT_GO`` asked, for an idle tracker, a second one for one tracker
       and one with beat 1
     - ``tb-at-proto-error``, ``tb-at-ded-target``, ``tb-at-ded-other``,
       ``tb-at-ded-clean``, ``tb-at-ded-stuck``, ``tb-at-fill-error-late``,
       ``tb-at-stray``
   * - ``cg_mnt``
     - Each operation against each scope, as accepted starts
     - ``tb-mnt-clean-m``, ``tb-mnt-inv-dirty``, ``tb-mnt-ded-flush``,
       ``tb-mnt-all-random``, ``tb-mnt-range-inflight``
   * - ``cg_scrub``
     - A scrub step that reads a valid line without a planted error, a
       corrected line and a double-bit error
     - ``tb-scrub-tag`` (clean), ``tb-scrub-ecc``
   * - ``cg_stash``, ``cg_stash_class``
     - Writes with and without the hint, whole and partial, resident and
       not, device reads that hit and miss, and allocations into class 0 and
       into another class
     - ``tb-stash-random-s2``, ``tb-stash-noalloc``, ``tb-stash-hol``,
       ``tb-stash-one-way``, ``tb-stash-bad-burst`` (class 0)
   * - ``cg_pool``, ``cg_quota``
     - General, write-back and snoop-driven pool full in one slice. Each of
       the 16 classes at its quota, at the reset quota and at a lowered one
     - ``tb-miss-pool-full``, ``tb-evict-throughput``,
       ``tb-mnt-flush-cycles``, ``tb-mnt-all-random``,
       ``tb-quota-classes``
   * - ``cg_mbw``
     - A class held (an ask waiting while it is not allowed), a balance
       refilled to its cap, grants that charge a read line, a write line
       and both, an AR grant and a charge-only grant, ``EN`` set and
       cleared, ``RATE`` raised and lowered while ``EN`` is set, ``BURST``
       shrunk below a slice's balance, and ``EN`` cleared while an ask of
       the class is held. The balance is recomputed from the grant probes
       and the writes of ``REG_MBW``, used two cycles after they complete
     - ``tb-mbw-rate-steps`` reaches every bin

The pairs of ``cg_dir`` are the nine states for ``RD_SHARED`` and
``RD_UNIQUE``, and these for the other opcodes:

* ``UPGRADE``: not resident, busy, dirty with no holder, the requester as
  the only sharer, other sharers, another core exclusive
* ``WRITEBACK``: not resident, in the eviction buffer, busy, other sharers,
  the requester exclusive, another core exclusive
* ``EVICT``: not resident, busy, dirty with no holder, the requester as the
  only sharer, other sharers, the requester exclusive, another core
  exclusive

The requester alone in the vector is reached by ``tb-dir-states`` for
reads, dirty lines with no holder by ``tb-stash-random-s2`` for
``UPGRADE`` and ``EVICT``. The other pairs have no bin. An ``UPGRADE`` is
sent from S, so the directory never records its requester as exclusive,
and a ``WRITEBACK`` is sent from M, so its requester is never the only
sharer. An ``UPGRADE`` or ``EVICT`` meeting a line in the eviction buffer,
an ``UPGRADE`` or ``EVICT`` finding a clean line with no holder, and a
``WRITEBACK`` finding no holder need a snoop, a victim or a device read to
cross the request in a window of a few cycles. The random tests reached
some of them a few times, which a change of timing can undo, and no test
aims at them.

A parity error in the replacement state (type 9) cannot be planted through
the ports, so it has no bin here. The unit test ``repl-w8-parity`` plants
it.

The escape-point testbench holds the covergroup ``cg_escape``, sampled at
every epoch end. Its bins are ep0 taken one below a lower edge above
position 2 (so ep0 > 1), ep0 from an edge at 1 or 2, ep0 at its reset value
1 from an empty histogram, ep1 and ep2 both found, ep2 alone at its reset
value, and both at their reset values. Its runs ``repl-epoch-w16`` and
``repl-epoch-w8`` (``test-repl-epoch``) also fail when no epoch end of one
of these kinds is seen.

The replacement checker ``kl_chk_repl`` holds two covergroups for the
release draw, in every build that binds it. ``cg_release_draw`` is sampled
at each allocation that chooses among valid candidates under P0, P1 or P2
with the draw set. Its bins are the policy (P0, P1 and P2) and two
outcomes: the escape point's pick differs from the oldest candidate (the
draw moves the victim), and no candidate qualifies. ``cg_release_step`` has
one bin, the release register stepping at the allocation that ends an
epoch. The random runs of the replacement engine testbench at 16 and 8 ways
(``repl-random-w16`` and ``repl-random-w8`` in ``make coverage``) reach
every bin. At 16 ways the case with no qualifying candidate comes up about
once in a run, and at 8 ways about 30 times.

``make coverage`` counts these bins together with the bins of the data
array, escape-point and replacement engine testbenches, and fails when any
of them is never hit. The Measured results section of the README gives
the runs and the bins hit on the present tree. A run in which
``tb-at-ded-stuck`` crashed left the bin of a re-run that finds its word
again unhit, and the target failed on it, as it must.
