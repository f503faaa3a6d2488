Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and got only the requirements and the plan. They worked concrete cases
through it and reported faults they could show. A second reading of the plan
against the requirements added four cases. The table keeps each failing case,
its severity, the fix and the test or run that covers it. A run that does not
exist yet is said so, and the known-issues list in the README carries it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A miss to Y is admitted, and one to three cycles later a request for
       X (dirty, or held M by a core) in the same set passes the tracker
       compare before the miss picks X's way as victim. The younger request
       reads stale X from memory, or a core's write-back is dropped.
     - high
     - Set interlock at ingress for P1 to P5; the tracker compare moves to
       P1, in parallel with the tag read.
     - ``tb-same-set-race`` (same-set miss and same-line ``WRITEBACK``,
       ``UPGRADE`` and read 1 to 4 cycles apart), ``pipe-interlock``, the
       pipeline protocol model, and ``kl_chk_pipe``
   * - 2
     - A class may fill two ways, both owned by trackers. A third miss of
       that class in the set finds no candidate, cannot stall and has no line
       to chain behind. A way mask of all zeros has the same effect.
     - high
     - The miss waits for the next retirement of a tracker in its set and
       re-enters. A zero way mask is refused with ``PSLVERR``.
     - ``tb-narrow-mask`` (two-way mask, three same-set misses),
       ``tb-narrow-random``, ``trk-noway``, and ``tb-apb`` for the zero mask
   * - 3
     - Scrub or set/way maintenance of a way that a tracker owns has no line
       to compare, so its late write of old data can land after the
       tracker's newer data.
     - high
     - Set and way operations learn the line at P3 and wait for the owning
       tracker; otherwise they own the line from P4.
     - ``tb-mnt-sw-owned`` (set/way flush of a way a fill owns),
       ``tb-scrub-owned`` (scrub of a way a fill owns, with a corrected error
       in the old line), and the scoreboard's owned-way check of every
       set/way and scrub lookup. The first engine failed
       ``tb-mnt-sw-owned`` (the operation completed without waiting for the
       fill), and both tests pass on the fixed one. ``tb-mnt-smoke`` and ``tb-scrub-smoke`` run set/way walks with the
       rule in place, and ``kl_chk_pipe`` checks every probe
   * - 4
     - A stuck tag bit gives a correctable error on every read; each lookup
       corrects, writes back and replays forever.
     - high
     - One replay only, compared on the corrected entry with an empty cycle
       behind it; a repeat is logged as a hard error.
     - ``pipe-replay`` (a stuck bit forced in the tag model of the pipeline
       testbench is replayed once and logged as a hard error) and
       ``tag-ecc``; no top-level test forces a stuck bit
   * - 5
     - Memory answers a fill with ``SLVERR``; nothing says the core must not
       install, so it holds E that the directory does not record. A partial
       stash write whose merge read fails loses the device's bytes.
     - high
     - Error-flagged data leaves the requester in I. A failed merge read
       sends the device bytes to memory with strobes.
     - ``tb-fill-error`` (fill ``SLVERR`` then another core's
       ``RD_UNIQUE``), ``tb-mem-error`` and the message protocol model. The
       failed merge read is run by ``tb-stash-slice`` with the slice ports
       driven from the test (the device bytes reach memory under their
       strobes, and a refused write completes with ``SLVERR``), and by
       ``tb-stash-merge-fail`` through the stash port: memory holds the
       device's bytes over its line, and ``BRESP`` follows that write
   * - 6
     - A miss whose victim is held M needs one tracker buffer for both the
       victim's snoop data and the fill, or memory data and core data arrive
       together at a one-port buffer that must always sink.
     - high
     - Dirty or exclusively held victims reserve an eviction-buffer entry
       before their back-invalidation; the tracker buffer has line
       assemblers with a one-line skid.
     - ``tb-dirty-victims`` (mostly dirty victims held M, zero-latency
       memory) and ``trk-sink`` (memory and core data in the same cycle)
   * - 7
     - Two cores upgrade X from S. The first wins and writes X; the second,
       served as ``RD_UNIQUE``, gets the stale array copy.
     - high
     - Grants wait for every ``SNP_INV`` response; an exclusive holder's
       dirty data is written to the array and sent from there.
     - ``tb-upgrade-race`` and the message protocol model
   * - 8
     - A device writes line A then flag F with one ``AWID``. F completes
       while A's invalidation is still queued, so a core reads new F and old
       A.
     - high
     - A slice acknowledges a stash line only once it is performed; same-ID
       issue and ``BRESP`` wait for it.
     - ``test-stash`` and ``kl_chk_stash`` for the stash unit's side (one
       line per ID in the slices, next line only after the completion,
       ``BRESP`` after the last). ``tb-stash-flag`` at the top level: cores
       hold A in M, E or S, A and F of one ``AWID`` sit in two slices, and
       a core that reads the new F must read the new A. The model also
       fails any line issued before the previous one of its ID was
       performed, in every stash test
   * - 9
     - 52 general trackers over a 150-cycle miss lifetime carry about 0.35
       misses per cycle, not 0.5; a latency probe's hits also need general
       trackers.
     - high
     - The requirements' 64 trackers and reserved pools are kept. The
       reserves were later cut to one write-back and two snoop-driven
       trackers, fills are forwarded as they arrive and trackers retire on
       their last message. Miss throughput is measured and reported, and the
       specification states the quotas under which the latency target holds.
     - ``tb-hit-isolation`` for the latency under the stated quotas;
       ``tb-miss-throughput`` measures the misses per cycle per slice with
       all 61 general trackers in use, and the miss lifetime (a known
       failure against the requirements' 0.5, with its figures in the
       README)
   * - 10
     - 32 eviction-buffer lines carry 0.25 dirty evictions per cycle, half
       the miss rate.
     - high
     - 64 lines, matched to the trackers.
     - ``tb-evict-throughput`` measures the dirty evictions per cycle per
       slice with every victim dirty and the write channel's busy share
       (figures in the README), the rate being set by the trackers that
       the misses and their write-backs hold; ``tb-dirty-victims``
       exercises the buffer under load
   * - 11
     - Victim choice plus forwarding of the previous fill-stack update is
       about 27 gate levels in one cycle; arbitration plus a 160-way compare
       is about 28; the fabric's grant and accept cross it three times.
     - high
     - Set interlock removes the same-set loop; the fill-stack update moves
       to P5; the compare moves to P1; grant and accept are registered with
       the hit's request posted from D4.
     - ``make synth-slice``, which meets the clock on the layout estimate
       and the netlist report (see the timing guide)
   * - 12
     - With no far hits in an epoch every escape point falls to A-1 and
       every policy becomes FIFO; re-hits at the same position add nothing,
       so a working policy loses its evidence.
     - high
     - Points that are not found take their reset values; last-hit
       positions are epoch-relative.
     - ``test-repl-target`` (9 epochs from reset), the
       ``test-repl-loop-*`` targets and ``tb-loop-trace``
   * - 13
     - A partial write merged into a line with an uncorrectable word
       re-encodes bad data with fresh check bits.
     - medium
     - Such a word is written back with a fixed poison code that decodes as
       uncorrectable.
     - ``data-poison`` (merges over words with injected single and double
       errors, read back), ``data-events-poison``, ``tb-stash-slice`` (a
       core reads the poisoned line with the error flag and stays in I) and
       ``tb-stash-poison``: a write that leaves one byte of a word with a
       double-bit error keeps it poisoned, so the device read answers
       ``SLVERR`` and a core read gets the error flag and stays in I, and a
       write that covers the word makes it clean
   * - 14
     - Maintenance or scrub started during the initialization sweep reads
       unswept tags and writes garbage to memory.
     - medium
     - Ingress admits nothing from any source until the sweep is done, and
       a maintenance start during the sweep is refused.
     - ``kl_chk_ingress`` (no admission before the sweep, in every
       simulation), ``kl_chk_mnt`` (never busy before the sweep ends),
       ``test-mnt`` and ``tb-apb-reset`` (start during the sweep refused),
       ``pipe-reset-mid``, ``tb-reset-mid``, and ``tb-mnt-reset`` (starts
       refused in the first cycle after reset and after a reset in
       mid-flush)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 15
     - A miss reads a way's old directory entry at P1; the tracker that owns
       the way queues its new entry and retires before P3, so the way looks
       free and the miss back-invalidates the old holders only.
     - high
     - Ways owned at P1 stay busy through P4; tag reads take queued tracker
       writes.
     - ``pipe-busy-hold``, ``tb-cex-finish-window`` and the pipeline
       protocol model
   * - 16
     - A miss with no candidate records its wait after the last tracker of
       its set retired and waits forever; or chained requests to another
       line keep taking the only way.
     - high
     - Re-enter at once when no tracker of the set is active; after four
       failed attempts block the set to all but the waiter.
     - ``trk-noway`` (retirement in the same cycle as the wait) and
       ``tb-cex-noway-window``
   * - 17
     - 32 lookups to one tag bank in a row leave no idle cycle to drain its
       write queue, which overflows.
     - high
     - A lookup is admitted only when its bank's queues have room for every
       lookup in flight to that bank; tracker writes wait.
     - ``pipe-bank``, ``tag-bank`` and ``tag-bank-w8`` (32 lookups to one
       bank with tracker writes)
   * - 18
     - A clean retires once its data is in the eviction buffer, so
       completion is reported before memory has the data.
     - high
     - Completion waits until memory has acknowledged every eviction-buffer
       entry in use when the last operation retired.
     - ``tb-mnt-done-wait`` (write responses held back),
       ``tb-mnt-evb-victim`` (a victim's write in flight during a set/way
       flush), ``test-model-mnt``, and the done check of the scoreboard in
       every maintenance test, ``tb-mnt-smoke`` and
       ``tb-mnt-flush-slice`` (memory holds every dirty line when done is
       read), and ``kl_chk_mnt`` (done only after every slice finished)

Protocol-model findings
-----------------------

The protocol models found these cases before the directory RTL was written.
Each is described with its rule in the protocol-model guide.

.. list-table::
   :header-rows: 1
   :widths: 4 44 8 22 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 19
     - A tracker that finished at its own lookup did not release the tracker
       chained behind it.
     - high
     - Every retirement releases its chain.
     - ``tb-cex-chain-after-evict``
   * - 20
     - A fill heads two chains, and a search for one tail over both missed
       the tail of the line's own chain.
     - high
     - The tail is found per line.
     - ``tb-cex-two-chains``
   * - 21
     - A line was chosen as a victim while a request for it waited to
       re-enter.
     - high
     - The waiting request is held until the evicting tracker retires.
     - ``tb-cex-victim-while-waiting``
   * - 22
     - A read chained behind the tracker evicting its line overtook the
       same core's ``EVICT``.
     - high
     - Chain behind the youngest requester of the line first.
     - ``tb-cex-evict-then-read``
   * - 23
     - A wait recorded at P4 missed a wake-up between P1 and P4 (chain,
       eviction buffer, no candidate).
     - high
     - Waits check for wake-ups since P1.
     - ``tb-cex-chain-window``, ``tb-cex-evb-window``,
       ``tb-cex-noway-window``

Miss-path review
----------------

The miss-path change (pools of 61, 1 and 2 trackers, fills forwarded to
data out, early final directory writes, retirement a cycle after the last
message, and the write-back queue to the data array) was reviewed in the
same way, on the plan alone. Cases 24 to 26 were checked against the RTL,
which already handles them, so only the plan's wording was wrong and has
been fixed. Each has a directed test.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 24
     - A fill into an invalid way has its forward refused by data out in a
       cycle in which another tracker's line is written there. If the
       refused line only went to the array, no DATA would reach the core
       and the tracker would never retire.
     - high
     - None needed in the RTL: a refused forward always gets its own buffer
       read toward data out once the victim is out of the way. The plan now
       says so.
     - ``tb-fill-fwd-refused``, ``tb-fill-fwd-refused-s2``
   * - 25
     - A fill's final directory write goes out early, and the second R beat
       then returns an error. A request chained behind the fill would hit a
       way that was never written.
     - high
     - None needed in the RTL: the final write of a fill waits for both R
       beats, its victim and its snoops, and a failed fill writes the way
       invalid. The plan now says so.
     - ``tb-fill-beat-error``, ``-s2`` and ``-seed3``
   * - 26
     - A tracker retires once its array write is queued, and a chained read
       re-enters and hits the way at P4 ahead of the queued write.
     - high
     - None needed in the RTL: a line counts as written only when the data
       array sends it to the RAM. The plan now says so.
     - ``tb-fill-bank-busy``, ``-s2`` (which cannot hold the bank busy on
       every cycle, because hits reach a bank at most every other cycle)
   * - 27
     - The 4-cycle bound from an R beat to the first DATA beat also needs a
       free data-out entry, and under saturating hits every entry is
       reserved. It is not stated whether the data-out grant posted at beat
       0 is held when the R beats are not back to back.
     - medium
     - None needed in the RTL. A refused fill waits in its tracker buffer,
       and data out then holds off new reads until it has taken the line,
       so hits cannot starve it. The request posted with beat 0 is dropped
       when beat 1 is late and posted again with beat 1, so nothing is
       lost. The specification now states both cases and the bound under
       saturation (``T_out`` from the second R beat).
     - ``tb-miss-fwd-bound`` (unloaded), ``tb-miss-fwd-gap`` (R beats 7
       cycles apart, within 4 cycles of beat 1) and
       ``tb-miss-fwd-saturated`` (24 misses while 15 cores keep both
       slices' data out fully busy, each within ``T_out``)
   * - 28
     - For a fill with a victim whose last snoop response arrives after
       ``COMP_ACK``, the retirement rules of the plan conflicted.
     - low
     - None needed in the RTL: the final write waits for the victim and its
       snoops, and retirement needs both. The plan's fill wording covers it.
     - ``tb-miss-fwd-victim``, ``tb-dirty-victims``
   * - 29
     - The two snoop-driven trackers are shared with patrol scrub, so a
       flush can have only one line operation in flight while scrub holds
       one.
     - low
     - Scrub takes no snoop-driven tracker while a maintenance operation
       runs in its slice, and resumes once the slice has finished it.
     - ``tb-mnt-flush-scrub`` (a whole-slice flush with scrub at interval
       0, which failed before the change), ``tb-mnt-flush-cycles`` (scrub
       off)
   * - 30
     - The pipeline model does not hold the early final write, retirement
       with an array write pending, DATA before the final write or the data
       array queue, and the message model leaves out the snoop-driven pool.
     - medium
     - The pipeline model gained a data-array run with the early final
       write, the ``DATA`` answer and the array write in any order, and a
       data-array queue that drains in any cycle. With retirement allowed
       once the array write is queued, that run fails with a stale read.
       The message model still leaves out the snoop-driven pool, as the
       protocol-model guide says.
     - ``make model-kl_pipeline_data`` (1,282,305 states in 70 s)

Later findings
--------------

These cases were found after the reviews, by a proof with a looser
environment, by a reading of the fabric and by a stress test.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 31
     - A tracker line waits in the eviction buffer's write skid while its
       entry is dropped, freed and reserved by another tracker. The line
       then lands in the new owner's entry and can go to memory as that
       owner's data.
     - high
     - The buffer writes a tracker line only into an entry that is still
       reserved, not dropped and not being freed, also when the line comes
       from the skid. The trackers never send such a line, so the normal
       path is unchanged.
     - ``formal-evb-bmc`` with an environment that may write an entry
       after dropping it (fails on the earlier buffer at step 9) and
       ``formal-evb-reach``, which reaches a parked stray line whose entry
       is reserved again
   * - 32
     - A DAT up line whose beat 0 names a slice of the build and whose
       beat 1 names none sends beat 1 to the slice of beat 0, unlogged.
     - low
     - The fabric checks the slice ID of beat 1 too, and the slice of the
       line logs it as a slice ID error.
     - ``tb-proto-slice-id``
   * - 33
     - A maintenance probe carries the snoop pool's offer as its tracker,
       which is tracker 0 when both snoop-driven trackers are busy. The
       compare left that tracker out, so a range operation skipped a line
       whose chain ended at tracker 0.
     - high
     - Only the tracker taken for re-entry in the cycle before is left out
       of the compare.
     - ``test-trk-probe-offer``

Far-atomics review
------------------

The far-atomics plan was reviewed in the same way by a reviewer who had no
part in it and read the requirements and the whole plan. The same-line
races with reads, upgrades, write-backs, evicts, back-invalidation, stash
writes, flushes and scrub were found sound through the chain, no new credit
deadlock was found, and stage 1 of ``kl_atom`` was put at about 2.0 ns of
the 2.604 ns clock. Three faults were shown and the plan was fixed. The
protocol model of the atomic flow and a later reading of the specification
found three more, given in rows 37 to 39 with the rules that settle them.

The tests and proofs of rows 34 to 39 are in the build. On the present RTL,
``tb-at-ded-clean``, ``tb-stash-ded-clean``, ``tb-at-ded-target``,
``tb-at-ded-other``, ``tb-at-fill-error-late``, ``tb-at-stray``,
``tb-at-hotline`` with its three siblings, ``tb-cex-at-error-before-operand``,
``tb-cex-at-refetch-own-way``, ``tb-cex-stash-refetch-own-way``,
``tb-at-ded-stuck`` and ``tb-stash-ded-stuck`` pass. The proofs
``formal-trk-entry-safe``, ``formal-trk-entry-atomic``,
``formal-trk-entry-bound`` and ``formal-trk-entry-cover`` passed on the RTL
of the atomic tracker and were not run again with these figures.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 34
     - Line X is clean, core B holds it in S, and word 3 has a double-bit
       error. An ``ATOMIC`` to X invalidates B and marks X dirty whether or
       not it writes. When X is evicted, the dirty-victim rule writes the
       bad word to memory without poison over memory's good copy, and a
       later miss returns it with no error flag.
     - high
     - Only the write of the read-modify-write sets the dirty bit. An
       uncorrectable word in a clean line invalidates the way without a
       write-back, and the request runs again as a miss. Partial stash
       merges follow the same rule.
     - ``tb-at-ded-clean`` (double-bit error in a clean line held E by
       another core, an ``ATOMIC`` to the bad word and to another word, then
       eviction and a read, checking memory and the error flags),
       ``tb-stash-ded-clean`` (the same with a partial stash write) and
       ``tb-at-ded-target`` and ``tb-at-ded-other`` for a dirty line
   * - 35
     - The plan put 16 cores' atomics to one line at one per 12 cycles, with
       a budget of one per 16. A chain step (re-entry, P0 to P4, merge read,
       D1 to D4, two ``kl_atom`` stages, write, retirement) is at least 14
       cycles, and one lost cycle to a hit read on the bank, slot
       arbitration or the set interlock passes 16.
     - medium
     - The figure is about 15 cycles and the target at least one per 20
       cycles.
     - ``tb-at-hotline`` and ``-s2``, ``-s4`` and ``-s8`` (16 cores on one
       line with reads to the same set mixed in, atomics per cycle
       measured). All four run at one per 19.3 cycles
   * - 36
     - An atomic misses and gets ``AT_GO`` at once, its core is slow to send
       ``AT_DATA``, memory answers the fill with ``SLVERR``, and the tracker
       retires with an error-flagged ``DATA_AT``. The tracker is reused for
       another core's atomic on line Y, and the late ``AT_DATA`` is taken as
       Y's operand.
     - medium
     - An atomic's tracker never retires before its ``AT_DATA`` arrives, on
       any path. ``AT_DATA`` from a core the tracker sent no ``AT_GO`` is
       dropped and logged.
     - ``tb-at-fill-error-late`` (fill read error with ``AT_DATA`` held back
       past it, then another core's atomic), ``tb-at-stray``, and the tracker
       entry proofs ``formal-trk-entry-safe`` (no retirement before the
       ``AT_DATA``, re-run included), ``formal-trk-entry-atomic`` (the busy
       bound of an atomic), ``formal-trk-entry-bound`` and
       ``formal-trk-entry-cover``
   * - 37
     - An atomic misses, memory refuses the fill, and ``DATA_AT`` with the
       error flag reaches the core while its ``AT_GO`` is still on its way.
       A core that took ``DATA_AT`` as the end of its atomic sent a new
       ``ATOMIC`` of the line, whose ``AT_GO`` met the first at the core. A
       core that drops the late ``AT_GO`` leaves the tracker waiting for
       ``AT_DATA``.
     - high
     - The core rule settles it. An ``ATOMIC`` stays outstanding at the
       core, its request ID in use and its line's one outstanding request,
       until the core has both taken ``DATA_AT`` and sent ``AT_DATA``. A
       core answers every ``AT_GO`` with exactly one ``AT_DATA``, whatever
       else it has received. The tracker still retires only after the
       ``AT_DATA``.
     - ``tb-cex-at-error-before-operand``
   * - 38
     - An atomic or partial stash write finds an uncorrectable word in a
       clean line, and its tracker invalidates the way but keeps owning it
       when it re-enters. With a one-way class mask the re-run finds no
       candidate and waits for a retirement in its set, its own included.
     - high
     - The tracker gives up the way before it re-enters, so the re-run's
       victim choice can take it.
     - ``tb-cex-at-refetch-own-way`` and ``tb-cex-stash-refetch-own-way``
   * - 39
     - A way with a permanent double-bit fault makes an atomic or partial
       stash write re-run as a miss for as long as the victim choice takes
       that way, so its tracker may never retire.
     - high
     - A request re-runs at most once. When the re-run finds an
       uncorrectable word again, an atomic is answered with the error flag
       and a partial stash write sends its bytes to memory with their
       strobes. The way is invalidated in both cases.
     - ``tb-at-ded-stuck`` and ``tb-stash-ded-stuck``

Regulator review
----------------

The plan of the memory bandwidth regulator was reviewed in the same way by a
reviewer who had no part in it and read the requirements and the whole plan.
Enabling and disabling a class with held reads, burst clamping, reset, read
error responses, re-runs and the balance arithmetic were found sound, and
hits, snoops and the eviction buffer were found never to wait on the
regulator. Five faults were shown and the plan was fixed. Rows 40 to 44 keep
them.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 40
     - Writes were charged at ``AW`` and never held. With the stash class at
       ``RATE`` 0, a stream of device writes without the hint keeps its
       balance at the floor, and a device read that misses waits as long as
       the stream lasts. Victims charged to the line's owning class let
       class 0's fills, or a set/way clean, keep class 1's reads waiting
       although class 1 sends nothing.
     - high
     - A tracker whose flow touches memory asks once and is charged at its
       grant for all its lines. Writes are paid by the class that caused
       them, the balance never falls below -2 lines, and maintenance cleans
       are not regulated.
     - ``tb-mbw-dev-stream`` (held device writes without the hint with a
       stash-class read waiting) and ``tb-mbw-victim-class`` (class 0 fills
       evicting class 1's dirty lines with a class 1 read waiting)
   * - 41
     - One round-robin pointer over 64 trackers, masked by class: class 0's
       lone tracker 0 is granted between every allowed cycle of class 1, so
       the pointer is always at tracker 1 when class 1 is allowed, tracker 1
       is reused by class 1's next miss, and trackers 2 to 40 are never
       granted.
     - high
     - Two-level arbitration: round-robin over allowed classes with asks,
       then round-robin within the class with a pointer of its own.
     - ``tb-mbw-lone-tracker`` and ``-s4``, and ``formal-mbw-arb-order``,
       ``formal-mbw-arb-classes`` and their bounded siblings (fairness
       within and across classes)
   * - 42
     - A class with ``HARD`` clear could borrow any AR slot that no allowed
       class wanted. In the isolation run class 0's misses are sparse, so
       class 1 borrows in almost every cycle and the memory queue grows as
       in the unregulated run.
     - medium
     - No borrowing: the AR port is not the scarce resource and the slice
       cannot see the memory's headroom. ``HARD`` is not in the register.
     - ``tb-mbw-isolation`` (regulated) and ``tb-mbw-isolation-open``
       (unregulated, which must exceed the limit so that the run can fail)
   * - 43
     - Class 1 at ``RATE`` 0 holds 40 trackers, and its 40th picks class 0's
       dirty line X as victim. X's eviction ends in about 150 cycles, but the
       tracker keeps matching X while its own read waits about 26,000
       cycles, so class 0's re-read of X and a racing ``WRITEBACK`` or
       ``EVICT`` of X wait as long.
     - medium
     - The tracker stops matching its victim line once the victim has left
       its way and wakes the requests chained behind it for that line. The
       eviction-buffer compare orders the line from then on.
     - ``tb-mbw-victim-release`` (a dirty, an M-held and a clean victim,
       each re-read, written back and evicted while the held read waits)
   * - 44
     - The window bound ignored write debt and counted at AR handshakes. A
       rate of 0.375 lines per cycle needs about 56 trackers, more than a
       quota of 52 gives. The unregulated isolation run reached only about
       1.07 with a 2-line memory and quota 40. An allow bit formed from this
       cycle's charges closes a loop of about 2.9 ns.
     - medium
     - The bound is stated at the grant with charges of up to two lines,
       the rate range is tied to the quota, the isolation run uses a
       1-line-per-cycle memory with class 1 quota 56, and next balances for
       charges of 0, 1 and 2 lines are formed from flops so that the grant
       only selects.
     - ``tb-mbw-rate-s1``, ``-s2``, ``-s4``, ``-s8`` and ``tb-mbw-rate-steps``,
       the isolation runs, the window check of the testbench in every test,
       ``formal-mbw-lo`` and ``formal-mbw-hi``, ``make synth-slice``, ``make synth`` and the layout of
       ``kl_mbw``, ``kl_sregs`` and ``kl_trk``

Replacement findings
--------------------

The first case was found after release 1.1 by applying the replacement
rules access by access to a loop that follows other traffic. The release
draw changed the victims of the random and stress tests, and their new
traffic showed the other two.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 45
     - A stream of twice the slice capacity, then 16 passes of a loop over
       1.5 times the capacity: the stream's lines keep the deep fill
       positions of every set, because P0 to P2 always find a shallower
       qualifying candidate among the loop's own lines. Nothing hits, the
       points stay at their reset values, every leader set misses alike,
       and the loop misses every line, as under LRU. A loop that follows
       another loop does the same.
     - high
     - The release draw: on about one allocation in eight, taken from a
       16-bit shift register that steps on every allocation, P0 to P2
       take the oldest candidate.
     - ``test-repl-after-stream-*`` and ``test-repl-after-loop-*`` (256
       sets of 16 ways and 64 sets of 8 ways, each against 85% of LRU's
       misses), ``tb-loop-after-stream`` (the RTL equals the model), and
       ``test-repl-recover-*`` for other states that held the loop back
       (selectors saturated toward LRU still hold it for more than 16
       passes, a known issue)
   * - 46
     - A clean victim held exclusive by a core reserves an eviction-buffer
       entry and drops it when the back-invalidation returns no data. The
       entry stays busy until its free pulse, which waits behind write
       responses, and the buffer's lookup compare kept matching it, so a
       read of the line admitted after the victim's release waited for a
       write that never came.
     - low
     - The compare leaves out dropped entries.
     - ``tb-stress-s2`` (seed 102), and ``test-evb``, which looks up every
       dropped line in the cycle after its drop and expects no match
   * - 47
     - A range clean whose line sits in a way that another tracker owns
       waits for a way. A later miss takes that line as its victim, and the
       next retirement in the set woke the clean while the victim's
       back-invalidation was still in flight.
     - medium
     - A tracker waiting for a way whose line is a victim in flight is held
       as a chained one is, and re-enters when the evicting tracker
       retires.
     - ``tb-stress-s4`` (seed 103) and ``kl_fv_chain``'s ``a_chain_hold``
       in every simulation. No directed test reaches it (see Known issues)
