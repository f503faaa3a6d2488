============
Verification
============

The block is verified at two levels. The top-level testbench ``kl_tb``
places one ``kl_llc`` and drives every port from models written from the
interface specification. A transaction-level reference model predicts every
lookup result, every message to a core and every memory write, and a
scoreboard compares the block against it. Bound checkers hold the
assertions of each unit and run in every simulation. The hardest units also
have a testbench of their own under ``dv/unit``. Expected values always
come from the model or from the specification, never from the RTL.

Testbench
---------

Every model is a class in ``kl_tb_pkg`` (``dv/tb``), and every test is a
class in ``kl_test_pkg`` (``dv/tests``). The testbench reaches the block
through its ports and through the slice monitor ``kl_mon_slice``, which is
bound into every slice and shows each admission, lookup result and tracker
retirement on a probe interface.

===========================  ==================================================
Component                    What it does
===========================  ==================================================
Core model                   One per core port (``kl_core_model``). Holds a
                             MESI state and a copy of every line, a write-back
                             buffer and its requests by request ID. Sends only
                             on a credit and answers snoops as the
                             specification's snoop table says
Memory model                 One AXI4 slave per slice (``kl_mem_model``) over
                             one backing store. A line never written reads as
                             ``kl_mem_init(line)``
APB master                   ``kl_apb_agent``, one transfer at a time
Device agent                 ``kl_dev_agent``, the AXI4 master on the stash
                             port, enabled by the stash tests only
Probe monitor                One per slice (``kl_probe_mon``). Passes probe
                             events to the scoreboard
Throughput monitor           ``kl_perf_mon``. Follows every demand miss from
                             acceptance to retirement
Cover collector              ``kl_cov``. Samples the covergroups of the test
                             plan once per cycle
Environment                  ``kl_env``. Owns the models and the scoreboard,
                             resets them together, runs the watchdog and gives
                             the verdict
===========================  ==================================================

Every model drives its outputs one time unit after the rising edge of
``clk`` and samples the block two units before the next one, so a value
that the block derives combinationally from an input is seen as the block
sees it. The cycle count starts at 1 on the first rising edge after
``rst_n`` rises, and every scoreboard call carries it.

Core model
~~~~~~~~~~

A core sends ``RD_SHARED`` or ``RD_UNIQUE`` from I, ``UPGRADE`` from S,
``WRITEBACK`` from M and ``EVICT`` from E or S, with at most one request per
line outstanding. A request takes effect when it leaves the core, so a
``WRITEBACK`` moves its line to the write-back buffer and an ``EVICT`` drops
the line only then. A request whose line changed state while it waited for
a credit is adjusted as a core would do it (an ``UPGRADE`` from I becomes
``RD_UNIQUE``) or dropped. A test can make a core store on every grant
(``store_on_grant``) and write the line back after the store
(``writeback_on_store``).

After reset a core returns its initial SNP down, RSP down and DAT down
credits (4, 4 and 8 unless the test changes them, at most 15) and then one
credit per flit it takes, each after the delay its delay sequence draws.
The core model itself reports a response or beat for a request ID that is
not outstanding, ``COMP`` for a line that a snoop has already invalidated,
``DATA_S`` for ``RD_UNIQUE`` or ``UPGRADE``, a second beat without a first,
and two beats of one line that disagree on the error flag.

Memory model
~~~~~~~~~~~~

A read returns its two beats ``rd_latency`` cycles after its address is
accepted (128 by default), and a write is answered ``wr_latency`` cycles
after its last beat. After every handshake the channel's ready or valid is
withheld for the wait that the port's sequence draws. A burst that is not
one line (length 1, size 5, INCR, line-aligned) is an error. A test can hold
back the write responses of chosen lines (``hold_b_line``), and responses of
other lines pass them, which AXI allows because every write of a slice has
its own ID. Errors are injected by line (``rd_err_line``, ``wr_err_line``)
or drawn per burst as ``SLVERR`` or ``DECERR``. A failed read returns random
data, and a failed write leaves the backing store unchanged, because the
specification says the line is lost.

Stimulus
~~~~~~~~

Every random choice comes from a sequence object with named constraints:
``kl_core_seq`` for the request mix, stores, line pool, class and spacing of
each core, ``kl_delay_seq`` for credit delays, ``kl_axi_seq`` for memory
waits (0 to 4 cycles) and errors, and ``kl_dev_burst`` with ``kl_dev_cfg``
for stash bursts and the B and R ready rates. Line *i* of a pool lies in
slice *i* mod ``NUM_SLICES``, so a pool covers every slice evenly. A
sequence draws a batch of 64 items with one ``randomize()`` call, because
the call is slow in the Verilator build, and a failed ``randomize()`` fails
the test.

A test narrows the stimulus by setting the knobs that the constraints read,
or by installing a subclass that replaces a named constraint. In the
Verilator build an inline constraint on a field that has a ``dist`` can
fail, so replace the named constraint instead. Each sequence draws from its
own generator, seeded by the run. Adding an object changes the seeds of the
objects made after it, so a change to the testbench can change the stimulus
of a test on the same seed.

Watchdog and end of test
~~~~~~~~~~~~~~~~~~~~~~~~

The environment fails the test when nothing moves for 20,000 cycles while a
request, a burst or a tracker is outstanding. At the end of a test, random
traffic stops and the environment waits until every core is idle, every
burst is answered and every tracker has retired. It then calls
``final_check`` and adds up the errors. A reset in mid-test starts a new
scoreboard and clears the backing store, because the block loses every line
on reset. Errors of the replaced scoreboard still count.

Reference model
---------------

The reference model is the package ``kl_ref_pkg`` (``dv/model``), driven
through the class ``kl_scoreboard``. Per slice it holds the directory (state,
line, dirty, exclusive, owning class and core-valid vector of every way), a
replacement model ``kl_repl_model`` with the fill stack, recency, hit
positions, histograms, escape points and selector counters of every class,
the 64 trackers with what each owes, and the eviction buffer. It also holds
the latest coherent value of every line beside the copies in memory, the
array, the buffer and each core. The replacement model can run alone on a
trace.

Prediction
~~~~~~~~~~

The model applies lookups in the order in which their results appear. A new
lookup that matches the request line or victim line of a tracker active at
P1 must be ``CHAIN``. Otherwise a line in the eviction buffer gives
``EVB_WAIT``, a valid line ``HIT`` at its way, a demand read or stash write
``MISS`` and any other operation ``NOALLOC_MISS``. For a miss the model
chooses the victim among the ways in the class's mask that no tracker owned
at P1 or owns at P4, as the replacement section of the specification gives
it, and checks the way, the valid flag and the victim line. With no
candidate it expects ``NO_WAY``. After a disagreement the model follows the
design's outcome, so that one fault is reported once.

The specification leaves a few cycles open, and the model accepts either
outcome in them:

* a tracker that retires in the P1 cycle of a lookup, or the cycle before,
  may count as active or not, and every combination of the ways released in
  those two cycles is tried
* an eviction-buffer entry may still match up to 4 cycles after its write
  response
* a way-mask write within 8 cycles of victim choice may or may not apply
* a quota lowered within 4 cycles of an admission is checked at its old
  value
* ``REPLAY`` is accepted at any time, because tag errors are injected
  outside the model's view, but a replayed lookup must not replay again

A chained tracker may re-enter only after the youngest tracker it met at P1
retires, one that saw ``NO_WAY`` after any tracker of its set retires, and
one that saw ``EVB_WAIT`` after the write of its line is answered.

Checks
~~~~~~

========================  =====================================================
Call                      Checked
========================  =====================================================
``probe_admit``           The tracker is idle, the line hashes to the slice,
                          and the request is one its core sent, in order among
                          that core's requests to the slice. A general tracker
                          goes to a class only while the class holds fewer
                          than its quota
``probe_result``          Kind, hit way, victim way, victim valid flag and
                          victim line
``probe_retire``          Every snoop was sent and answered with its data, the
                          answer was sent, and the ``COMP_ACK``, write-back
                          data and memory read arrived
``core_snoop``            The snoop is one the tracker owes and goes to no
                          core that owes a ``COMP_ACK`` for the line
``core_snoop_resp``       The answer matches the copy the core holds
``core_rsp_down``         The answer goes to the requester with its request
                          ID, is the one the directory calls for, and follows
                          every snoop response and the fill
``core_data_down``        As ``core_rsp_down``, and the line is the latest
                          value. The error flag is set after a failed memory
                          read and on a hit of a line that a test made
                          uncorrectable (``corrupt_array``), and clear
                          otherwise
``core_data_up``          Write-back and snoop data are the latest value
``core_store``            Only the exclusive holder stores
``mem_read``              A read is owed and no write of the line is in
                          flight
``mem_write``             A write is owed, carries the latest value under its
                          strobes, no core holds the line dirty, and its
                          ``AWID`` is free
``final_check``           Nothing is outstanding, memory holds the latest
                          value of every line that nobody holds dirty, every
                          core copy is in its line's vector, and the array
                          copy of a line that no core holds in M is its latest
                          value
========================  =====================================================

After every grant the model checks that at most one core holds the line in
E or M and that the core-valid vector covers every copy. ``WB_STALE`` to a
core whose dirty data no snoop took is reported as lost data.

Every tracker must retire within the bound of the specification's tracker
retirement section, ``C * T_own`` cycles from its allocation (plus the
no-candidate wait after ``NO_WAY``) and ``T_own`` cycles from its last
lookup. You give the limits of the environment with
``set_env_limits(l_mem, l_core, l_cred)``, 256, 64 and 16 cycles by
default. The bound checker ``kl_chk_trk`` also fails any tracker that stays
allocated for more than 4,000 cycles.

The plusarg ``+SB_VERBOSE`` prints every event, and ``+SB_MAX_REPORTS=n``
sets how many errors are printed (50 by default). Every error is counted
either way. ``set_silent`` counts errors without printing them, for tests
that plant faults.

Stash operations
~~~~~~~~~~~~~~~~

The stash part of the model, ``kl_stash_sb``, splits every accepted burst
into line operations as the specification's Bursts section does. A device
write admitted at a slice must be the first unperformed operation of some
``AWID``. A device read may be any unadmitted read of its line, and the
model takes the oldest. Reads of one line look alike at admission, so when
the first R beat does not match, the model swaps results with another
performed read of the line whose burst was accepted earlier. The probe
shows core and request ID 0 for every device admission, and these fields
are not checked.

===============================  ==============================================
Lookup result                    What the model expects
===============================  ==============================================
Write, hit                       ``SNP_INV`` to every core in the vector, then
                                 the device's bytes over the latest value,
                                 dirty with an empty vector
Hinted write, miss               Victim choice in the class of
                                 ``REG_STASH_CLASS``. A whole line is placed at
                                 once, a partial one merged over memory
Hinted write, failed merge read  The way returns to invalid and the device's
                                 bytes go to memory with their own strobes.
                                 ``BRESP`` is ``SLVERR`` only when that write
                                 fails
Write without hint, miss         ``NOALLOC_MISS`` and one memory write with the
                                 device's strobes
Read                             ``SNP_SHARED`` to an E or M holder and the
                                 latest value on a hit, ``NOALLOC_MISS`` and a
                                 memory read on a miss
===============================  ==============================================

``BRESP`` follows every operation of its burst, in acceptance order per
``AWID``. R beats come in acceptance order over every ID, with ``SLVERR``
for a beat that holds a poisoned word (``stash.mark_ue``) or a failed memory
read, and zero data with ``SLVERR`` for a refused burst.

Maintenance and scrub
~~~~~~~~~~~~~~~~~~~~~

A maintenance or scrub walker first offers each line as a probe, a lookup
that takes no tracker and that the monitor leaves out of ``probe_adm_*``.
A probe of a valid line with no holder and no dirty data invalidates it in
its own lookup. Every other probe comes back as a tracked line operation on
a snoop-driven tracker, with ``RES_MNT`` when the tracker takes the line.
At every done the model checks that every line in scope was reached, that
no line operation is active, and that memory has answered every write the
slice owed when its last line operation finished. A tag double-bit error
drops a line without a message, so a test that places one calls
``tag_lost(slice, set, way)``.

Checkers and cover
------------------

Each unit has a bound checker in ``dv/checkers`` (``kl_chk_*``) with its
handshake, FIFO and invariant assertions. The properties of the formal
proofs (``dv/formal/kl_fv_*``) are bound into every top-level test too, so
each is both proved and simulated. ``kl_fv_own`` follows the first line
requested by each of cores 0 to 3 and asserts that no two cores hold it in
E or M, that ``DATA_S`` goes out only while no other core holds it in E or
M, that a core has at most one snoop of it outstanding, and that no snoop
reaches a core that owes the ``COMP_ACK`` of its answer.

The cover points of the test plan are covergroups of ``kl_cov``, sampled
one time unit before the models, so a sample sees the model as it stood
when the block judged the event. Every top-level test prints a ``[COVER]``
line per counter and a ``[CG]`` line per bin reached, and it fails when it
misses a point that the test plan requires of it. The test plan lists the
bins and the tests that must reach them.

Running tests
-------------

Each test is a make target that compiles its testbench at one build size
and runs it with a fixed seed, both given in ``dv/tests/rules.mk`` for the
top-level tests.

.. code-block:: sh

   make tb-smoke            # one test
   make -j8 test            # every unit and top-level test
   make tb-stash            # the stash tests
   make tb-mnt              # the maintenance, scrub and error-log tests
   make tb-vl               # every top-level test in Verilator

The log of a target is ``build/sim/<target>/run.log``. Add ``+VERBOSE`` to
print every message that crosses a port. A test prints ``TEST PASSED`` only
when no check of the scoreboard, a model, a monitor or the test has failed,
and ``TEST FAILED`` with the error count otherwise. ``make test`` fails on
any failure outside the known failures (``KNOWN_FAIL_TARGETS``), which it
reports apart. Every top-level test has a ``vl-`` target that builds it in
Verilator, which starts every flop from a random value. ``tb-rand-init``
gives the same random start in the simulator.

Top-level tests
---------------

The build and seed of every test stand in ``dv/tests/rules.mk``. Builds
are given here as slices, sets, ways and cores.

Traffic and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~

================================  =============================================
Target                            What it shows
================================  =============================================
``tb-smoke``, ``-s8``             A read misses and returns memory data in E,
                                  and hits after an ``EVICT``
``tb-smoke-default``              The smoke test at 8, 2048, 16, 16
``tb-random``, ``-s8``, ``-s1``   Random requests and stores from every core
                                  in four classes over crowded sets
``tb-random-default``             The random test at 8, 2048, 16, 16 for 4,000
                                  cycles
``tb-rand-init``                  Random traffic from a random flop state
``tb-backpressure``               Every memory channel throttled and credits
                                  delayed. Reads are answered after 60 cycles
                                  and writes after 150, so reads meet lines
                                  still in the eviction buffer
``tb-dirty-victims``              Mostly dirty victims held in M
``tb-reset-mid``                  Reset under traffic, a read in the first
                                  cycle after the first credit, then traffic
``tb-narrow-random``              Classes of one or two ways under traffic
``tb-narrow-mask``                ``NO_WAY``, a refused zero mask, occupancy
``tb-mask-shrink``                Lines outside a shrunk mask keep hitting, and
                                  new fills stay inside it
``tb-quota-classes``              Every class at its quota, and a quota lowered
                                  below the trackers a class holds
``tb-dir-states``                 The requester alone in the core-valid vector
``tb-apb``, ``tb-apb-s8``         Identification, build parameters, class
                                  tables and refusals, unmapped addresses and
                                  counters
``tb-apb-reset``                  A start and a read in the first cycle after
                                  reset
================================  =============================================

Races and protocol-model counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample of the protocol models (see the protocol model guide)
has a directed test at 1, 64, 8, 4. These tests log the probe events and
read from the log whether a trial reached its case. A test fails when no
trial reached it, and a trial that has not settled after 5,000 cycles fails
the test, because a lost wake-up shows as exactly that. The window tests
sweep the distance between two requests cycle by cycle, correct each
trial's offset by the distance that resulted, and fail when a distance of
the range was never reached.

================================  =============================================
Target                            Case that must be reached
================================  =============================================
``tb-same-set-race``              A miss whose only candidate is dirty or
                                  shared, met 1 to 4 cycles later by a
                                  ``WRITEBACK``, ``UPGRADE`` or read of it
``tb-upgrade-race``               Four cores upgrade one line 0 to 3 cycles
                                  apart. One ``COMP``, one core ends in M
``tb-backinv-upgrade``            A back-invalidation meets an ``UPGRADE`` of
                                  its line from the same core
``tb-fill-error``                 A failed fill leaves the core in I, and the
                                  next ``RD_UNIQUE`` snoops nobody
``tb-cex-chain-after-evict``      A read chains behind an ``EVICT`` of its line
``tb-cex-two-chains``             Reads of a victim and of the missed line
                                  chain on one fill
``tb-cex-victim-while-waiting``   A miss takes the line a chained read waits
                                  for, and the read re-enters after it retires
``tb-cex-evict-then-read``        An ``EVICT`` chains behind the fill that
                                  evicts its line, and a read behind the
                                  ``EVICT``
``tb-cex-chain-window``           ``CHAIN`` with the owner retiring 1 to 3
                                  cycles after the read's P1
``tb-cex-evb-window``             ``EVB_WAIT`` with the write response 1 to 3
                                  cycles after the P1
``tb-cex-noway-window``           ``NO_WAY`` with the owner retiring 1 to 3
                                  cycles after the P1
``tb-cex-finish-window``          ``NO_WAY`` or a victim hit, the fill retiring
                                  0 to 3 cycles after the later acceptance
================================  =============================================

Miss path
~~~~~~~~~

These tests run at 1, 64, 8, 4, except ``tb-miss-fwd-bound`` at two slices.

================================  =============================================
Target                            What it shows
================================  =============================================
``tb-miss-fwd-victim``            A fill reaches its core while the write of
                                  its dirty victim waits for its response
``tb-miss-retire-gap``            A request right after a tracker's
                                  ``COMP_ACK``, while its directory write may
                                  be queued, sees the new entry
``tb-miss-backinv-retire``        A back-invalidation of a line whose own
                                  tracker is retiring
``tb-miss-pool-full``             Write-backs and maintenance progress while
                                  every general tracker is in use
``tb-miss-fwd-bound``             The first ``DATA`` beat of a fill reaches the
                                  core within 4 cycles of its first R beat
================================  =============================================

Errors
~~~~~~

Data errors are placed by ``kl_ded_injector``, which flips chosen bits of
the code word in the D1 register of ``kl_data`` of slice 0, one cycle before
a write to the chosen set reaches the bank. Word *w* of a line holds bits
72\ *w* to 72\ *w* + 63 of the code word, with its check bits above them.
An injection that sees no matching write within 20,000 cycles fails the
test. Tag errors are placed by ``kl_tag_fault`` (``dv/tb``), which flips or
sticks one bit of a tag entry of slice 0 in the macro model while nothing
accesses the set. It serves builds of up to 256 sets, and a flip that finds
no macro fails the test.

================================  =============================================
Target                            What it shows
================================  =============================================
``tb-mem-error``                  5% ``SLVERR`` and ``DECERR`` under random
                                  traffic at 4, 64, 8, 16, and each slice's
                                  error record with the code its memory gave
``tb-ded-dirty-victim``           A dirty victim with a double-bit error is
                                  written once with the flipped bits, logged as
                                  ``ERR_DATA_UE``, and refilled without the flag
``tb-ded-hit``                    A double-bit error returns ``DATA_E`` with the
                                  flag and leaves the core in I, and a
                                  single-bit error is corrected (``ERR_DATA_CE``)
``tb-errlog-resp``                ``ERR_MEM_RD`` and ``ERR_MEM_WR`` with the
                                  response code, set and line
``tb-errlog-kinds``               Unexpected core messages of every kind but a
                                  bad slice ID, and a failed maintenance write
``tb-proto-slice-id``             An RSP up flit naming a slice outside the
                                  build is logged as a bad slice ID
``tb-tag-lookup``                 A flipped tag bit gives one ``REPLAY`` and a
                                  hit, a stuck bit also ``ERR_TAG_HARD``, and a
                                  double-bit error a miss and ``ERR_TAG_UE``
================================  =============================================

Stash port
~~~~~~~~~~

The stash tests enable the device agent and check every burst against the
stash part of the model. ``make tb-stash-flows`` runs the directed stash
tests and the random ones at one and two slices, shortest first.

================================  =============================================
Target                            What it shows
================================  =============================================
``tb-stash-slice``, ``-s2``       One burst per slice flow, hinted and plain,
                                  whole and partial, on resident, held and
                                  absent lines
``tb-stash-flag``                 A core polling a flag written after its data
                                  sees the data
``tb-stash-partial``              A partial write merges over a holder's line
``tb-stash-poison``               A write that leaves a poisoned byte answers
                                  ``SLVERR`` on that beat, and one covering the
                                  whole word clears it
``tb-stash-merge-fail``           Failed merge reads, with and without a failed
                                  memory write
``tb-stash-bad-burst``            FIXED, odd-size and three-beat WRAP bursts are
                                  refused with ``SLVERR``
``tb-stash-noalloc``              Writes without the hint
``tb-stash-one-way``              Hinted writes into a one-way class with a
                                  quota of one
``tb-stash-race``                 A partial write and a core ``RD_UNIQUE`` of
                                  one line. Both orders must occur
``tb-stash-random-s*``            200 random bursts over four IDs beside core
                                  traffic, two IDs writing one line at once
``tb-stash-backpressure``         B and R ready in a quarter of cycles
``tb-stash-mem-error``            4% memory errors, lines only the device writes
``tb-stash-reset``                A write offered inside reset is taken in the
                                  first ready cycle
``tb-stash-hol``, ``-s4``         With slice 0 held by a full quota, 24 bursts
                                  for other slices are all answered
================================  =============================================

Maintenance, scrub and error log
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests drive the maintenance registers through ``kl_mnt_seq``, which
predicts from the fields and its own busy state whether a start must answer
``PSLVERR``, takes the first cycle with ``irq`` high as done, and checks the
status and interrupt bits after it.

================================  =============================================
Target                            What it shows
================================  =============================================
``tb-mnt-smoke``, ``-s4``         Refused starts change nothing, and every
                                  operation and scope leaves memory and cores
                                  as the specification says
``tb-mnt-regs``                   Register read-back and every refusal
``tb-mnt-sw-owned``               A set/way operation on an owned way waits for
                                  the miss to retire
``tb-mnt-range-inflight``         A range operation waits for a miss in flight
                                  to its line
``tb-mnt-clean-m``                A clean snoops only the M holder and writes
                                  each dirty line once
``tb-mnt-inv-dirty``              An invalidate writes nothing to memory
``tb-mnt-done-wait``              Done waits for every held write response
``tb-mnt-evb-victim``             Done waits for a victim's write in the buffer
``tb-mnt-late-victim``, ``-s2``   Done does not wait for victims evicted after
                                  the last line operation retired
``tb-mnt-done-bound``             ``irq`` rises at most 5 cycles after the
                                  response that finishes the slice, the
                                  specification's 4 cycles plus the status flop
``tb-mnt-all-random``             Flushes under random traffic admit core
                                  requests
``tb-mnt-traffic``                A flush under dirty-victim traffic completes
                                  within 40,000 cycles
``tb-mnt-reset``                  Starts during the sweep are refused, the
                                  first start after it completes
``tb-mnt-ded-flush``              A flushed double-bit error reaches memory
                                  unchanged
``tb-scrub-smoke``, ``-ecc``      Scrub corrects single-bit and logs double-bit
                                  errors, at least 90% of its steps
                                  max(interval + 1, 6) cycles apart, none closer
``tb-scrub-tag``                  Scrub of tag errors
``tb-scrub-owned``                Scrub meeting a way that a fill owns
``tb-mnt-flush-slice``            Flush of one full slice of 256 sets and 16
                                  ways under the scoreboard
``tb-mnt-flush-cycles``           The same flush alone, and a range of 16 times
                                  the slice, with the cycles printed
================================  =============================================

Measurements
~~~~~~~~~~~~

Read-hit latency counts from the acceptance cycle (the cycle before
``probe_adm_valid``) to the cycle in which the first DAT down beat of that
tracker is valid at the core port, for hits of ``RD_SHARED`` and
``RD_UNIQUE``. Data-out busy is the number of DAT down beats that carry a
slice's ID over all core ports, divided by the cycles of the window.

The throughput tests count, per slice over a 4,000-cycle window, demand
misses, AW handshakes and W handshakes, each divided by the window's
cycles. A miss accepted in the window is followed to its retirement by
slice and tracker ID through seven points: the ``MISS`` result, the AR
handshake, the last R beat, the first and second DAT down beats, the
``COMP_ACK`` and the retirement. A miss whose points come out of this order
fails the run.

================================  ==================  =========================
Target                            Build               What it shows
================================  ==================  =========================
``tb-hit-latency``, ``-s8``       2, 64, 8, 4;        Unloaded read hits in
                                  8, 256, 16, 16      every slice
``tb-hit-bandwidth``              8, 256, 16, 16      Data-out busy under read
                                                      hits from every core
``tb-hit-isolation``              8, 256, 16, 16      Core 0's hit latency while
                                                      15 cores stream misses in
                                                      their own classes
``tb-miss-throughput``            8, 256, 16, 16      Every core streams misses,
                                                      up to 32 outstanding, at a
                                                      128-cycle round trip
``tb-evict-throughput``           8, 64, 16, 16       Every victim dirty and
                                                      written exactly once
``tb-stash-stream``               8, 256, 16, 16      Whole-line hinted bursts
                                                      of four lines over 16 IDs
``tb-stash-throughput``           8, 256, 16, 16      Bursts of 2, 4 and 8 lines
================================  ==================  =========================

Replacement target
~~~~~~~~~~~~~~~~~~

``make test-repl-target`` expands ``dv/tests/cases/nested_loop.recipe``
and runs the trace through two replacement models of one slice, one with
pseudo-LIFO and set dueling, the other with LRU in every set. The slice has
256 sets of 16 ways (4,096 lines), an epoch of 2\ :sup:`12` allocations and
one class with every way. Each pass streams 6,144 far lines (1.5 times the
slice) in order, touches every far line again 384 lines later, and touches
one of 64 hot lines every 16 lines. The hot lines come from a 64-bit
xorshift with a fixed seed, so every simulator expands the same 152,352
accesses over 12 passes. The test fails when pseudo-LIFO misses exceed 85%
of LRU's, when fewer than eight epochs complete, or when LRU keeps a far
line from one pass to the next.

``tb-loop-trace`` runs the same trace through ``kl_llc`` at 1, 256, 16, 4,
one access at a time. Core 0 reads each line in class 0 and then evicts it,
so every access reaches the cache and no eviction changes replacement
state. The test fails unless ``SREG_MISSES``, the scoreboard's demand misses
and the model's misses are equal, every access hits or misses as in the
model, and the escape points and the winner of class 0 match. You can give
another recipe with ``+RECIPE=path``.

Unit testbenches
----------------

========================================  =====================================
Target                                    What it checks
========================================  =====================================
``test-model``, ``test-model-mnt``        The reference model against
                                          hand-worked cases of the
                                          specification, and flows with
                                          planted faults, each of which must be
                                          reported
``test-pipe``                             Ingress, lookup pipeline and QoS
``test-tag``, ``test-tag-watchdog``       The tag array, the second stopping
                                          after 1,000 cycles with neither a
                                          read nor an accepted tracker write
``test-data``, ``test-data-events``       The data array, the second failing
                                          any error event without a read
                                          response in the same cycle
``test-repl``                             The replacement engine at 8 and 16
                                          ways
``test-trk``, ``test-trk-error-log``      Trackers and snoop engine, and each
                                          logged stray ``SNP_RESP`` against the
                                          error-log format
``test-trk-stash``, ``test-trk-sw-wait``  Directed device and set/way flows
``test-evb``, ``test-fab``                Eviction buffer with the memory
                                          master, and fabric with the hash
``test-fab-dout``                         Data out
``test-regs``, ``test-sregs``             Register blocks
``test-mnt``                              Maintenance engine with slice
                                          stand-ins
``test-stash``                            The stash unit against stand-ins for
                                          the slices' stash queues, in ten runs
                                          from splitting and order to reset and
                                          a held slice
``test-lib-*``                            The library cells
========================================  =====================================

Results
-------

Every row names the make target that measured it.

=========================  ============================  =========  =========
Make target                Quantity                      Limit      Measured
=========================  ============================  =========  =========
``tb-hit-latency-s8``      Unloaded read hit,            12 cycles  10 cycles
                           acceptance to first beat
``tb-hit-bandwidth``       Slice data-out busy, read     90%        96.5%
                           hits from 16 cores                       lowest
``tb-hit-isolation``       99th-percentile hit latency   20 cycles  11 cycles
                           of core 0, 15 cores
                           streaming misses
``tb-miss-throughput``     Misses per cycle per slice,   0.5        0.41
                           128-cycle round trip
``tb-miss-throughput``     Miss lifetime                 none       148 cycles
``tb-evict-throughput``    Dirty evictions per cycle     none       0.249
                           per slice, every victim                  lowest
                           dirty
``tb-evict-throughput``    Memory write channel busy     none       49.8%
                                                                    lowest
``tb-stash-stream``        Stash W beats per cycle,      1          1.000
                           16 IDs
``tb-stash-throughput``    Stash lines per cycle,        0.5        0.500
                           bursts of 2, 4 and 8 lines
``test-repl-target``       Pseudo-LIFO misses against    85%        63.7%
                           LRU, nested-loop trace
``tb-loop-trace``          RTL misses against the        equal      47,045
                           model, same trace                        both
``tb-mnt-flush-cycles``    Flush of one full slice,      none       25,875
                           2,048 lines dirty                        cycles
=========================  ============================  =========  =========

The miss rate is set by the general trackers, all 61 of which stay in use.
The memory part of a miss lifetime alone is 129 cycles, so even 64
trackers would carry less than 0.5 misses per cycle at a 128-cycle round
trip. The flush figure was measured with four snoop-driven trackers, and
the specification now gives two.

Known failures
~~~~~~~~~~~~~~

``make test`` runs these targets and reports them apart:

* ``tb-miss-throughput``, below 0.5 misses per cycle per slice as given
  above
* ``tb-proto-slice-id``, because an RSP up flit that names slice
  ``NUM_SLICES`` is logged as an unexpected ``COMP_ACK`` (kind 2) instead
  of a bad slice ID (kind 5)

Line and branch coverage
------------------------

``make coverage`` builds each testbench in Verilator with coverage on, runs
its tests, merges the data of every passing run and reports lines, branches
and every covergroup bin per unit and in total in
``build/coverage/report.txt``. ``lines.info`` in ``build/coverage/merge``
can be given to ``genhtml`` for annotated sources. CI runs it.

.. code-block:: sh

   make -j2 coverage                       # build, run, merge and report
   make coverage COV_TOP="top-1x64x8x4"    # one top-level build
   make coverage-report                    # report the last runs again

The top-level tests run on two builds, the smallest (1, 64, 8, 4) and the
largest slice, way and core counts that the tests use (8, 64, 16, 16).
Tests of other sizes that were seen to pass at one of these sizes are moved
onto it (``COV_TOP_MOVED`` in ``dv/coverage/rules.mk``), and known failures
are left out. Unit testbenches whose units the top level covers in full are
left out too. A line counts as covered when any run reaches it in any
instance of its module. Continuous assignments are not counted, so a file
of assignments alone has no figures.

The target fails when lines or branches are below 90% in total, when a
build or run fails, when an RTL file with an ``always`` block has no data,
when a covergroup bin or cover property is never hit, or when a summary
cannot be read. Exclusions stand in ``dv/coverage/exclusions.vlt``, where
every ``coverage_off`` must follow a comment with its reason, and in
``dv/coverage/exclusions.txt`` for include files, one a line with its
reason. The testbench, checkers and model (every ``.sv`` and ``.svh``) and
the simulation models of the SRAM macros are not RTL, and the constant
functions of the RAM wrappers and the tag bank run only while the design
elaborates.

=====================  ==========  ==========  ================================
Measured               Lines       Branches    Target
=====================  ==========  ==========  ================================
Total                  94.6%       85.1%       ``make coverage``
Trackers               86.9%       75.8%       ``make coverage``
Stash                  100.0%      73.3%       ``make coverage``
Data array             94.8%       80.2%       ``make coverage``
=====================  ==========  ==========  ================================

These are the last figures known, measured on one top-level build before
the covergroups. Lines meet the 90% of the requirements, and branches do
not.

Formal proofs
-------------

The proofs run in SymbiYosys on single units at small sizes. Each reads the
RTL with ``read_slang``, turns the asynchronous resets into synchronous
ones with ``async2sync`` and starts in reset. After that every input is
free except for the assumptions of the proof's environment module. The
properties sit in checker modules that are bound into the unit for the
proof and into every top-level test. The formal front end takes a clocked
``assert property`` of one expression only, so a property that depends on
history keeps that history in registers of its checker.

.. code-block:: sh

   make formal              # every proof, two at a time
   make formal-fifo-d5      # one proof

Every proof has its own wall-clock limit in ``dv/formal/rules.mk``. The
log of a proof is ``build/formal/<name>.log``. The target prints one line
per proof and ``N proved, N failed``, and it fails unless every proof ends
in ``PASS``. A failed assertion, an error, a time-out and an undecided proof
all fail, and a cover task passes only when every cover statement is
reached. PDR proofs are unbounded, and BMC proofs state their depth from
reset.

===========================  ===================  =============================
Target                       Unit, method         Properties
===========================  ===================  =============================
``formal-fifo-d1`` to        ``kl_lib_fifo``,     Count, full, empty and head
``-d8``                      PDR                  agree with a reference queue,
                                                  so nothing is lost,
                                                  duplicated or reordered
``formal-arb-n2``, ``-n5``,  ``kl_lib_rr_arb``,   A held request is granted
``-n16``                     PDR                  before N - 1 grants go to
                                                  others. The proof fails with
                                                  N - 2, so the bound is exact
``formal-fab-req-s1``,       ``kl_fab_req``,      Credits and flits never
``-s2``                      PDR                  exceed ``CREDITS_REQ``, no
                                                  credit before the sweep ends,
                                                  a freed credit back within 2
                                                  cycles, every flit delivered
                                                  once and in order
``formal-fab-ursp-b1``,      ``kl_fab_ursp``,     As for REQ up, every flit at
``-b2``                      BMC 15               its slice, a waiting flit
                                                  within 8 cycles
``formal-fab-udat-b1``,      ``kl_fab_udat``,     As for RSP up, with a whole
``-b2``                      BMC 15               line within 16 cycles
``formal-apb``               ``kl_regs`` with     Ready and error low in reset,
                             ``kl_sregs``, PDR    error only with ready, no
                                                  wait state for a global
                                                  register, at most 16 for a
                                                  slice window
``formal-stash-bmc``,        ``kl_stash``,        A write line leaves only after
``-reach``                   BMC 16 and cover     the previous line of its ID is
                                                  performed, and a handle is
                                                  reused only after its line.
                                                  The cover reaches a second
                                                  line of one ID in cycle 14
``formal-dir-pipe``,         lookup pipeline,     E or M only to a sole holder,
``formal-dir-reach``         PDR and cover 4      S only beside S holders, the
                                                  other holders snooped, no
                                                  exclusive entry with two
                                                  holders
``formal-dir-fin``           ``kl_trk_fin``, PDR  The finish write leaves no
                                                  other holder after a fill or
                                                  an invalidating snoop and
                                                  records every good grant
``formal-trk-pool``          ``kl_trk_chain``,    An admitted request takes the
                             PDR                  offered idle tracker of its
                                                  pool
``formal-trk-port-s0``,      ``kl_trk_port``,     One tracker granted at a
``-s1``                      PDR                  time, only one that has
                                                  requested since its last grant
``formal-evb-bmc``,          ``kl_evb``,          An entry is offered only when
``-reach``                   BMC 13 and cover     free, sent once after its
                                                  commit and line, and freed
                                                  after its response. The cover
                                                  reaches a second write-back
                                                  from one entry
===========================  ===================  =============================

All 25 proofs pass in ``make formal``.

Assumptions
~~~~~~~~~~~

===================  ==========================================================
Proof                Assumptions
===================  ==========================================================
FIFO                 No push while full, no pop while empty
Arbiter              None
Tracker port         None
REQ up               A core sends only on a credit, and the sweep ends once
RSP up, DAT up       As for REQ up, every flit names a slice of the build, and
                     on DAT up beat 1 follows beat 0 of a line with the same
                     slice and tracker
APB                  The master keeps to APB, and the sweep ends once.
                     Maintenance status, counter events and error reports are
                     free
Stash                IDs 0 and 1, write bursts of one or two whole lines on
                     each ID's own run of lines, no reads, and a completion
                     only for a line in the slice. The slice grants a credit
                     per free queue entry after its sweep and drains at any
                     pace
Directory result     Entries read at P3 keep the directory rule
Finish write         The entry keeps the directory rule, and the snoop masks
                     are those of the lookup result
Tracker pools        An entry becomes active on allocation and idle on
                     retirement, and a request is admitted only into a pool
                     with an offer
Eviction buffer      A reserved entry is written and committed once, dropped
                     only when never written, and answered once after memory
                     took it
===================  ==========================================================

What is not proved
~~~~~~~~~~~~~~~~~~

* Ownership and data at the core ports, and the dirty-data invariant. The
  formal front end alone takes over five minutes to flatten ``kl_llc`` at
  the smallest build, so the scoreboard, ``kl_fv_own`` and the protocol
  models check these.
* Tracker retirement within its bound, and that every tracker retires once
  with chained requests after their predecessor. ``kl_chk_trk`` and
  ``kl_fv_trk`` check these in every top-level test.
* The stash order beyond 16 cycles, the fabric up channels beyond 15 and
  the eviction buffer beyond 13. Unbounded proofs and one more cycle did
  not finish within the limit. The DAT up delivery bound cannot be reached
  in 15 cycles and is checked in simulation only.
* Bits the proofs do not compare. The FIFO proofs use 2-bit entries, and
  the fabric proofs compare the low four bits of each flit.
* The fabric proofs of RSP up and DAT up turn the ``x`` bits that the front
  end leaves in ``kl_lib_ffs`` into free inputs. This allows more behaviour
  than the RTL has, so a pass still holds for the RTL.
* The down channels of the fabric, ingress arbitration and the APB path
  through the slice's reset synchronizer.

Mutation testing
----------------

A mutant is one RTL line changed by one operator. It shows whether a test
catches a fault on that line. Mutants stand only in
``dv/mutants/mutants.tsv`` and are applied to a copy of the tree, never to
the project's RTL.

``dv/mutants/draw.sh`` lists every logic line of ``rtl``, shuffles the list
with ``shuf`` from a stream keyed by a fixed seed (``MUTANT_SEED``) and
picks the lines. The commit and seed of every draw stand in the table
header, so a draw can be repeated. Comments, declarations without an
assignment, parameters, port lists, connections, includes, generate
conditions, loop headers, the reset test and lint sinks are not candidates,
and bit selects and replication counts are never changed.

A line is control when it is an ``if`` condition, sits in a reset branch,
assigns a single-bit signal, compares or combines conditions, or assigns a
valid, ready, enable, state, counter or pointer. Every other line is
datapath. The first draw took 15 of each, one line from every unit group
first and then at most four lines per group. A later draw can be limited to
a unit group (``MUTANT_UNIT``) or a pattern of file paths, which is how
units without a row get one. Each line gets the first operator of this list
that applies to its expression.

=====  =======================================  ===============================
Order  Operator                                 Change
=====  =======================================  ===============================
1, 2   ``eq-to-ne``, ``ne-to-eq``               ``==`` and ``!=`` swap
3, 4   ``and-to-or``, ``or-to-and``             ``&&`` and ``||`` swap
5      ``relational``                           ``<`` and ``<=`` swap, as do
                                                ``>`` and ``>=``
6      ``step-1-to-2``                          ``+ 1`` becomes ``+ 2``, ``- 1``
                                                becomes ``- 2``
7      ``drop-not``                             The first ``~`` or ``!`` goes
8      ``bitand-to-bitor``                      Binary ``&`` becomes ``|``
9      ``bitor-to-bitand``                      Binary ``|`` becomes ``&``
10     ``xor-to-or``                            Binary ``^`` becomes ``|``
11     ``flip-bit``                             The first ``1'b0`` or ``1'b1``
                                                is inverted
12     ``add-sub-swap``                         Binary ``+`` and ``-`` swap
13     ``negate-if``                            ``if (c)`` becomes
                                                ``if (!(c))``
14     ``swap-arms``                            ``c ? a : b`` becomes
                                                ``c ? b : a``
15     ``invert-rhs``                           ``x <= e;`` becomes
                                                ``x <= ~(e);``
=====  =======================================  ===============================

The table is committed before any of its rows runs, and later draws only
add rows. A row is removed only when its mutant does not build or its line
is gone from the RTL, and the header records why.
``python3 dv/mutants/mutants.py lines --table dv/mutants/mutants.tsv --tree .``
lists rows whose line has moved, and ``--write`` moves them to the new
line of their text.

Running mutants
~~~~~~~~~~~~~~~

.. code-block:: sh

   make mutants             # every row, three at a time
   make mutant-M07          # one row
   make mutant-proofs       # the equivalence proofs alone

The runner copies the tree into ``build/mutants/<id>/``, checks the old
text, changes the line and runs the row's target there under a 600 s
wall-clock limit. ``MUTANT_JOBS`` sets how many rows run at once. Before the
rows, every target of the table runs on an unchanged copy, unless it passed
in the last ``make test`` of the same build folder with no source changed
since. Rows whose target fails unchanged are reported and not run.

===============  ==============================================================
Verdict          Meaning
===============  ==============================================================
killed           The target failed: a check, an assertion, a missing
                 ``TEST PASSED`` or a testbench cycle watchdog
survived         The target passed with the mutant in place
build error      The mutant did not compile. No kill, and the row is retried
                 once
timeout          The run passed the wall-clock limit. No kill
line gone        The old text is no longer in the file, and the row must go
===============  ==============================================================

``make mutants`` fails when a row survives without ``equivalent`` or
``waived`` in its outcome, when a row does not build or times out, or when
a proof fails. A survivor gets a new test that kills it, a proof of
equivalence in ``dv/mutants/proofs``, or a written waiver. At most two rows
may be waived.

Mutation results
~~~~~~~~~~~~~~~~

The table holds 55 rows, M01 to M62, and every unit group has at least one.

============================  =====  ==========================================
Outcome                       Rows   Mutants
============================  =====  ==========================================
Killed by the row's test      44     M01, M03 to M05, M07 to M27, M31 to M33,
                                     M36, M39, M40, M44, M47, M49, M51 to M56,
                                     M58, M60 to M62
Killed by a new test          4      M30 (``test-data-events``), M41
                                     (``tb-mnt-late-victim``), M42
                                     (``tb-scrub-smoke``), M50 (``test-tag``
                                     with its cycle watchdog)
Equivalent                    6      M38, M43, M46, M48, M57, M59
Waived                        1      M29
============================  =====  ==========================================

Each equivalent row has a PDR proof in ``dv/mutants/proofs`` that fails when
its assertion is weakened. In every one the changed value is a reset value
that is never read.

=====  ======================  ================================================
Row    Proof                   Why the reset value is never read
=====  ======================  ================================================
M38    ``stash_r_stage``       The R stage is loaded by a RAM read before it
                               is valid
M43    ``mnt_accept``          The walker reads its accept flag only in the
                               drain phase, never in the first cycle after
                               reset
M46    ``stash_merge_stage``   The merge stage is loaded by a store read before
                               it is valid
M48    ``stash_slot_tail``     A write slot that becomes valid has its tail
                               flag written to 1
M57    ``mnt_scope``           The slices read the scope only with the request
                               valid that the same start raises
M59    ``fab_ddat_hold``       The hold flag is set only when the granted slice
                               sends beat 1, so it never refuses a beat 0
=====  ======================  ================================================

``epoch_range`` proves that ``cfg_epoch_log2`` of ``kl_regs`` stays within
10 to 16 under any legal APB sequence, which is why the clamp that M13
changes is never reached in the block. ``repl-w16-epoch-high`` of
``test-repl`` still kills M13. M29 is waived. It changes the reset value of
``snp_err_way``, which is written to 0 on every clock after reset and read
only with ``snp_err_valid``, which resets low, so no port can see it.

Gate-level simulation
---------------------

``make gate`` synthesizes the smallest build (1, 64, 8, 4) and runs the
top-level testbench on the netlist with the ASAP7 RVT cell models, timing
off and no random initialization, so every flop starts at X.
``kl_ingress``, ``kl_pipe`` and ``kl_trk`` are kept whole in the netlist so
that the slice monitor can read their ports. The checker ``kl_chk_xprop``
(``dv/gate``) is bound to the netlist's ``kl_llc`` and asserts from 4
cycles after reset that none of 19 control outputs is unknown. Unit
checkers, formal binds and tag and data fault injection are left out,
because the netlist keeps no internal names apart from the ports of those
three units. ``make gate`` runs outside CI.

===================  ==========================================================
Target               Result
===================  ==========================================================
``gate-netlist``     440,894 cells
``gate-smoke``       Passes, 233 cycles
``gate-random``      Passes, 20,337 cycles and 5,350 requests. The scoreboard
                     checked 7,324 lookup results, 4,558 grants, 4,187 snoops
                     and 152 memory writes with 0 errors
``gate-xprop-fail``  The smoke test with ``irq`` forced to X, passing only when
                     the check fires. It does
``gate``             All of the above in 227 s, 130 s of it in synthesis
===================  ==========================================================

Equivalence
-----------

``make equiv`` proves each routed unit netlist of ``make pnr`` equal to its
RTL at the layout size (one slice of 256 sets). ``EQUIV_SOURCE=synth``
proves the unit netlists of the proof's own synthesis instead, and
``make equiv-UNIT EQUIV_NETLIST=FILE`` proves one file. The target counts
the units that are not proved and fails on any.

========================================  ========  ===========================
Run                                       Proved    Notes
========================================  ========  ===========================
``make equiv EQUIV_SOURCE=synth``         16 of 16  ``kl_trk`` longest, 475 s
``make equiv``                            14 of 16  ``kl_dout`` was laid out
                                                    before the last change to
                                                    data out, and ``kl_trk``
                                                    had no routed netlist
========================================  ========  ===========================

Eight routed units were proved with the reference's ``x`` values as
don't-care, because a ``case`` without a default and ``kl_lib_fifo``
reading past its 3-entry array leave ``x`` in the RTL. A ``kl_qos`` netlist
with one AND2 cell swapped for an OR2 fails the proof, as it must.
