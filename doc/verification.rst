============
Verification
============

Testbench and tests
-------------------

The top-level testbench ``kl_tb`` places one ``kl_llc`` with its four build
parameters and surrounds it with models written from the interface
specification. Every model is a plain class in ``kl_tb_pkg``
(``dv/tb``), and every test is a class in ``kl_test_pkg`` (``dv/tests``).
The testbench reaches the block only through its ports and through a
monitor (``kl_mon_slice``) bound into every slice, whose admission, result
and retirement signals it samples as observation points.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - What it does
   * - Core model (``kl_core_model``)
     - One per core port. Keeps a MESI state and a copy of every line it
       holds, a write-back buffer and its outstanding requests by request
       ID. Sends only while it holds a credit and answers every snoop as the
       snoop table of the specification says
   * - Memory model (``kl_mem_model``)
     - One AXI4 slave per slice, all sharing one backing store keyed by line
       address. Lines never written read as ``kl_mem_init``
   * - APB master (``kl_apb_agent``)
     - Reads and writes one register at a time and reports ``PSLVERR``
   * - Stimulus sequences (``kl_core_seq``, ``kl_delay_seq``,
       ``kl_axi_seq``)
     - Draw the random choices of the core and memory models with
       ``randomize()`` under named constraints, a batch at a time (see
       Stimulus)
   * - Probe monitor (``kl_probe_mon``)
     - One per slice. Passes admissions, results and retirements to the
       scoreboard and times each result against its admission
   * - Device agent (``kl_dev_agent``)
     - AXI4 master on the stash port. Sends queued bursts (``kl_dev_burst``)
       with their W beats after the AW transfer, takes B and R with ready
       delays from ``kl_dev_cfg``, and is enabled only by the stash tests
   * - Throughput monitor (``kl_perf_mon``)
     - Passive. Follows every demand miss from acceptance to retirement
       through the probes and the ports, and counts misses, write bursts,
       write beats and trackers in use per slice
   * - Environment (``kl_env``)
     - Owns the models, the scoreboard and the cycle count, resets
       everything together, runs the watchdog and gives the verdict

Every model drives its outputs one time unit after the rising edge of
``clk`` and samples the block two units before the next rising edge, so a
value that the block derives combinationally from an input is seen as the
block sees it. The cycle count starts at 1 on the first rising edge after
``rst_n`` rises, and it is the cycle that the testbench passes to every
scoreboard call.

Running tests
~~~~~~~~~~~~~

Each test is a make target that compiles the testbench for one build size
and runs it in the simulator. You pick the test with ``+TEST=name``, and the
simulator's seed drives every random choice.

.. code-block:: sh

   make tb-smoke            # one test
   make -j8 test            # every test of the project
   make tb-vl               # every top-level test in Verilator

The log of a target is ``build/sim/<target>/run.log``. Add ``+VERBOSE`` to
the plusargs to print every message that crosses a port. A test prints
``TEST PASSED`` only when the scoreboard reports no error after its final
check and no model, monitor or test check has failed. Otherwise it prints
``TEST FAILED`` with the number of errors.

``make -j4 test`` (63 targets, unit and top-level) took 10 minutes 28
seconds of wall time and 20 minutes 21 seconds of CPU time on a shared
8-core machine whose load average stayed above 30 from other work. The four
default-build and throughput targets add about 100 seconds of CPU time to
it.

Every top-level test also runs in Verilator, which the coverage flow needs.
Each ``vl-`` target builds its own binary, and a build of 8 slices takes
longer than 20 minutes on two cores. The 8-slice tests were therefore run in
Verilator at 4 slices, 64 sets, 8 ways and 16 cores, where they pass like
the others. ``tb-rand-init`` has no Verilator target, because its random
start state is an option of the simulator. Verilator builds start every
flop from a random value in any case.

Since the stimulus moved into sequences, ``vl-tb-smoke``,
``vl-tb-random-s1`` and ``vl-tb-backpressure`` have been run again, and they
pass. The other ``vl-`` targets, the default-build and throughput targets
among them, were not run in Verilator after that change. The random run of
``vl-tb-random-s1`` took 99 seconds of simulation on a loaded machine, most
of it in ``randomize()``, against a few seconds in the simulator.

Core model
~~~~~~~~~~

A core sends ``RD_SHARED`` or ``RD_UNIQUE`` from I, ``UPGRADE`` from S,
``WRITEBACK`` from M and ``EVICT`` from E or S, and it keeps at most one
request per line outstanding. Its schedule is either directed, through
``issue()``, or random. The random schedule takes the next item of the
core's sequence (see Stimulus), waits the item's gap, and acts on the item's
line by the line's state: a store when the item asks for one and the line is
in E or M, otherwise the request that the item names for that state. A line
that is busy skips the item. Stores also happen at once on a grant when
``store_on_grant`` is set, followed by a ``WRITEBACK`` when
``writeback_on_store`` is set, and each store is reported with
``core_store``. A request takes effect when it leaves the core, so a
``WRITEBACK`` moves its line to the write-back buffer and an ``EVICT`` drops
its line only then. A request whose line changed state while it waited for a
credit is adjusted as a core would do it (an ``UPGRADE`` from I becomes
``RD_UNIQUE``) or dropped. A line whose snoop answer or snoop data has not
left yet gets no new request.

After reset the core returns its initial SNP down, RSP down and DAT down
credits (4, 4 and 8 unless the test changes them, at most 15) and then one
credit per flit it takes. Each return is delayed by the next value of the
core's credit delay sequence, which is 0 unless the test sets
``delay_pct`` and ``delay_max``. A line whose two
data beats disagree on the error flag is reported, and the line is treated
as bad.

The core model checks what it can know on its own. A response or data beat
for a request ID that is not outstanding, ``COMP`` for a line that a snoop
has already invalidated, ``DATA_S`` for ``RD_UNIQUE`` or ``UPGRADE`` and a
second beat without a first are errors.

Memory model
~~~~~~~~~~~~

A read returns its two beats ``rd_latency`` cycles after its address is
accepted (128 by default, 0 gives the next cycle), and a write is answered
``wr_latency`` cycles after its last data beat. After every handshake on a
channel, the channel's ready (AR, AW, W) or valid (R, B) is withheld for the
next wait drawn by the port's ``kl_axi_seq``. Read data is never interleaved
between bursts, and a valid stays high until it is taken. A burst that is
not one line (length 1, size 5, INCR, line-aligned) is an error.

A test can hold back the write responses of chosen lines (``hold_b_line``).
Responses of other lines pass them, which AXI allows because every write of a
slice has its own ID, and the model keeps the cycle of the latest response of
each line (``b_cyc``).

Errors are injected by line (``rd_err_line``, ``wr_err_line``) or drawn per
burst by the sequence, as ``SLVERR`` or ``DECERR``. A read with an error
returns random data. A write with an error leaves the backing store
unchanged, because the specification says the line is lost.

Stimulus
~~~~~~~~

Every random choice of the core and memory models comes from a sequence
object with rand fields and named constraints. Because ``randomize()`` is
slow in the Verilator build (from a tenth of a second to several seconds a call there) and its
array size constraints are unreliable, a sequence holds one batch of items
(64 by default) in rand arrays that are sized in ``new()``, draws the whole
batch with one ``randomize()`` call, and hands out one item at a time. No
call is made in a cycle loop, and a delay or memory sequence whose
constraints can only give zeros (no delays, no errors) makes no call at all. Payloads (store words and
values, the data of a failed read) are filled in ``post_randomize``. Every
item is checked against its ranges before use, and a failed ``randomize()``
fails the test.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Sequence
     - Constraint
     - What it sets
   * - ``kl_core_seq``
     - ``c_op_mix``
     - Request per line state, by the weights ``w_rd_shared``,
       ``w_rd_unique``, ``w_upgrade``, ``w_writeback``, ``w_evict`` and
       ``w_drop``
   * -
     - ``c_store``
     - Share of items that store into a line held in E or M
       (``store_pct``)
   * -
     - ``c_pool``
     - Shared pool or the core's own, and the line within it. Line *i* of a
       pool lies in slice *i* mod ``NUM_SLICES`` and in the sets from the
       pool's base over its span, so a pool covers every slice and a span
       of sets evenly and takes a further tag only when those are used
   * -
     - ``c_class``
     - Class of service, from ``cls_lo`` to ``cls_hi``
   * -
     - ``c_spacing``
     - Cycles after the item before the next one, from ``gap_min`` to
       ``gap_max``
   * - ``kl_delay_seq``
     - ``c_credit_delay``
     - Delay of each credit return, 0 or 1 to ``delay_max`` in
       ``delay_pct`` percent of returns
   * - ``kl_axi_seq``
     - ``c_ready_delay``
     - Wait before each AR, AW and W ready and each R and B valid, 0 or 1
       to ``wait_max`` (4) cycles, per channel
   * -
     - ``c_error``
     - ``SLVERR`` or ``DECERR`` on a share of reads and writes

A test narrows the stimulus with its own constraints. It sets the knobs that
the constraints read, installs a subclass that replaces a named constraint
(``kl_hit_seq``, ``kl_stream_seq`` and the dirty-victim test's
``kl_dirty_seq`` replace ``c_op_mix``, ``c_store``, ``c_pool`` or
``c_spacing``), or overrides ``draw()`` to call ``randomize() with`` an
inline constraint. In the Verilator build an inline constraint on a field
that has a ``dist`` can fail, so replace that named constraint instead.

Every sequence draws from its object's own random generator, which the seed
of the run fixes. Adding or removing an object changes the seeds of the
objects made after it, so a change to the testbench can change the stimulus
of a test on the same seed.

Scoreboard calls
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Call
   * - Lookup admitted, result, tracker retired (probes)
     - ``probe_admit``, ``probe_result``, ``probe_retire``
   * - Request sent by a core
     - ``core_req``
   * - ``COMP``, ``WB_GO`` or ``WB_STALE`` taken by a core
     - ``core_rsp_down``
   * - Second beat of a ``DATA_S`` or ``DATA_E`` taken by a core
     - ``core_data_down`` with the whole line
   * - Snoop taken, snoop response sent
     - ``core_snoop``, ``core_snoop_resp``
   * - Second beat of snoop or write-back data sent
     - ``core_data_up`` with the whole line
   * - ``COMP_ACK`` sent, store made in M
     - ``core_comp_ack``, ``core_store``
   * - Read address accepted, last read beat taken
     - ``mem_read``, ``mem_read_done``
   * - Write burst complete (address and both beats), response taken
     - ``mem_write``, ``mem_write_resp``
   * - Successful APB write of a way mask or quota
     - ``set_way_mask``, ``set_quota``
   * - Stash AW or AR transfer, B response, R beat
     - ``stash.dev_write_accepted``, ``stash.dev_read_accepted``,
       ``stash.dev_bresp``, ``stash.dev_rbeat``
   * - Successful APB write of ``REG_STASH_CLASS``
     - ``stash.set_stash_class``
   * - Maintenance start accepted, done seen on ``irq``
     - ``mnt_begin``, ``mnt_done``

Within one cycle the probes are reported first, then the memory ports, then
the cores in core order. A reset in mid-test starts a new scoreboard and
clears the backing store, because the block loses every line on reset.
Errors counted by the scoreboard that was replaced still count in the
verdict.

Watchdog and end of test
~~~~~~~~~~~~~~~~~~~~~~~~

The environment fails the test when nothing moves for 20,000 cycles while a
request, a burst or a tracker is outstanding. At the end of a test, random
traffic stops and the environment waits until every core is idle, every
burst is answered and every tracker has retired. It then calls
``final_check`` and adds up the errors.

Measurements
~~~~~~~~~~~~

Read-hit latency counts from the cycle before ``probe_adm_valid`` (the
acceptance cycle) to the cycle in which the first DAT down beat of that
tracker is valid at the requesting core's port. Only lookups whose result is
a hit for ``RD_SHARED`` or ``RD_UNIQUE`` count. Data-out busy is the number of
DAT down beats carrying a slice's ID, over all core ports, divided by the
cycles of the measuring window.

The throughput runs count, per slice and over the measuring window, demand
lookups whose result is ``MISS``, AW handshakes (write bursts) and W
handshakes (write beats), each divided by the window's cycles. A slice
writes at most one beat per cycle, so the write beat rate is the fraction of
cycles in which the memory write channel is busy. Trackers in use are
counted from admissions that are not re-entries to retirements.

The lifetime of a miss is followed by slice and tracker ID, since ``ARID``
and the slice and tracker fields of DAT down and ``COMP_ACK`` name the
tracker. It is split at seven points, each seen at a probe or a port.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Part
     - From and to
   * - pipeline
     - Acceptance (the cycle before ``probe_adm_valid``) to the ``MISS``
       result at ``probe_res_valid``
   * - AR issue
     - Result to the AR handshake with that tracker's ``ARID``
   * - memory
     - AR handshake to the R beat with ``RLAST`` and that ``RID``
   * - data out
     - Last R beat to the first DAT down beat of the tracker at the core
       port
   * - second beat
     - First to second DAT down beat
   * - ``COMP_ACK``
     - Second DAT down beat to the ``COMP_ACK`` of the tracker leaving the
       core port
   * - retire
     - ``COMP_ACK`` to ``probe_retire_valid``

Only misses accepted inside the window count, and each is followed to its
retirement after the window closes. A miss whose points do not come in this
order fails the run.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Target
     - Build (slices, sets, ways, cores)
     - What it shows
   * - ``tb-smoke``, ``tb-smoke-s8``
     - 1, 64, 8, 4 and 8, 64, 16, 16
     - A read misses and returns memory data in E, and the same read hits
       after an ``EVICT``
   * - ``tb-smoke-default``
     - 8, 2048, 16, 16
     - The smoke test at the default build
   * - ``tb-hit-latency``, ``tb-hit-latency-s8``
     - 2, 64, 8, 4 and 8, 256, 16, 16
     - Unloaded read hits in every slice reach the core within 12 cycles of
       acceptance
   * - ``tb-random``, ``tb-random-s8``, ``tb-random-s1``
     - 4, 128, 8, 16 and 8, 64, 16, 16 and 1, 64, 16, 8
     - Random requests and stores from every core in four classes over
       crowded sets, checked by the scoreboard
   * - ``tb-random-default``
     - 8, 2048, 16, 16
     - The random test at the default build, shortened to 4,000 cycles
       (``+CYCLES=4000``)
   * - ``tb-backpressure``
     - 2, 128, 16, 8
     - Random traffic with ready and valid withheld on every memory channel
       and delayed credit returns from every core. Memory answers reads
       after 60 cycles and writes after 150, so that reads meet lines still
       in the eviction buffer
   * - ``tb-mem-error``
     - 4, 64, 8, 16
     - Random traffic with ``SLVERR`` and ``DECERR`` on 5% of reads and
       writes
   * - ``tb-dirty-victims``
     - 2, 64, 8, 8
     - Mostly dirty victims held in M by cores, with memory answering in the
       next cycle
   * - ``tb-reset-mid``
     - 2, 64, 8, 4
     - Reset during random traffic, a read in the first cycle after the
       first credit returns, then traffic again
   * - ``tb-rand-init``
     - 2, 64, 8, 8
     - Random traffic with every flop of the block starting from a random
       value
   * - ``tb-narrow-random``
     - 2, 64, 8, 8
     - Random traffic with every class confined to one or two ways
   * - ``tb-narrow-mask``
     - 1, 64, 8, 4
     - Three misses to one set of a two-way class, a refused zero mask, and
       the class occupancy afterwards
   * - ``tb-same-set-race``
     - 2, 64, 8, 4
     - A miss whose only candidate way holds a dirty or shared line, with a
       ``WRITEBACK``, ``UPGRADE`` or read of that line 1 to 4 cycles later
   * - ``tb-upgrade-race``
     - 2, 64, 8, 4
     - Four cores upgrade one shared line with a skew of 0 to 3 cycles. One
       ``COMP`` is sent and one core ends in M
   * - ``tb-backinv-upgrade``
     - 1, 64, 8, 4
     - A back-invalidation meets an ``UPGRADE`` of the same line from the
       same core
   * - ``tb-fill-error``
     - 2, 64, 8, 4
     - A fill answered with an error leaves the core in I, and another
       core's ``RD_UNIQUE`` then gets memory data without snooping it
   * - ``tb-apb``, ``tb-apb-s8``
     - 4, 256, 8, 8 and 8, 256, 16, 16
     - Identification, build parameters, class tables and their refusals,
       unmapped addresses, the interrupt and slice counters
   * - ``tb-apb-reset``
     - 2, 256, 8, 4
     - A maintenance start and a status read in the first cycle after reset,
       answered during the initialization sweep
   * - ``tb-stash-slice``, ``tb-stash-slice-s2``
     - 1, 64, 8, 4 and 2, 64, 8, 4
     - One-line bursts with distinct IDs through the stash port, one per
       slice flow: hinted and plain writes, whole and partial, on resident
       lines, on lines held in E or M and on lines not resident, device
       reads that hit, miss or meet an M holder, failed merge reads with an
       accepted and a refused memory write, a failed device read and, with
       one slice, a partial write over a word given two flipped bits on its
       way into the array. The test checks core data, the memory image,
       ``BRESP`` and ``RRESP`` itself. The reference model holds no stash
       operations yet, so the scoreboard runs silent, and the test resets
       the block at its end so that the closing checks start clean
   * - ``tb-stash-stream``
     - 8, 256, 16, 16
     - 64 hinted whole-line bursts of four lines over 16 IDs, with W
       offered in every cycle. It prints W beats and lines per cycle and
       fails unless W takes a beat in every cycle from its first beat to its
       last
   * - ``tb-mask-shrink``
     - 2, 64, 16, 4
     - Lines of a class outside its shrunk way mask keep hitting, and new
       fills of the class replace only ways inside the mask
   * - ``tb-hit-bandwidth``
     - 8, 256, 16, 16
     - Each slice's data-out channel is busy in at least 90% of cycles under
       read hits from every core
   * - ``tb-hit-isolation``
     - 8, 256, 16, 16
     - Core 0's 99th-percentile hit latency stays within twice its unloaded
       value while 15 cores stream misses in their own classes
   * - ``tb-miss-throughput``
     - 8, 256, 16, 16
     - Every core streams ``RD_SHARED`` misses over lines never used before,
       up to 32 outstanding, each in its own class, against a 128-cycle
       memory round trip. After 1,000 cycles, misses per cycle per slice and
       the miss lifetime are measured over 4,000 cycles. The lowest slice
       must carry at least 0.5 misses per cycle
   * - ``tb-evict-throughput``
     - 8, 64, 16, 16
     - Every core streams ``RD_UNIQUE`` over lines never used before,
       stores on the grant and writes the line back, so every line in the
       array is dirty. Once every slice has filled all its ways, dirty
       evictions and write beats per cycle are measured over 4,000 cycles.
       Every valid victim must be written to memory exactly once, and every
       miss of the window must find a valid victim

Measured results
~~~~~~~~~~~~~~~~

The figures below come from the simulator runs of the targets named, on the
builds listed under Tests.

.. list-table::
   :header-rows: 1
   :widths: 40 22 20 18

   * - Target
     - Test
     - Measured
     - Limit
   * - Unloaded read hit, acceptance to first data beat
     - ``tb-hit-latency``, ``tb-hit-latency-s8``
     - 10 cycles in every slice
     - 12 cycles
   * - Slice data-out busy under read hits from 16 cores
     - ``tb-hit-bandwidth``
     - 97.2% to 98.8%
     - at least 90%
   * - Read-hit latency at the 99th percentile, 15 cores streaming misses
     - ``tb-hit-isolation``
     - 11 cycles (10 unloaded)
     - 20 cycles
   * - Misses per cycle per slice, 16 cores streaming misses, 128-cycle
       round trip
     - ``tb-miss-throughput``
     - 0.326 lowest, 0.327 mean
     - at least 0.5
   * - Trackers in use per slice in the same run
     - ``tb-miss-throughput``
     - 51.3 mean, 52 most
     - none
   * - Dirty evictions per cycle per slice, every victim dirty
     - ``tb-evict-throughput``
     - 0.249 lowest, 0.250 mean
     - none
   * - Memory write channel busy in the same run
     - ``tb-evict-throughput``
     - 49.8% lowest, 50.1% mean
     - none

The miss lifetime of ``tb-miss-throughput`` was 158.2 cycles on average
over 10,452 misses, and no miss of the window found a valid victim, because
the 8 slices of 4,096 lines had not filled. ``tb-evict-throughput`` measured
0.25 misses per cycle per slice in its window, so every miss wrote one dirty
victim, and its misses lived 180.4 cycles on average. Its slices had 58.5
of their 64 trackers in use on average. At 0.25 misses per cycle, misses
held about 45 of them, and the ``WRITEBACK`` that follows each miss held the
rest, so trackers, not the eviction buffer, set the rate of that run. The
write channel was busy in half of the cycles.

.. list-table:: Miss lifetime parts, in cycles
   :header-rows: 1
   :widths: 30 35 35

   * - Part
     - ``tb-miss-throughput``
     - ``tb-evict-throughput``
   * - pipeline
     - 4.0
     - 4.0
   * - AR issue
     - 3.0
     - 3.0
   * - memory
     - 129.0
     - 129.8
   * - data out
     - 12.2
     - 33.6
   * - second beat
     - 1.0
     - 1.0
   * - ``COMP_ACK``
     - 1.0
     - 1.0
   * - retire
     - 8.0
     - 8.1
   * - total
     - 158.2
     - 180.4

The miss rate is set by the general trackers. All 52 of them are in use,
and 52 trackers over a 158-cycle lifetime carry 0.33 misses per cycle. The
memory part alone (129 cycles) would limit them to 0.40, so the requirements'
0.5 cannot be reached at a 128-cycle round trip without more trackers for
misses. ``tb-miss-throughput`` is therefore run as a known failure.

Reference model
---------------

The reference model is the package ``kl_ref_pkg`` (``dv/model``). It is
written from the interface specification alone and predicts every lookup
result, every message to a core and every memory write of the block. The
testbench drives it through the class ``kl_scoreboard``. The replacement
engine's model, ``kl_repl_model``, can also run alone on a trace.

Initial memory content is given by ``kl_mem_init(line)``. Each 64-bit word
``w`` of a line is ``{line[31:0], w, 24'hC0FFEE}``, and the memory model of
the testbench uses the same function for lines that were never written.

State
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - State
     - Contents
   * - Directory
     - Per slice, set and way: state (invalid, valid, pending), line, dirty
       bit, exclusive bit, owning class and core-valid vector
   * - Replacement
     - One ``kl_repl_model`` per slice: fill position, recency rank,
       last-hit position and last-hit epoch per way, the histogram, fill
       count, epoch number, escape points and the three selector counters
       of every class
   * - Trackers
     - Per slice, the 64 trackers with their request, the P1 snapshot of the
       tracker compare and of the owned ways, the result, the victim, the
       snoops owed and answered, the answer owed to the requester, the
       ``COMP_ACK`` or write-back data due and the memory read
   * - Eviction buffer
     - Per slice, the dirty lines owed to memory and the writes in flight by
       ``AWID``
   * - Line values
     - The latest coherent value of every line written by a core, and the
       copies held by memory (after every acknowledged write), the data
       array, the eviction buffer and each core
   * - Cores
     - The MESI state of every copy as the messages show it, the requests
       sent and not yet admitted, and the ``COMP_ACK`` each core owes

Prediction
~~~~~~~~~~

The model applies lookups in the order in which their results appear, which
is the order in which each slice reaches victim choice. A new lookup
(``probe_adm_reent`` low) that matches the request line or victim line of a
tracker active at P1 must be ``CHAIN``. Otherwise a line in the eviction
buffer must give ``EVB_WAIT``, a valid line ``HIT`` at its way, a demand read
or stash write ``MISS`` and any other operation ``NOALLOC_MISS``. For a miss
the model chooses the victim among the ways in the class's mask that no
tracker owned at P1 or owns at P4, exactly as the replacement section of the
specification gives it, and checks the way, the victim valid flag and the
victim line. When there is no candidate, ``NO_WAY`` is expected.

A tracker that retires in the P1 cycle of a lookup still counts as active
and as the owner of its way, because it retires at the end of that cycle.
The testbench reports a retirement after the admissions of the same cycle,
which gives this reading directly. The model also accepts the other outcome
when the retirement falls in the P1 cycle or the one before it, and it tries
every combination of the ways released in those two cycles. The same
tolerance applies to an eviction-buffer entry whose write response came
within four cycles before P1 (the specification does not say when the
buffer sees the response) and to a way-mask write within eight cycles of
victim choice. ``REPLAY`` is
accepted at any time, because tag errors are injected outside the model's
view, but a replayed lookup must not replay again.

A chained tracker waits for the youngest tracker it met at P1 and may
re-enter only after that tracker retires. A tracker that saw ``NO_WAY`` may
re-enter after any tracker of its set retires, and one that saw
``EVB_WAIT`` after the write of its line is answered.

After a disagreement the model follows the design's outcome, so that one
fault is reported once and does not cascade.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Call
     - Checked
   * - ``probe_admit``
     - The tracker is idle (or waiting, for a re-entry that has been woken),
       the line hashes to the slice, and the request is one its core sent,
       with the same opcode, line and class and in order among that core's
       requests to the slice. A general tracker (index below 52) goes to a
       class only while the class holds fewer general trackers than its
       quota
   * - ``probe_result``
     - Kind, hit way, victim way, victim valid flag and victim line
   * - ``probe_retire``
     - Every snoop was sent and answered, with its data, the answer was
       sent, and the ``COMP_ACK``, write-back data and memory read arrived
   * - ``core_snoop``, ``core_snoop_resp``
     - Opcode, line and core are the ones the tracker owes, no snoop goes to
       a core that owes a ``COMP_ACK`` for the line, and the answer matches
       the copy the core holds
   * - ``core_rsp_down``, ``core_data_down``
     - The answer goes to the requester with its request ID, is the one the
       directory calls for (``DATA_E`` or ``DATA_S``, ``COMP``, ``WB_GO`` or
       ``WB_STALE``), comes after every snoop response and the fill, carries
       the array or memory copy it comes from, which must be the latest
       value of the line, unless the error flag is set. The flag must be set
       after a failed memory read and on a hit of a line whose array copy a
       test has made uncorrectable (``corrupt_array``, ``poison_array``),
       and clear on every other answer
   * - ``core_data_up``
     - Write-back and snoop data are the latest value of the line
   * - ``core_store``
     - The core holds the line in E or M and the directory names it as the
       exclusive holder
   * - ``mem_read``
     - The tracker owes a read of that line and no write of the line is in
       flight
   * - ``mem_write``
     - The slice owes dirty data of that line to memory, the data is the
       latest value under the strobes, no core still holds the line dirty
       and the ``AWID`` is free
   * - ``final_check``
     - Nothing is outstanding, memory holds the latest value of every line
       that no cache or core holds dirty, every copy a core still holds is
       in its line's vector, and the array copy of a line that no core
       holds in M is its latest value

After every grant the model checks that at most one core holds the line in E
or M and that the core-valid vector covers every copy. ``WB_STALE`` to a core
whose dirty write-back data no snoop took is reported as lost data.

Every tracker must retire within the bound of the specification's
tracker retirement section, ``C * T_own`` cycles from its allocation
(plus the no-candidate wait for a tracker that saw ``NO_WAY``), and within
``T_own`` cycles of its last lookup. The bound depends on the limits of the
environment, which you give with ``set_env_limits(l_mem, l_core, l_cred)``.
The defaults are 256, 64 and 16 cycles.

A tracker may retire as soon as it has sent ``WB_STALE``, because no answer
follows it, so the model accepts that response after the tracker retired.

Besides the calls of the testbench, the class has ``set_env_limits``,
``set_verbose`` (print every event) and ``set_silent`` (count errors without
reporting them, for tests that plant faults). The plusarg ``+SB_VERBOSE``
prints every event, and ``+SB_MAX_REPORTS=n`` changes how many errors are
printed (50 by default). Every error is counted either way.

Set/way operations and scrub follow the model of maintenance given
below. A tag double-bit error drops a line without a message, so a test
that places one tells the model with ``tag_lost`` (see Maintenance, scrub and
error-log tests).

Stash port
~~~~~~~~~~

The stash part of the model, ``kl_stash_sb``, belongs to the scoreboard and
is replaced with it on reset. It splits every accepted burst into line
operations exactly as the specification's Bursts section does, and refused
bursts keep their place in the order with no operation. A device line
operation admitted at a slice (``OP_DEV_RD``, ``OP_DEV_WR``,
``OP_STASH_WR``) is matched by opcode and line with the operations that
the ID rules of the specification allow at that moment. A write must be the
first unperformed operation of some ``AWID``, and one that belongs to a
later operation of its ID is reported as issued too early. When the next
operations of two IDs write one line with the same opcode, nothing at the
slice tells them apart, and the model reports the admission.

A read may be any unadmitted operation of an accepted read burst on its
line, and the model takes the oldest. Reads of one line look alike at
admission, so a slice may have served them in the other order. When the
first R beat of a read operation does not match its result, the model looks
for another read of the line that is performed, has returned no beat, and
whose burst was accepted before the first of the two was admitted. If that
result matches, the two operations swap their results, so each result is
still used once. The specification gives a device line operation no core
or request ID inside a slice, and the probe shows 0 in both fields for
every device admission, so these fields are not checked.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Lookup result
     - What the model expects
   * - Write, hit
     - ``SNP_INV`` to every core in the vector. Once every answer and its
       data are in, the device's bytes are merged over the latest value, the
       line is dirty with an empty vector, and the operation is performed
   * - Hinted write, miss
     - Victim choice in the class of ``REG_STASH_CLASS`` under its way mask,
       with back-invalidation as for a demand miss. A whole line is placed
       at once; a partial one after its memory read, merged over memory
   * - Hinted write, failed merge read
     - The way returns to invalid, the device's bytes go to memory with
       their own strobes, and the operation is performed when that write is
       answered. ``BRESP`` is ``SLVERR`` only when that write fails
   * - Write without hint, miss
     - ``NOALLOC_MISS`` and one memory write with the device's strobes
   * - Read, hit
     - ``SNP_SHARED`` to an E or M holder, dirty data into the array, and
       the latest value returned
   * - Read, miss
     - ``NOALLOC_MISS`` and a memory read. A failed read answers both beats
       with ``SLVERR``

An operation is performed when its value is in place, every snoop of its
tracker (the victim's included) is answered and any memory read is back.
A write operation with no strobe set is performed by the stash unit itself,
when it reaches the head of its ID. ``BRESP`` must follow every operation of
its burst, in acceptance order per ``AWID``, and is ``SLVERR`` for a refused
burst or a failed memory write of the merge path. R beats must come in the
order of acceptance over every ID, with the value of their operation when it
was performed, ``SLVERR`` for a beat that holds a poisoned word or a failed
memory read, and zero data with ``SLVERR`` for a refused burst.

A test that corrupts a word of the array tells the model with
``stash.mark_ue(line, word)``. A stash write that leaves any byte of such a
word keeps it poisoned, and one that covers all eight bytes clears it. A
core read that hits a line with a poisoned word must carry the error flag.
A poisoned word of a dirty victim is not compared when it is written to
memory, and its value is taken from that write.

Scrub lookups are counted and checked for owned ways. They change no model
state, because a correction keeps the line's value. Whether the correction
reached the array is checked by the scrub tests through the error counters.

Maintenance and scrub at the observation points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A maintenance or scrub walker first offers each line as a probe, a lookup
that takes no tracker. The slice monitor leaves probes out of
``probe_adm_*`` and ``probe_res_*``, because they have no tracker index.
A probe that needs no tracker acts in its own lookup: an invalidate or a
clean-and-invalidate of a valid line with no holder and no dirty data
rewrites the tag entry invalid at P4. Every other probe changes nothing and
comes back as a tracked line operation, which the monitor shows like a core
request.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Tracked maintenance and scrub operations
   * - ``probe_adm_op``
     - ``OP_SW_CLEAN``, ``OP_SW_INV`` or ``OP_SW_CLEAN_INV`` for set/way and
       all operations and for a range larger than the slice,
       ``OP_MNT_CLEAN``, ``OP_MNT_INV`` or ``OP_MNT_CLEAN_INV`` for a range
       no larger than the slice, ``OP_SCRUB`` for scrub
   * - ``probe_adm_line``
     - For set/way and scrub operations the set in the set field and zero
       elsewhere, for the others the line address
   * - ``probe_adm_trk``
     - A snoop-driven tracker, 60 to 63
   * - ``probe_res_kind``
     - ``RES_NOALLOC_MISS`` for an invalid way, a line outside the range or
       nothing to do; ``RES_NO_WAY`` for a way that a tracker owns, after
       which the tracker re-enters with ``probe_adm_reent`` high;
       ``RES_CHAIN`` or ``RES_EVB_WAIT`` for an operation by address, as for
       a core request; ``RES_MNT`` (7) when the tracker takes the line, with
       ``probe_res_vic_valid`` high and the line in ``probe_res_vic_line``

Nested-loop trace
~~~~~~~~~~~~~~~~~

The replacement target is measured by ``make test-repl-target``. It expands
the recipe in ``dv/tests/cases/nested_loop.recipe`` and runs the trace from
reset through two replacement models of one slice, one with pseudo-LIFO and
set dueling, the other with LRU in every set. The test fails when the
pseudo-LIFO misses are above 85% of the LRU misses, when fewer than eight
epochs complete, or when LRU keeps any far line from one pass to the next.

The slice is reduced to 256 sets of 16 ways (4,096 lines), with the reset
epoch size of 2\ :sup:`12` allocations and one class with every way in its
mask. Each pass streams a far set of 6,144 line addresses (1.5 times the
slice capacity) in order, touches every far line a second time 384 lines
after its first touch, and touches one of 64 hot lines every 16 lines. The
hot lines are drawn from a 64-bit xorshift with a fixed seed, so every
simulator expands the same 152,352 accesses over 12 passes. Line ``L`` maps
to set ``L mod 256``, as the block's hash gives it with one slice.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Trace
     - Pseudo-LIFO misses
     - LRU misses
     - Ratio
   * - Committed recipe (11 epochs)
     - 47,045
     - 73,897
     - 0.637

The target also holds when one parameter of the recipe is changed: the ratio
was 0.80, 0.68 and 0.81 with the second touch 64, 1,024 and 4,096 lines
after the first, 0.70 with 1,024 hot lines, 0.62 with 24 passes and 0.62
with an epoch of 2\ :sup:`10` allocations. With an epoch of 2\ :sup:`16`
allocations no epoch completes on this trace, and the test fails as it
should.

Unit tests
~~~~~~~~~~

``make test-model`` runs ``tb_model_unit`` in the simulator, and
``make test-model-vl`` builds and runs it in Verilator. You select one case
with ``+TEST=name``. Every expected value below was worked by hand from the
specification.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case
     - What it checks
   * - ``hash``
     - Slice and set of the hash examples in the specification
   * - ``fill_stack``
     - Fill positions after three allocations in an 8-way set, no change on
       hits, and both orders staying permutations over 2,000 random steps
   * - ``hit_histogram``
     - ``H[2]`` to ``H[4]`` after a hit at position 5 from a last hit at 2,
       no count for a repeat hit, a stale last hit counted from 0, and
       saturation
   * - ``escape_points``
     - The worked example of the specification, three rises, no rise,
       clamping at 0, the 2-bit epoch number wrapping, and the epoch ending
       on its 1,024th allocation
   * - ``dueling``
     - Leader sets, counters A, B and R after allocations in each kind of
       leader set from 512, the winner they give, other classes and
       followers untouched, and saturation at 0 and 1023
   * - ``victims``
     - Invalid ways first, LRU victims in recency order, the class mask, no
       candidate, and P0 taking the newest block past ep0 that has no hit
       at its position
   * - ``scoreboard``
     - A second general tracker for a class with a quota of 1 is reported,
       and one taken after the first retired is not. A flow through a miss, a snoop of an M holder, a chained request, a
       re-entry that invalidates two sharers and a dirty victim written to
       memory passes with no error. Each of 12 planted faults (a chain
       reported as a hit, a wrong victim, ``DATA_E`` for a shared line, a
       grant before the snoop response, stale read data, stale write data,
       a missing or an extra snoop, a tracker that never retires or retires
       too late, a missing write-back and requests taken out of order) is
       reported. A second flow takes a write-back with ``WB_GO``, then has
       a snoop take the data of a later write-back, which gets ``WB_STALE``
       after its tracker retired. Four faults planted there (``WB_STALE``
       that drops dirty data, ``WB_GO`` for a stale write-back, wrong
       write-back data and a ``WB_STALE`` that never arrives) are reported

``make test-model-mnt`` runs ``tb_model_mnt``, which drives five
maintenance flows through the scoreboard and plants faults into each. Every
flow passes with no error, and every planted fault is reported.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Flow
     - Stimulus
     - Planted faults
   * - clean
     - An all-lines clean over a line held M and a line dirty in the array
     - Done before the write responses, ``SNP_INV`` instead of
       ``SNP_SHARED``, a missing write, stale write data
   * - eviction buffer
     - A dirty victim's write still in flight while a set/way clean of an
       empty way retires
     - Done before that write's response, done with the line operation
       still active
   * - invalidate
     - Set/way invalidate of a line held M, then a read of the line
     - A memory write by the invalidate, the read returning the discarded
       data
   * - range
     - A range clean-and-invalidate walked by set and way, with a line
       outside the range in the same set and a miss in flight
     - A line of the range never reached, a set/way lookup acting on the
       way the miss owns
   * - probe
     - All-lines clean-and-invalidate of a set with an unheld clean line, a
       held line and a way a miss owns. The probes invalidate the first and
       leave the others to trackers
     - A probe invalidating the held line, a probe acting on the owned way

Stash unit testbench
--------------------

``tb_kl_stash`` (``dv/unit/stash``) drives ``kl_stash`` alone. A device
model offers random AW, W and AR transfers and holds each until it is taken,
and random ``BREADY`` and ``RREADY``. One stand-in per slice models its
stash queue of four entries: it grants four credits after the sweep, takes
each operation it is sent into the queue, moves the head on at random and
returns a credit for it, and completes each write after a random latency
with ``OKAY``, or ``SLVERR`` on lines picked by a fixed function, and returns
each read as two beats on the stash destination within the credits the unit
has granted. The expected values are worked from the specification's burst
rules in the testbench, never taken from the RTL.

The testbench checks that:

* every line operation goes to the home slice of its line, computed chunk by
  chunk as the specification words the hash
* write lines match the next expected line of exactly one ID in line, strobes,
  data under the strobes, opcode, class and whole-line flag, so that lines
  of an ID arrive in order and none is split wrongly or lost
* no ID has two lines in the slices at once, no handle is reused while
  its operation is outstanding, and no slice is sent an operation while its
  queue is full
* every expected line read is issued once, in any order
* a line with no strobe reaches no slice, and a refused burst sends nothing
* every B response comes after all lines of its burst have completed, in
  acceptance order per ID, with ``SLVERR`` exactly when a line failed or the
  burst was refused
* no B response goes ahead of the oldest unanswered burst of another ID
  that finished more than 8 cycles before it, the margin covering lines
  with no strobe, which retire inside the unit a cycle after the line
  before them
* R beats come in acceptance order over all bursts, in beat order, with the
  right ID, ``RLAST``, ``RRESP`` per beat and data, and zero data for a
  refused burst
* nothing is ready and nothing is valid while reset is asserted, the port
  stays closed until two cycles after the last slice has finished its sweep,
  and a write and a read waiting through the sweep are taken in the first
  open cycle

``kl_chk_stash`` is bound into ``kl_stash`` in this testbench and in
``kl_tb``. It asserts that AXI transfers are held with stable payloads until
taken, ``WLAST`` marks the beat that ends the burst by its ``AWLEN``, line
operations are sent to one slice, their home, on a credit of that slice,
that no slice grants more credits than its queue holds, that read and write
handles stay in their ranges and are never issued twice, that every
completion names an outstanding write, and that read beats arrive for issued
reads, beat 0 first, within the credits granted. ``kl_chk_stq`` asserts in
each slice that no credit is granted before the tag sweep ends and that no
operation arrives at a full queue.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Run
     - Traffic
   * - ``stash-split``
     - Writes only: INCR and WRAP bursts of up to 8 beats over 6 IDs, random
       strobes with some lines empty, 5% refused bursts
   * - ``stash-read``
     - Reads only, the same bursts
   * - ``stash-mixed``
     - Writes and reads together, also at 1 and 4 slices
   * - ``stash-errors``
     - Write and read errors from the stand-ins and 20% refused bursts, also
       at 2 slices
   * - ``stash-order``
     - Two IDs, bursts of up to 16 beats, completions up to 120 cycles late
   * - ``stash-long``
     - INCR bursts of up to 256 beats and WRAP bursts over three IDs
   * - ``stash-backpressure``
     - ``BREADY`` and ``RREADY`` high 10% of cycles, slice queues moved on
       25% of cycles
   * - ``stash-stream``
     - Whole-line hinted INCR bursts of four beats over 16 IDs taken in
       turn, every ready high, completions after 12 to 20 cycles. Fails under
       0.95 W beats per cycle
   * - ``stash-reset``
     - Reset in mid-traffic, then a new sweep and more traffic
   * - ``stash-stall``
     - One slice takes no operation from its queue. IDs 0 to 3 write
       one-line bursts to it and IDs 4 to 15 write 240 one-line bursts to
       the other slices, and a read of the held slice goes ahead of reads of
       the others. Fails unless every write of IDs 4 to 15 is answered and
       every line read of another slice is issued within 20,000 cycles while
       the slice is held, and unless IDs 0 to 3 stay unanswered. The slice
       then takes operations again and random traffic follows. Also at 2
       slices

Every run ends with a line of counts and the largest number of IDs and
slices that had work at once. A run fails when different IDs never overlap
in the slices or, above one slice, when no two slices are ever busy
together. ``stash-stream`` measured 1.000 W beats per cycle, 0.5 lines per
cycle, with at most 11 IDs in the slices at once. You can change the burst
length and the stand-ins' latency of that run with ``+STREAM_LEN``,
``+LAT_MIN`` and ``+LAT_MAX``. The figure depends on the completion latency: lines of one ID are performed one at a time, so the port
can take a beat per cycle only while the IDs in use cover twice the latency
of a line in lines.

With one of eight slices held, ``stash-stall`` measured the other slices
performing their 240 lines in 969 cycles (0.248 lines per cycle, with the
device offering each burst as soon as it has four AW transfers or fewer
queued), and in 997 cycles at two slices.

Tracker directed testbench
--------------------------

``tb_kl_trk_directed`` (``dv/unit/trk``) drives ``kl_trk`` with ``kl_snp``
through flows that the random tracker testbench does not generate.
``make test-trk-stash`` runs 14 device line operations, one at a
time. The testbench plays ingress, the pipeline, the cores, memory, the data
array with its merge slot and the eviction buffer. It allocates a general
tracker with the handle, strobes and data of the operation and gives the P4
result that the pipeline decides for it. Every expected value is worked
from the Stash slave section of the specification: which cores are snooped
and with which snoop, the line after the merge (the device bytes over the
core's dirty data, the array line or the memory line), the finish entry,
the completion and its response, and the destination and RID of a read.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Operations
     - Cases
   * - Hinted writes that miss (``ACT_STASH_FILL``)
     - Whole line into an invalid way, partial line over a dirty victim,
       whole line over a victim held M, partial line whose memory read
       fails with memory answering the device bytes ``OKAY`` and
       ``SLVERR``
   * - Writes that hit (``ACT_STASH_HIT``)
     - Partial line held M by a core, whole line shared by two cores,
       partial line dirty in the array
   * - Plain write that misses (``ACT_DEV_MEM``)
     - Partial line into the eviction buffer with its strobes
   * - Device reads (``ACT_DEV_RD``)
     - Hits on a line held M, held E and shared, a miss, and a miss whose
       memory read fails

Three faults planted by hand in a copy of the RTL were each reported: an
``OKAY`` completion after a failed write of the device bytes, a clean
finish entry after a write hit, and a partial write hit that skips storing
the holder's dirty data before the merge.

``make test-trk-sw-wait`` lets a set/way invalidate wait for the read miss
that owns its way. A read of the line that the operation was admitted with
must then find no tracker, because the operation has no line until its tag
entry gives it one, and a read of the owner's line must chain behind the
owner.

Mutation testing
----------------

A mutant is a deliberate test bug: one RTL line changed by one operator. It
shows whether a test catches a real fault on that line. Mutants live only in
the table ``dv/mutants/mutants.tsv`` and are applied to a copy of the tree
under ``build/mutants/``. The RTL of the project never contains a mutant or a
switch that selects one.

Drawing the lines
~~~~~~~~~~~~~~~~~

``dv/mutants/draw.sh`` lists every logic line of ``rtl/slice``, ``rtl/top``
and ``rtl/lib`` at a given commit, shuffles the list with ``shuf`` and picks
30 lines. The shuffle takes its random bytes from a stream keyed by a fixed
seed (``MUTANT_SEED``, ``kithara-mutants-1`` by default), so the same commit
and seed always give the same table. The commit and seed of every draw are
written into the table header.

Comments, blank lines, declarations without an assignment, parameters, port
lists, instance connections, include lines, generate conditions, loop
headers, the reset test ``if (!rst_n)``, functions that only compute
parameters and ``unused`` lint sinks are not candidates. Bit selects and
replication counts are never changed, because a change there is a width
error rather than a fault.

A line is control when it is an ``if`` condition, sits in a reset branch,
assigns a single-bit signal, compares or combines conditions (``==``,
``<``, ``&&``, ``!``), or assigns a valid, ready, enable, state, counter,
pointer or similar signal. Every other line is datapath. The draw takes 15
lines of each kind. It first takes one line from every unit group below,
alternating the kind, and then follows the shuffled order with at most four
lines per group.

.. list-table::
   :header-rows: 1
   :widths: 15 50 35

   * - Group
     - Files
     - Test target
   * - pipe
     - ``kl_ingress``, ``kl_pipe`` and its submodules, ``kl_qos``
     - ``test-pipe``
   * - tag
     - ``kl_tag``, ``kl_tag_bank``
     - ``test-tag``
   * - repl
     - ``kl_repl`` and its submodules
     - ``test-repl``
   * - data
     - ``kl_data``
     - ``test-data``
   * - trk, snp
     - ``kl_trk`` and its submodules, ``kl_snp``
     - ``test-trk``
   * - sstash
     - ``kl_stq``, ``kl_trk_stash`` and the stash flows of the tracker files
     - ``tb-stash-flows``
   * - evb
     - ``kl_evb``, ``kl_axim``
     - ``test-evb``
   * - dout
     - ``kl_dout``
     - ``test-fab-dout``
   * - fab
     - ``kl_fab`` and its submodules, ``kl_hash``
     - ``test-fab``
   * - regs
     - ``kl_regs``, ``kl_sregs``
     - ``test-regs``, ``test-sregs``
   * - lib
     - ``kl_lib_*``
     - the ``test-lib-*`` target of the module
   * - top
     - ``kl_slice``, ``kl_llc``
     - ``tb-random``

A line of a tracker file belongs to sstash rather than trk when it names a
stash signal, action or step (a name containing ``stash``, ``sdat``,
``stq`` or ``mrg``, the completion signals ``*_stc`` and ``stc_*``,
``ACT_DEV_*``, ``ACT_STASH_*``, ``dev_rd_hit``, ``ss_step`` or ``SS_*``),
or when it lies in a block or case arm that such a line opens. The tracker
unit testbench does not drive the stash flows, so these lines are tested
through the top level. ``tb-stash-flows`` runs the directed stash tests and
the random stash runs at one and two slices in one make call, shortest
first, and stops at the first failure.

Each drawn line gets the first operator of this fixed list that applies to
its expression (the right-hand side, or the condition of an ``if``).

.. list-table::
   :header-rows: 1
   :widths: 5 25 70

   * - Order
     - Operator
     - Change
   * - 1
     - ``eq-to-ne``
     - ``==`` becomes ``!=``
   * - 2
     - ``ne-to-eq``
     - ``!=`` becomes ``==``
   * - 3
     - ``and-to-or``
     - ``&&`` becomes ``||``
   * - 4
     - ``or-to-and``
     - ``||`` becomes ``&&``
   * - 5
     - ``relational``
     - ``<`` and ``<=`` swap, as do ``>`` and ``>=``
   * - 6
     - ``step-1-to-2``
     - ``+ 1`` becomes ``+ 2`` (and ``- 1`` becomes ``- 2``)
   * - 7
     - ``drop-not``
     - The first ``~`` or ``!`` is removed
   * - 8
     - ``bitand-to-bitor``
     - Binary ``&`` becomes ``|``
   * - 9
     - ``bitor-to-bitand``
     - Binary ``|`` becomes ``&``
   * - 10
     - ``xor-to-or``
     - Binary ``^`` becomes ``|``
   * - 11
     - ``flip-bit``
     - The first ``1'b0`` or ``1'b1`` is inverted
   * - 12
     - ``add-sub-swap``
     - Binary ``+`` and ``-`` swap
   * - 13
     - ``negate-if``
     - ``if (c)`` becomes ``if (!(c))``
   * - 14
     - ``swap-arms``
     - ``c ? a : b`` becomes ``c ? b : a``
   * - 15
     - ``invert-rhs``
     - ``x <= e;`` becomes ``x <= ~(e);``

The table is committed before any mutant runs. Later draws only add rows
(``draw.sh`` skips lines already in the table and numbers on). A row is
removed only when its mutant does not build or its line is gone from the RTL.
``python3 dv/mutants/mutants.py lines --table dv/mutants/mutants.tsv --tree .``
lists the rows whose line has moved or is gone, and with ``--write`` it moves
each row to the new line of its text.
The line column therefore gives the line where the text stands at the
commit named last in the table header, not always the line as drawn.

Running mutants
~~~~~~~~~~~~~~~

.. code-block:: sh

   make mutants             # every row, three at a time
   make mutant-M07          # one row
   make mutant-proofs       # the equivalence proofs alone
   dv/mutants/run.sh M07    # the same row, without make

For each row the runner copies the working tree without ``build`` and
``.git`` into ``mutants/<id>/`` of the build folder (``BUILD``, or
``MUTANT_OUT`` when you call ``run.sh`` yourself), checks that the old text
is still on its line, changes that line and runs the row's test target there
under a 600 s wall-clock limit. The copy builds into its own ``build``
folder, whatever ``BUILD`` the outer make was given. A line that has moved
is found by its exact text, and the nearest copy is taken. The verdict goes
to ``mutants/results.tsv`` of the build folder. ``MUTANT_JOBS`` sets how
many rows run at once (3 by default).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Verdict
     - Meaning
   * - killed
     - The target failed in simulation: a check, an assertion, a missing
       ``TEST PASSED`` or a testbench cycle watchdog
   * - survived
     - The target passed with the mutant in place
   * - build error
     - The mutant did not compile. This is no kill. The runner copies the
       tree again and retries once, because another write can catch the
       copy half done
   * - timeout
     - The run passed the wall-clock limit. This is no kill
   * - line gone
     - The old text is no longer in the file, and the row must be removed

``make mutants`` first runs every test target of the table on an unchanged
copy. A target that passed in the last ``make test`` of the same build
folder, with no file under ``rtl``, ``dv`` (outside ``dv/mutants``),
``tools`` or the Makefile changed since, counts as passing unchanged without
a second run, which is how CI runs it after ``make test``. Rows whose target
fails unchanged are reported and not run. It then
runs the remaining rows, and then the equivalence proofs in
``dv/mutants/proofs``, ``MUTANT_JOBS`` at a time. It fails when a row
survives without ``equivalent`` or ``waived`` in its outcome column, when a
row does not build or times out, or when a proof fails.

Most of the time of a mutant run used to go into the unchanged runs. On a
shared machine at a load average above 30, the whole table of 38 rows took
537 s of wall time and 547 s of CPU time with two jobs, and the unchanged
runs of its 16 targets, one at a time, took 593 s, 163 s of it in
``test-pipe`` and 167 s in ``test-fab-dout``. The unchanged run of
``tb-stash-flows`` took another 287 s. After ``make test`` these runs are
now skipped. A killed row stops at its first failing test, mostly within
15 s, and a surviving row runs its whole target, so the rows that cost most
are the survivors: M46 (``tb-stash-flows``, 242 s on the same machine),
M29 (``test-trk``, 25 s), M38, M43 and M48 (12 s to 19 s each). The rows of
the present table added up to about 690 s in those runs, and the five
proofs took 78 s of wall time with three at a time. A whole ``make mutants``
after ``make test`` has not been timed on a CI machine.

A surviving mutant is resolved in one of three ways:

#. A new test that kills it is added to the testbench of its unit, and the
   row's test column names that target.
#. It is proved equivalent, and the proof is kept in ``dv/mutants/proofs``.
#. It is waived with a written reason in the outcome column. At most two
   rows may be waived.

Results
~~~~~~~

The first draw was taken at commit ``b6778f8`` with the default seed from
2,338 candidate lines. Every target in the table passed unchanged. M06 was
later removed because its line was replaced when the snoop engine took the
protocol error syndrome of the interface, and a second draw with the seed
``kithara-mutants-2`` added M31, a datapath line like the one it replaced.
M02 was removed in the same way after the tag array's timing fix replaced its
line, and a third draw with the seed ``kithara-mutants-3`` added M32, again a
datapath line, which ``test-evb`` kills. The test that M02 needed stays in.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Outcome
     - Rows
     - Mutants
   * - Killed by the test of the row
     - 34
     - M01, M03 to M05, M07 to M27, M31 to M33, M36, M39, M40, M44, M47,
       M49
   * - Killed by a new test
     - 3
     - M30, M41, M42
   * - Equivalent
     - 4
     - M38, M43, M46, M48
   * - Waived
     - 1
     - M29

When every branch was merged, the whole ``make mutants`` run found two rows
that no longer held. M28's line in ``kl_pipe`` is gone, because the
maintenance engine placed the victim holder term inside a further
condition, so the row was removed. M41, in the maintenance walker's
eviction-buffer snapshot, survived ``tb-mnt-traffic`` and every other
maintenance test, although ``tb-mnt-traffic`` had killed it before the
merge. It widens the wait of done to entries that become busy after the
snapshot, which only delays done, and no test held a later write response
back while a clean finished. It was waived for a while with that reason.
``tb-mnt-late-victim`` was written for it. It holds back the writes of dirty
victims evicted after the last line operation retired, and the mutant then
gives no done within 2,000 cycles of the last owed response in any of the
four trials, so the row now names that test. The table now has 38 rows.

A fourth draw, with the seed ``kithara-mutants-4`` at commit ``fb70c86``,
took two control and two datapath lines from the stash unit alone
(``MUTANT_UNIT=stash``), once ``test-stash`` passed. Two of its lines, M34
and M35, were in the issue stage's operation register, which a later change
removed, so they were taken out and a fifth draw with the seed
``kithara-mutants-5`` at commit ``26e6693`` added M37 and M38, one datapath
and one control line, again from the stash unit alone. ``test-stash`` kills
M33, M36 and M37. M38 changes the reset value of ``rm_last_q`` in the read
path's R stage, which every RAM read of a beat writes before the stage
becomes valid. ``dv/mutants/proofs/stash_r_stage.sby`` proves with PDR that
the stage is never valid without such a read since reset, and it fails when
the shadow flag counts only reads made while the stage is valid.

A draw on another branch, also with the seed ``kithara-mutants-5`` but at
commit ``7619ded``, took lines from the data array alone
(``MUTANT_UNIT=data``) once the merge tests passed. The data group already
held three rows, so the cap of four per group left room for one. It was
drawn as M37 and is numbered M39 in the table, because the stash draw had
taken M37. It inverts the set of the merge slot and is killed by
``data-merge``. The tracker group is full, so no row covers
``kl_trk_stash`` or the stash flows of ``kl_trk_entry``, and ``kl_stq``
belongs to no unit group of the draw script. The table now has 35 rows.

A draw on the maintenance branch, with the seed ``kithara-mutants-5`` at
commit ``7d1ad00``, took two control and two datapath lines from the
maintenance and scrub units alone (``MUTANT_UNIT=mnt``, group mnt:
``kl_mnt`` against ``test-mnt``, ``kl_mnt_walk`` and ``kl_aux_arb`` against
``tb-mnt-smoke``, ``kl_scrub`` against ``tb-scrub-smoke``), once those tests
passed. ``tb-mnt-smoke`` kills M40. M41 lets the walker's eviction-buffer
snapshot grow with every entry that becomes busy, so done waits for a moment
with none of them busy. The smoke test, which is quiet when done is read,
did not see it. ``tb-mnt-traffic`` runs a clean of all lines while the cores
keep evicting dirty lines and kills it by timing out on done. M42 let scrub
start while disabled, which ``tb-scrub-smoke`` missed until it checked that
``SREG_LOOKUPS`` stands still with scrub off. M43 changes the reset value of
the walker's accept flag, which is read only in the drain phase.
``dv/mutants/proofs/mnt_accept.sby`` proves with PDR that the walker is
never in that phase in the first cycle after reset, and it fails when the
assertion names the idle phase instead. Its rows were drawn as M39 to M42
and are numbered M40 to M43 in the table, because the data draw had taken
M39. The table now has 39 rows.

A draw with the seed ``kithara-mutants-6`` at commit ``3f64a10`` took two
control and two datapath lines from the sstash group alone
(``MUTANT_UNIT=sstash``), M44 to M47. ``tb-stash-flows`` kills M44, which
inverts the line read from the stash store, M45, which sends a whole-line
stash hit to the merge while cores still hold the line, and M47, which
inverts the tracker number of a store read. M46 changes the reset value of
``trk_mrg_set`` in ``kl_trk_stash``. Every store read loads the merge stage
before the stage becomes valid, and the data array takes the set only with
``trk_mrg_valid``, so the reset value is never read.
``dv/mutants/proofs/stash_merge_stage.sby`` proves with PDR that the stage
is never valid without such a load since reset, and it fails when the
shadow flag counts only loads made while the stage is valid. The table now
has 42 rows.

M37 was removed when the credited stash bus replaced its line in the issue
stage (commit ``b958c20``), and a draw with the seed ``kithara-mutants-7``
took one datapath line from the stash group in its place, M48. It sets the
tail flag of a finished write slot instead of clearing it, and
``test-stash`` does not see it. The flag is read only together with the
slot's valid flag, and a slot that becomes valid has its tail flag written
to 1, so the value that a finished slot leaves is never read.
``dv/mutants/proofs/stash_slot_tail.sby`` proves with PDR that every slot
that becomes valid holds its tail flag, and it fails when the assertion asks
for the flag clear instead. The table still has 42 rows.

The split of the tracker file moved the lines of M05 and M14 into
``kl_trk_table.v`` and ``kl_trk_flow.v``, and the rows now name those files.
``test-trk`` still kills both, and M17. M45 was removed when the flow start
of the lookup result came to be decoded once for every tracker (commit
``fd6fed4``), and a draw with the seed ``kithara-mutants-8`` took one control
line of the sstash group in its place, M49 (``ack_open <= ~stash;`` in
``kl_trk_flow.v`` without the inversion). It was run once the stash tests
passed again, after a time in which every top-level stash test stopped on
``a_stash_done_known`` of the stash formal checker, and the tracker bound
checker kills it in ``tb-stash-slice``, the first test of
``tb-stash-flows``. The split of the lookup pipeline then moved the line of
M19 into ``kl_pipe_res.v``, and ``test-pipe`` still kills M19 and M22. The
pipe group takes every ``kl_pipe_*`` submodule.

Of the first 30 rows, 15 are control and 15 datapath. Every unit group except
top and the tag array has at least one. The tag array's only row was M02,
and the third draw took its replacement from the eviction buffer.

M02, while it was in the table, set the count of replacement-state slots
held in a tag bank to all ones. The bank then never opened and the tag testbench waited forever, which
was no kill under the wall-clock rule. ``test-tag-watchdog`` runs the tag
tests with a bound watchdog that stops the run after 1,000 cycles with
neither a read nor an accepted tracker write. The longest such stretch in a
passing run is 49 cycles.

M30 resets ``dat_rsp_ue_d4`` to 1, which reports an uncorrectable data error
in the first cycle after reset with no read behind it. The data testbench
checked error events only with responses. ``test-data-events`` runs the data
tests with a bound monitor that fails any error event without a read
response in the same cycle.

M13 changes the value that ``kl_repl_epoch`` clamps an epoch size above 16
to. The register block refuses such a write with ``PSLVERR``, so the branch
can never be taken in the block. The row was first accepted as equivalent.
Since the escape values are registered from the clamp of the incoming size,
which the mutant leaves alone, ``repl-w16-epoch-high`` (size 20) kills it,
and the proof below is kept for the block. ``dv/mutants/proofs/epoch_range.sby``
proves with PDR, without a depth bound, that ``cfg_epoch_log2`` of
``kl_regs`` stays within 10 to 16 for every APB sequence that keeps to the
protocol. You can check that the proof can fail by narrowing the bound to
15, which gives a counterexample.

M29 changes the reset value of ``snp_err_way``. The field is written to 0 on
every clock after reset, and the error log takes it only with
``snp_err_valid``, which resets low. No port can see the change, and no test
can check it, so the row is waived.

The removed M06 changed the padding of the protocol error syndrome of the
snoop engine and survived. ``test-trk-error-log`` was written for it. It
runs the tracker protocol test with a bound monitor that checks each logged
stray ``SNP_RESP`` against the error log format of the interface (kind 3 in
bits 3 to 0, core in bits 7 to 4, set, way and line 0). The RTL of the first
draw failed that test, and the snoop engine was changed to the interface
format, which removed the drawn line.

Line and branch coverage
------------------------

``make coverage`` measures line and branch coverage of the RTL in Verilator.
It builds each testbench once with coverage on, runs the tests of that
testbench on the build, merges the data of every run that passed with
``verilator_coverage``, and reads the figures per unit and in total with
``lcov``. The report goes to ``coverage/report.txt`` of the build folder,
and the merged data to ``coverage/merge``, where ``lines.info`` can be given
to ``genhtml`` for annotated sources.

.. code-block:: sh

   make -j2 coverage                      # build, run, merge and report
   make -j2 coverage COV_TOP="top-1x64x8x4 top-2x64x8x4"
   make coverage-report                   # report the last runs again

A line is a source line inside a block that Verilator instruments: the
statements of an ``always`` block and of each arm of an ``if`` or ``case``.
Continuous assignments have no block and are not counted, so a file of
assignments alone (``kl_pipe_way``, ``kl_lib_secded_enc``,
``kl_lib_secded_dec`` and the macro wrappers) has no figures. A branch is
each outcome of an ``if`` and of a conditional operator inside a block. A
line or branch counts as covered when any run reaches it in any instance of
its module, whatever the parameters of the build.

The target fails when the total of lines or of branches is below 90%, when a
build or a run fails (the data of such a run is left out, and the figures of
the others are still reported), when an RTL file with an ``always`` block
has no data, and when a merge or a summary cannot be read. A build is made
again only when a source, the exclusion file or the coverage rules are newer
than its binary. The generated C++ is compiled with ``-O1`` for the
evaluation code and ``-O0`` for the rest, to shorten the builds. On the
tracker testbench without instrumentation this halved the build time against
Verilator's default, and the run was faster. It was not measured again with
coverage on.

Exclusions
~~~~~~~~~~

Exclusions stand in two files. ``dv/coverage/exclusions.vlt`` is a
Verilator configuration file that every coverage build reads, and each
``coverage_off`` line, or each group of them, must follow a comment that
gives the reason, or ``make coverage`` stops before building. The functions
of an included file keep their coverage points whatever that file says, so
such files are listed in ``dv/coverage/exclusions.txt``, one a line with its
reason after a tab, and the report leaves them out of the figures. The
report stops when a line there has no reason or names a file that does not
exist.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Excluded
     - Reason
   * - Every ``.sv`` and ``.svh`` file
     - The testbench, the checkers and the model are not RTL
   * - ``rtl/lib/sim``
     - Models of the PDK's SRAM macros for simulation
   * - ``kl_lib_ram_pick.vh``, ``kl_lib_ram_regfile_kinds.vh`` and
       ``kl_lib_secded_fn.vh`` (in ``exclusions.txt``), and lines 23 to 54
       of ``kl_lib_ram_sp.v``
     - Constant functions that run while the design elaborates, never in
       simulation. The line range must be checked when the wrapper changes

Runs
~~~~

A top-level build of ``kl_tb`` at one slice took 743 s, against about
180 s for the tracker testbench on the same loaded machine, and larger
builds take longer, so the run set is a subset chosen to stay near 20
minutes of two jobs:

* the unit testbenches at their default parameters with the tests that
  their ``test-`` targets held when the set was written, and the RAM
  wrappers at the sizes of ``vl-lib`` (58 runs on 19 builds, listed in
  ``COV_UNIT_RUNS``). Testbenches and tests added later, such as the
  tracker stash testbench, are not in it yet;
* every top-level test at 1 slice, 64 sets, 8 ways and 4 cores
  (``COV_TOP=top-1x64x8x4``), apart from the known failures (31 runs on one
  build).

The top-level tests at other sizes (among them ``tb-random``, the 2-slice
races and stash tests, ``tb-backpressure``, ``tb-mem-error``, the 8-slice
and throughput tests and ``tb-loop-trace``), the pipeline tests at the big
and full builds, and the unit tests at other parameters are left out.
``COV_TOP`` names further top-level builds from ``COV_TOP_SIZES`` in
``dv/coverage/rules.mk`` when you have the time.

Results
~~~~~~~

``make -j2 coverage`` was run once at commit ``c6d48a6`` on a shared 8-core
machine at a load average near 45. It took 1,943 s of wall time and 2,090 s
of CPU time, 743 s of it in the wall time of the top-level build. 79 of the
89 runs passed. Ten top-level runs failed in the Verilator build and their
data is left out, so the target failed on them as well as on the branch
figure:

* ``tb-stash-slice``, ``tb-stash-poison`` and ``tb-stash-random-s1`` stop on
  ``a_stash_done_known`` of the stash formal checker, which failed the same
  way in the simulator at that commit and passes there since the checker
  follows the credited stash bus;
* ``tb-mnt-smoke``, ``tb-mnt-range-inflight`` and ``tb-mnt-late-victim``
  stop on the scoreboard ("probe of set 0 way 0 decided 2, expected 0
  because the way is invalid"), and ``tb-scrub-smoke``, ``tb-scrub-ecc``,
  ``tb-scrub-tag`` and ``tb-tag-lookup`` on their own checks of the error
  log, the lookup counter and the tag errors. These pass in the simulator,
  and the Verilator build starts every flop and RAM word from a random
  value, which the cause may lie in. It has not been found.

In that run the three include files were still listed in
``exclusions.vlt``, where they had no effect. They were then moved to
``exclusions.txt`` and the report step alone was run again on the data of
the same 79 runs, which gives the figures below. (``make coverage-report``
does the same for a run in which every test passed.)

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Lines
     - Branches
   * - Ingress, pipeline, QoS
     - 476 of 487 (97.7%)
     - 546 of 618 (88.3%)
   * - Tag array
     - 132 of 141 (93.6%)
     - 242 of 242 (100.0%)
   * - Data array
     - 184 of 194 (94.8%)
     - 210 of 262 (80.2%)
   * - Trackers
     - 946 of 1,089 (86.9%)
     - 1,307 of 1,724 (75.8%)
   * - Snoop engine
     - 93 of 93 (100.0%)
     - 160 of 160 (100.0%)
   * - Replacement
     - 181 of 184 (98.4%)
     - 261 of 298 (87.6%)
   * - Eviction buffer, AXI master
     - 169 of 169 (100.0%)
     - 289 of 296 (97.6%)
   * - Data out
     - 100 of 100 (100.0%)
     - 160 of 162 (98.8%)
   * - Stash
     - 367 of 367 (100.0%)
     - 410 of 559 (73.3%)
   * - Maintenance, scrub
     - 197 of 208 (94.7%)
     - 130 of 142 (91.5%)
   * - Fabric, hash
     - 85 of 85 (100.0%)
     - 269 of 280 (96.1%)
   * - Registers
     - 292 of 293 (99.7%)
     - 297 of 314 (94.6%)
   * - Library
     - 74 of 74 (100.0%)
     - 802 of 916 (87.6%)
   * - Total
     - 3,296 of 3,484 (94.6%)
     - 5,083 of 5,973 (85.1%)

Lines meet the 90% of the requirements and branches do not. The stash
unit, the trackers and the data array are furthest below, and the runs
left out above and the top-level tests outside the subset are among the
reasons. ``kl_slice`` and ``kl_llc`` hold no ``always`` block and so no
figures. Note that the line figure is the more generous one: a line counts
as covered when any block whose span holds it has run, and the span of an
``always`` block holds the lines of its inner branches, so a unit can reach
100% of lines (the stash unit) while a quarter of its branches was never
taken.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are counters that the environment keeps
and prints as ``[COVER]`` lines at the end of every top-level test, and
``must_cover()`` fails the test that the plan names when its point stays at
zero. None of them has a covergroup or a cover property: ``dv`` and ``rtl``
hold no covergroup, and their only cover property belongs to the formal
environment of the stash unit, which is not a point of the plan.
``make coverage`` lists every point of the plan's table with its count over
the top-level runs of the set. In the run above, 17 of the 19 named points
were reached. ``WB_STALE`` and ``snoop meets write-back buffer`` were not,
because ``tb-same-set-race``, the test that must reach them, runs at two
slices and is outside the subset. The point "an error flag at a core" has no
name of its own and is not listed.

Replacement target at the top level
-----------------------------------

``tb-loop-trace`` drives the nested-loop trace through ``kl_llc`` and checks
that the block misses exactly as often as the reference model. The block is
built with one slice of 256 sets and 16 ways and four cores, the slice that
the recipe describes, and the test fails on any other build. It reads the
same recipe as ``test-repl-target`` (``dv/tests/cases/nested_loop.recipe``),
which it finds by searching upward from the run folder. You can give another
recipe with ``+RECIPE=path``.

Core 0 reads each line of the trace with ``RD_SHARED`` in class 0. When the
data has arrived and the ``COMP_ACK`` has been sent, the core sends an
``EVICT`` for the line. The next read starts only when every core, the memory
model and every tracker of the slice are idle, so the block sees the trace one
access at a time and in the model's order. The core keeps no copy, so every
access reaches the cache. An ``EVICT`` changes no replacement state and
leaves the comparison undisturbed. Memory answers every burst after 12 cycles
to keep the run short.

The same trace runs from reset through two standalone ``kl_repl_model``
instances, one with set dueling and one with LRU in every set. The test
writes the recipe's epoch size to ``REG_EPOCH_LOG2`` before the first access
and gives both models the same size.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Seen in the block
     - Must equal
   * - ``SREG_MISSES`` of slice 0 after the trace
     - Misses of the pseudo-LIFO model
   * - Demand misses counted by the scoreboard
     - Misses of the pseudo-LIFO model
   * - ``SREG_HITS`` of slice 0 after the trace
     - Hits of the pseudo-LIFO model
   * - Rise of the scoreboard's demand misses over each access
     - 1 when the model misses and 0 when it hits
   * - Escape points in ``SREG_ESCAPE``
     - Escape points of the model
   * - Winner of class 0 in ``SREG_WINNERS``
     - Winner of class 0 in the model

The test also fails when fewer than eight epochs complete. It prints the
first ten accesses whose outcome differs from the model, with their index,
line and set, and a progress line every 10,000 accesses. The LRU count and
the ratio are printed for reference only, because ``test-repl-target`` checks
the ratio.

The whole trace takes about 50 seconds in the simulator, compilation
included, so the regression runs it unshortened. Its Verilator build
(``vl-tb-loop-trace``) gives the same counts and passes, but it takes about
14 minutes with coverage on.

.. list-table::
   :header-rows: 1
   :widths: 16 16 17 17 17 17

   * - Accesses
     - Cycles
     - Model misses
     - Block misses
     - LRU misses
     - Ratio
   * - 152,352
     - 5,383,743
     - 47,045
     - 47,045
     - 73,897
     - 0.637

``SREG_MISSES`` and the scoreboard both gave 47,045, and ``SREG_HITS`` gave
105,307. No access differed from the model, and the escape points ended at
7, 11 and 13 with P0 winning class 0 in both. With the model's epoch set one
step larger than the block's, the same run fails on every count, on the
escape points and on 22,790 single accesses.

Protocol-model tests
--------------------

Each counterexample of the protocol models (see Findings in the protocol
model guide) has a directed top-level test. All eight run on one slice of 64
sets and 8 ways with four cores, and the scoreboard checks every result,
message and data value as in every other test. Where a test needs a fixed
victim, class 1 is confined to way 0. Memory answers reads after 24 cycles
and writes after 48 (reads after 40 in ``tb-cex-victim-while-waiting`` and
after 8 in ``tb-cex-evb-window``) to keep each trial short.

A test keeps its own log of the probe events (admissions, re-entries,
results and retirements) and of the memory write responses, each with its
cycle. It reads from that log whether a trial reached its case, and it fails
when no trial did. Every trial uses a set that no earlier trial used, and
the cores give back their copies at the end of it, so that trials do not
disturb each other. A trial that has not settled after 5,000 cycles fails
the test and ends it, because a lost wake-up shows as exactly that.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Target
     - Stimulus
     - Case reached when
   * - ``tb-cex-chain-after-evict``
     - Core 0 holds X and sends ``EVICT`` X and a read of X. Core 1 reads X
       from 1 cycle before to 4 cycles after the ``EVICT``. In a second
       series core 2 reads X first, so that the ``EVICT`` chains and then
       finishes at its re-entry
     - Core 1's read gets ``CHAIN`` and the youngest tracker of X at its P1
       is the ``EVICT``
   * - ``tb-cex-two-chains``
     - Core 3 holds X in way 0. Core 0 misses to Y and evicts X, and cores 1
       and 2 read X and Y 1 to 4 cycles later, in both orders
     - The miss takes X as its victim and both reads get ``CHAIN`` while the
       fill is active
   * - ``tb-cex-victim-while-waiting``
     - Core 1 misses to X in class 1 and stores on the grant. Core 0 reads X
       in class 2 (ways 0 and 1) and core 2 misses to Y in class 1, 1 to 3
       cycles apart, in both orders
     - Core 2 takes X as its victim while core 0's read waits. The read must
       re-enter only after core 2's tracker retires
   * - ``tb-cex-evict-then-read``
     - Core 0 holds X in way 0. Core 1 misses to Y, and core 0 sends
       ``EVICT`` X and a read of X from 1 cycle before to 4 cycles after
     - The ``EVICT`` chains behind the fill that evicts X, and the read
       chains behind the ``EVICT``
   * - ``tb-cex-chain-window``
     - Core 1 reads X while core 0's read of X is served, first as a hit and
       then as a fill
     - ``CHAIN`` with core 0's tracker retiring 1 to 3 cycles after the P1
       of core 1's read
   * - ``tb-cex-evb-window``
     - X is dirty in the array and core 1's miss evicts it. Core 2 reads X
       around the write response
     - ``EVB_WAIT`` with the write response 1 to 3 cycles after the read's
       P1
   * - ``tb-cex-noway-window``
     - Misses of class 1, first with one owner of the way and then with two
       misses owning it in turn, and a late miss around the last owner's
       retirement
     - ``NO_WAY`` with the owner retiring 1 to 3 cycles after the late
       miss's P1
   * - ``tb-cex-finish-window``
     - Core 0 fills Y in class 1 and stores on the grant. Core 1 misses to Z
       in class 1 around the fill's finish write and retirement
     - ``NO_WAY``, or a miss that takes Y as its victim, with the fill
       retiring 0 to 3 cycles after core 1's acceptance

The four window tests sweep their distance cycle by cycle, from 0 to 4 (from
-1 to 4 in ``tb-cex-finish-window``). A trial issues the second request a
chosen number of cycles after the first, reads the distance that resulted
from the log, and corrects the offset of the next trial by the difference,
so every distance of the sweep is hit in one to four trials. The test fails
when a distance of the required range was never reached with the result
given above.

.. list-table:: Results with seed 1
   :header-rows: 1
   :widths: 40 20 40

   * - Target
     - Trials
     - Trials that reached the case
   * - ``tb-cex-chain-after-evict``
     - 12
     - 6, all in the second series
   * - ``tb-cex-two-chains``
     - 8
     - 8
   * - ``tb-cex-victim-while-waiting``
     - 6
     - 6
   * - ``tb-cex-evict-then-read``
     - 6
     - 5
   * - ``tb-cex-chain-window``
     - 12
     - 6
   * - ``tb-cex-evb-window``
     - 6
     - 3
   * - ``tb-cex-noway-window``
     - 12
     - 6
   * - ``tb-cex-finish-window``
     - 7
     - 4

Every target passes. In the first series of ``tb-cex-chain-after-evict`` the
``EVICT`` retires before the set interlock admits the next lookup of its set,
so core 1's read never meets it there. Only the second series, in which the
``EVICT`` waits in a chain, reaches the case. In ``tb-cex-evict-then-read``
the trial that sends the ``EVICT`` ahead of the miss has it hit, and the miss
then finds no way, so that trial is not counted. The window counts include only the trials inside the
required range.

Data-array error tests
----------------------

Two directed tests place SECDED errors in the data array of slice 0 and
check the outcomes that the specification gives under Errors and Error log.
Both run on one slice of 64 sets and 8 ways with four cores.

The errors are placed by ``kl_ded_injector`` (``dv/tests/kl_tests_ded.svh``).
The RAM tiles under the wrapper change with the build, and the test package
is compiled into every build, so the injector never names a macro. It waits
for the next array write to a chosen set (and way, when one is given) and
flips the chosen data bits in the code word that ``kl_data`` holds in its D1
register, one cycle before the write reaches the bank. The stored word then
holds the flipped bits. Word *w* of a line occupies bits 72\ *w* to
72\ *w* + 63 of the code word, with its eight check bits above them, and
the bank is ``set[1:0]``. The test draws the word and the bits from the
seed and prints them. An injection that sees no matching write within
20,000 cycles fails the test. Because the injector writes a register of the
design from the test package, the simulator warns that a path leaves the
package, once for every build.

The scoreboard is told about a dirty line that was corrupted on purpose
with ``corrupt_array(line, value)``. The corrupted value becomes the line's
value, so the write-back must carry it exactly. A clean line is not given to
it, because the model checks no data of an answer that has the error flag.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Target
     - Stimulus
     - Expected
   * - ``tb-ded-dirty-victim``
     - Core 0 takes X unique in class 6, stores to it and writes it back.
       Two data bits of one word are flipped as the write-back enters the
       array. Core 1 then reads other lines of X's set in class 6. After
       seven fills, class 6 is confined to X's way, so the eighth evicts X.
       Core 2 finally reads X again
     - Exactly one memory write during the refill. The line in memory
       differs from the value core 0 wrote in exactly the two flipped bits.
       The log holds ``ERR_DATA_UE`` with X's set, way and line, a nonzero
       syndrome and no overflow. The uncorrectable counter reads 1, the
       corrected counter 0, and interrupt status bit 2 is set. Core 2 gets
       the line from memory without the error flag, equal to what was
       written
   * - ``tb-ded-hit``
     - Core 0 fills Y with two bits of one word flipped and evicts it. Core
       1 reads Y, then core 2 reads it unique. After the log is cleared,
       core 0 fills Z with one bit flipped and evicts it, and core 1 reads Z
     - Both reads of Y hit and get ``DATA_E`` with the error flag. The
       cores stay in I and send ``COMP_ACK``, and core 2's read sends no
       snoop to core 1. The log holds ``ERR_DATA_UE`` with Y's set, way and
       line, with a count of 1 after the first read and 2 with overflow
       after the second. Z hits and comes back corrected and equal to
       memory, without the flag, and core 1 holds it in E. The log then
       holds ``ERR_DATA_CE`` with Z's set, way and line and a count of 1

Both tests pass with seed 1. The trackers name the line of every array
read, so the log carries the line address, and a tracker whose core-bound
data had an uncorrectable word rewrites the tag entry without its requester
before it retires. ``tb-mem-error`` also reads each slice's error record and
checks that its response code is the one the slice's memory model answered
(``SLVERR`` on even slices, ``DECERR`` on odd ones).

Stash port tests
----------------

The stash tests enable the device agent and check every burst against the
stash part of the model, beside the checks of every other test. Random
bursts are instances of ``kl_dev_burst``, drawn with ``randomize()`` before
the traffic starts, because the simulator draws about 100 objects a second.
Their named constraints keep the burst legal (``c_legal``), pick the ID,
line, length, start beat, hint, whole-line strobes and the gap before the
address (``c_id``, ``c_line``, ``c_len``, ``c_start``, ``c_hint``,
``c_full``, ``c_gap``). A partial burst draws its strobes per beat, with
some beats all ones and some all zero. ``kl_dev_cfg`` holds the ready rates
of B and R (``c_ready``) and the longest stretch either is held low
(``c_hold``). The sequence ``kl_dev_seq`` feeds the agent and holds back a
burst that would write a line that another ID is writing with the same
hint, because such writes look alike where a slice admits them. Writes of
two IDs with different hints, and any number of reads, can be in flight on
one line together. The random tests send 30% of their bursts to the first
line of the pool (``c_hot``), and ``tb-stash-backpressure`` and
``tb-stash-mem-error`` half of them, so that IDs meet on it. A write there takes the hint from the parity of its
ID, so that two IDs of different parity can write the line at once. ``tb-stash-mem-error`` also draws
bursts on lines that only the device writes (``c_cold``).

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Target
     - Build
     - Stimulus and expected outcome
   * - ``tb-stash-flag``
     - 2, 64, 8, 4
     - Six trials. Cores hold A (one in M, one in E, or two in S). The
       device writes A whole and then one byte of F, with one ``AWID``,
       hinted in every other trial. Core 3 reads F until it sees the new
       byte, then reads A and must get the device's A. The cores that held A
       end in I
   * - ``tb-stash-partial``
     - 2, 64, 8, 4
     - Eight partial writes with random strobes to a line held in M, E or S,
       with and without the hint. The holders end in I, and the next reader
       gets the device's bytes over the holder's line
   * - ``tb-stash-poison``
     - 1, 64, 8, 4
     - A line is filled with two bits of one word flipped. A hinted write
       leaves one byte of that word: the device read answers ``SLVERR`` on
       that word's beat, and a core read gets the error flag and stays in I.
       A second line gets a write that covers exactly the bad word: both
       beats read ``OKAY`` and the core gets the merged line in E
   * - ``tb-stash-merge-fail``
     - 2, 64, 8, 4
     - Hinted partial writes to lines that memory reads with ``SLVERR``.
       Memory then holds the device's bytes over its old line and ``BRESP``
       is ``OKAY``. In two trials the memory write fails as well, memory is
       unchanged and ``BRESP`` is ``SLVERR``. A core read afterwards gets
       what memory holds
   * - ``tb-stash-bad-burst``
     - 2, 64, 8, 4
     - Writes that are FIXED, of size 4, of size 6 and a three-beat WRAP,
       and reads that are FIXED and of size 3. Each write gets ``SLVERR``,
       each read ``AxLEN`` + 1 beats of ``SLVERR`` with zero data, no slice
       looks anything up and memory is unchanged. A legal write afterwards
       completes
   * - ``tb-stash-noalloc``
     - 2, 64, 8, 4
     - Writes without the hint, whole and partial, to lines that are not
       resident: ``NOALLOC_MISS``, memory holds the device's bytes and the
       next core read misses. A second write without the hint to the now
       resident line hits, invalidates the holder and is seen by the next
       read
   * - ``tb-stash-one-way``
     - 1, 64, 16, 4
     - ``REG_STASH_CLASS`` is 5, its way mask holds way 14 and its quota is
       one tracker. Five hinted writes to one set each miss into way 14 and
       write the previous line back. Six more, one per ID, run under the
       quota of one. The first line comes back from memory
   * - ``tb-stash-race``
     - 2, 64, 8, 4
     - A partial write and a core ``RD_UNIQUE`` of one line, the write
       offered from 2 cycles before to 10 cycles after the read. Either
       order is legal: the core holds the merged line in E or nothing, and
       the next reader gets the merged line. The test fails unless both
       orders occur, because the device path to the slice is a few cycles
       longer than the core's
   * - ``tb-stash-random-s1`` to ``-s8``
     - 1, 64, 8, 4 and 2, 128, 16, 8 and 4, 64, 8, 16 and 8, 64, 16, 16
     - 200 random bursts over four IDs on the cores' shared lines and core
       0's own, beside random core traffic for 8,000 cycles. Line
       operations of two IDs, and of two slices where there are two, must
       be in flight at once. Two IDs must have writes of one line in the
       slices at once, and so must two reads of one line
   * - ``tb-stash-backpressure``
     - 2, 64, 8, 8
     - The random test with 100 bursts, B and R ready in a quarter of
       cycles and held low for up to 30 cycles, and memory withholding
       every ready and valid
   * - ``tb-stash-mem-error``
     - 4, 64, 8, 16
     - The random test with 4% of memory reads and writes answered
       ``SLVERR`` or ``DECERR`` and most bursts partial. Eight lines per
       slice are written by the device alone (``c_cold``), and memory
       answers every read of half of them with an error. About a quarter
       of the bursts read or write part of one such line, writes with or
       without the hint. At least one merge read must fail and one device
       read must see ``SLVERR``
   * - ``tb-stash-reset``
     - 2, 64, 8, 4
     - The random test, a reset with bursts outstanding, and a hinted write
       offered from inside the reset. The port must not be ready while
       ``rst_n`` is low or before the first credit pulse, must take the
       write in its first ready cycle, and the line must read back
   * - ``tb-stash-hol``, ``tb-stash-hol-s4``
     - 2, 64, 8, 4 and 4, 64, 8, 8
     - Slice 0 is held: ``REG_STASH_CLASS`` is 5 with a quota of one, and
       a core miss in class 5 waits 2,500 cycles for memory in slice 0.
       Four hinted writes of four IDs for slice 0 queue behind it. Then 24
       one-line bursts of eight other IDs (hinted and plain writes, whole
       and partial, and reads) go to the other slices, whose memory answers
       in 16 cycles. Every one of them must be answered before the miss in
       slice 0 completes, and the first write for slice 0 must not be
       answered before it
   * - ``tb-stash-throughput``
     - 8, 256, 16, 16
     - Two streams of 256 INCR bursts of whole lines with the hint over 16
       IDs, with no core traffic: bursts of 2 lines, then bursts of 2, 4
       and 8 lines in turn. Lines per cycle is counted from the first W
       beat to the last and must be at least 0.5, one beat per cycle, in
       both

Every stash test has a Verilator target (``vl-tb-stash-flag`` and so on)
in ``make tb-vl``. Of these, ``vl-tb-stash-slice`` was built and run, and it
passes. The others were run in the simulator only.

The model's own stash cases run in ``test-model`` as the case ``stash``. A
clean flow of a hinted write over a line held in M, a partial miss, two
reads and a core read passes, and nine planted faults are each reported: a
next operation issued before the previous one was performed, an early or
wrong ``BRESP``, a missing snoop, stale or misflagged read data, stale data
to a core, a wrong class and reads answered out of order. A second flow
(a write without the hint, a failed merge read, a FIXED burst and an
operation with no strobes) passes, and four faults planted there are
reported. A third flow has two IDs write one line, one with the hint and
one without, and then two reads of the line served around a write in the
other order than their bursts were accepted. It passes with one swap of
read results, and three faults planted there are reported: the plain write
admitted with the hinted opcode, one result returned for both reads, and a
value that neither read had.

.. list-table:: Stash test results
   :header-rows: 1
   :widths: 28 10 12 50

   * - Target
     - Seed
     - Run time
     - Result
   * - ``tb-stash-flag``
     - 101
     - 10 s
     - passes, the flag seen after 2 or 3 polls
   * - ``tb-stash-partial``
     - 102
     - 7 s
     - passes
   * - ``tb-stash-poison``
     - 103
     - 8 s
     - passes, both beats of the poisoned line ``SLVERR``
   * - ``tb-stash-merge-fail``
     - 104
     - 8 s
     - passes, two ``BRESP`` of ``SLVERR`` where the write failed too
   * - ``tb-stash-bad-burst``
     - 105
     - 4 s
     - passes
   * - ``tb-stash-noalloc``
     - 106
     - 6 s
     - passes
   * - ``tb-stash-one-way``
     - 107
     - 9 s
     - passes
   * - ``tb-stash-race``
     - 108
     - 7 s
     - passes, the write first up to 5 cycles after the read and the read
       first from 6 cycles on
   * - ``tb-stash-backpressure``
     - 109
     - 82 s
     - passes, 327 line operations and 296 R beats checked
   * - ``tb-stash-reset``
     - 110
     - 48 s
     - passes
   * - ``tb-stash-random-s1``, ``-s2``, ``-s4``, ``-s8``
     - 111 to 114
     - 38 s, 53 s, 87 s, 115 s
     - pass, 677 to 747 line operations each. Writes admitted while another
       ID wrote their line: 11, 13, 9 and 10. Reads admitted while another
       read of their line was in the slices: 25, 8, 20 and 27. No read
       result was swapped
   * - ``tb-stash-mem-error``
     - 116
     - 97 s
     - passes, 50 bursts on the device-only lines, 17 failed merge
       reads, one ``BRESP`` and 22 R beats with ``SLVERR``
   * - ``tb-stash-hol``, ``tb-stash-hol-s4``
     - 117, 118
     - 24 s
     - pass: all 24 bursts for the other slices are answered while slice 0
       is held, the last 446 cycles (2 slices) and 187 cycles (4 slices)
       after they were sent
   * - ``tb-stash-throughput``
     - 115
     - 79 s
     - passes, 0.500 lines per cycle in both streams, ``WREADY`` never low
       while ``WVALID`` was high

Every target of the table was run again on the stash unit with the
credited operation bus, after the shared-line changes to the model and the
sequence, with the results shown and with the properties of ``kl_fv_stash``
bound into the top level. The run times of the random, backpressure, reset,
memory-error and held-slice tests were taken on the earlier unit, two
simulations at a time, and the others in earlier runs with three
simulations at a time. An earlier stash unit took the mixed stream at
0.458 lines per cycle, with ``WREADY`` low in 220 cycles, because only a few
IDs had lines in its buffer and each waited five cycles for the next line
after a completion. The shorter round trip of the present unit brought it
to 0.500.

Maintenance, scrub and error-log tests
--------------------------------------

These tests drive the maintenance registers through ``kl_mnt_seq``
(``dv/tests/kl_mnt_seq.svh``). The sequence writes the fields and the start,
and it predicts from the fields, its own busy state and the end of the sweep
whether the start must answer ``PSLVERR``. It tells the model of every
accepted start, enables only the done interrupt, and takes the first cycle in
which ``irq`` is high as the done cycle. After done it checks that
``REG_MNT_STATUS`` reads busy 0 and done 1 and that interrupt status bit 1
is set, then clears both and checks that ``irq`` falls.

The tests keep the probe log of the protocol-model tests for slice 0, which
tells them when a tracker retired and which lookups the maintenance
trackers made. Data errors are placed by ``kl_ded_injector``, which writes a
register inside the data array of slice 0 by a hierarchical reference, as
described under Data-array error tests.

Tag errors are placed by ``kl_tag_fault`` (``dv/tb``), a module of the
testbench that flips one bit of a tag entry of slice 0 in the RAM macro
model, while nothing accesses the set, as a fault in place would. The test
asks for a flip through ``kl_tag_injector``, which names the set, the way and
the bit of the code word (data bits from 0, check bits above them). A stuck
bit is held at the inverse of its value when it sticks, and it is written
again at every falling clock edge, so that it survives the write of the
corrected entry. Requests pass as counters in ``kl_fault_if``, because
Verilator does not take an event through a virtual interface. A row of
a tag bank holds every way of one set, the bank is the set modulo 4 and the
row the set divided by 4, as in the tag unit testbench. The module reaches
the macros by hierarchical reference, and it covers builds of up to 256
sets, whose banks fit in one row of 32-word or 64-word macros. A flip that
finds no macro fails the test. A double-bit tag error drops a line without a
message, so the test tells the model with ``tag_lost(slice, set, way)`` once
the error is logged.

``make tb-mnt`` runs every test of the table.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Target
     - Stimulus
     - Expected
   * - ``tb-errlog-resp``
     - A fill answered ``DECERR``, then one answered ``SLVERR``. A dirty
       victim in a one-way class whose write is answered ``DECERR``, then
       ``SLVERR``. The log is cleared before each
     - ``ERR_MEM_RD`` and ``ERR_MEM_WR`` with the response code in syndrome
       bits 1 to 0, the set and line of the fill or victim, way 0, count 1
       and no overflow. The failed requester is not snooped afterwards
   * - ``tb-mnt-regs``
     - Register read-back, six starts with bad fields (the last of them a
       range whose last line is below its first), a set/way clean of an
       empty way, starts while a flush waits on held write responses, and a
       start with done left set
     - Fields read back with reserved bits 0, a control write without start
       is stored, refusals change nothing (the control word included), busy
       while the flush waits, a start clears done, 4 starts accepted and 8
       refused
   * - ``tb-mnt-sw-owned``
     - Core 0's miss owns way 0 of a one-way class for 300 cycles while a
       set/way clean-and-invalidate, then a clean, of that way is started.
       Core 0 stores on the grant
     - The operation looks the way up at least twice and acts only after
       the fill retires. Core 0 ends in I (S for the clean), and memory
       holds its store
   * - ``tb-mnt-range-inflight``
     - A set with a shared line, a line held M and a dirty line. A range
       clean-and-invalidate, then a clean, from a line whose miss is in
       flight (the first line of the range) to the dirty line (the last)
     - A maintenance lookup waits (``CHAIN`` or ``NO_WAY``) while the miss
       is active, and done comes after it retires. Memory holds every line's
       latest value. Every core ends in I (the M holders in S for the clean)
   * - ``tb-mnt-clean-m``
     - Range clean over a line held M, a dirty line and a line shared by two
       cores, a second clean, then a set/way clean of a line held M
     - ``SNP_SHARED`` to the M holder only, exactly two memory writes, both
       lines still hit, no write by the second clean, and an ``UPGRADE``
       from the old holder gets ``COMP``
   * - ``tb-mnt-inv-dirty``
     - Range invalidate over a line held M, a dirty line and a shared line,
       then a set/way invalidate of a dirty line
     - No memory write, every core in I, and every line reads back as memory
       held it before. Over the range invalidate ``SREG_LOOKUPS`` and
       ``SREG_SNOOPS`` rise by the lookups and snoops seen, the occupancy of
       class 0 falls by 3, and hits, misses, fills, evictions and
       write-backs do not move
   * - ``tb-mnt-all-random``
     - Random traffic from eight cores in four classes with all-lines
       clean-and-invalidate, clean and invalidate started during it
     - No scoreboard error, and core requests admitted in slice 0 during
       each operation
   * - ``tb-mnt-done-wait``
     - Six dirty lines flushed by a range clean-and-invalidate, then a clean,
       with memory holding every write response for 300 cycles after it has
       taken the writes
     - No done while responses are held. Done follows the last response
   * - ``tb-mnt-evb-victim``
     - A dirty line is evicted by a miss in a one-way class, and its write
       response is held. A set/way clean, then a clean-and-invalidate, of
       the way the fill now holds
     - No done for 300 cycles while the victim's write is unanswered, done
       after it, memory holds the victim
   * - ``tb-mnt-late-victim``, ``tb-mnt-late-victim-s2``
     - Four trials: a set/way clean and clean-and-invalidate of a line held E,
       and an all-lines clean and clean-and-invalidate. A dirty victim's write
       in slice 0 is held before the start. Once every line operation has
       retired, two more dirty lines are evicted, one per slice with two
       slices, and their writes held too. Then memory answers the first write
       alone
     - Done within 2,000 cycles of that answer while the later writes are
       still held, and the status reads done. Memory holds every victim. The
       distance from the answer to ``irq`` is printed
   * - ``tb-mnt-done-bound``
     - The trials of ``tb-mnt-late-victim``
     - ``irq`` high at most 5 cycles after the answer (see Completion bound
       below)
   * - ``tb-mnt-reset``
     - A start in the first cycle after reset, a reset while an all-lines
       flush has made eight lookups in slice 0, a start in the first cycle
       after that reset, and a core read in the first cycle after its first
       credit
     - Starts during the sweep answer ``PSLVERR`` and status reads 0. The
       first start after the sweep is accepted and completes. The read is
       sent in the cycle after the first credit and gets memory data
   * - ``tb-mnt-ded-flush``
     - Two data bits of one word flipped as a dirty line is written back,
       then a set/way clean-and-invalidate of it
     - One memory write, carrying the flipped bits unchanged. ``ERR_DATA_UE``
       with the line's set, way and line. A later read gets that data from
       memory without the error flag
   * - ``tb-scrub-ecc``
     - A clean line with a single-bit error and one with a double-bit error.
       Scrub with an interval of 3 for two and a half passes
     - At least 90% of scrub steps max(interval + 1, 6) cycles apart (6 at
       an interval of 3, because a step waits for the previous step's
       result) and none closer. One
       corrected error in all, an uncorrectable one per visit, the first
       record that of the line met first. ``SREG_LOOKUPS`` rises by the
       number of lookup results. A read then finds the corrected line clean
       and the bad line still flagged
   * - ``tb-scrub-tag``
     - Two clean lines, one with a flipped data bit and one with a flipped
       check bit in its tag entry, then two scrub passes at an interval of
       3. After that a dirty line, unheld, with two bits of its tag field
       flipped, and two more passes
     - Two ``ERR_TAG_CE``, the record naming the line met first (set, way,
       line, nonzero syndrome) with overflow, no ``ERR_TAG_HARD`` or
       ``ERR_TAG_UE``, and both lines hit afterwards with no further error.
       Then exactly one ``ERR_TAG_UE`` with its set and way, a nonzero
       syndrome and bit 7 set for the dirty entry, the occupancy of its
       class one lower, and a read that misses and gets memory's older copy
   * - ``tb-tag-lookup``
     - Core reads of clean, unheld lines: one with a flipped tag bit, one
       with a stuck tag bit, and one with two flipped bits in its tag field
     - A replay and then a hit for the single-bit error, ``ERR_TAG_CE`` with
       set, way and line, and no error on the next read. For the stuck bit
       one replay and a hit, ``ERR_TAG_CE`` recorded with overflow and one
       ``ERR_TAG_HARD``. For the double-bit error a miss, one ``ERR_TAG_UE``
       with a nonzero syndrome and bit 7 clear, and memory's data in E
   * - ``tb-scrub-owned``
     - A line with a single-bit error in way 0 of a one-way class, replaced
       by a miss whose fill takes 1,500 cycles, with scrub every cycle
     - Scrub meets the set while the fill owns the way, logs no error, and
       the fill's data survives
   * - ``tb-mnt-flush-cycles``
     - One slice of 256 sets and 16 ways filled: 2 ways per set held M by
       cores, 6 dirty in the array, 8 clean. A clean-and-invalidate of all
       lines, the same fill again, and a range of 16 times the slice's
       capacity over the same lines. Nothing else runs during the flushes,
       so the two start from the same state. ``tb-mnt-all-random`` checks
       that core requests are admitted during a flush
     - More than one line operation in flight at the peak, and the range no
       longer than the whole-slice walk. The cycles are printed, with those
       of one dirty line alone

The slice monitor reports each maintenance probe (``walk_*`` of
``kl_probe_if``). The first engine failed four of these tests:
a set/way operation completed without waiting for the fill that owned its
way, a range operation did not wait for a miss in flight to its line, under
traffic probes that met an owned way were never retried, and scrub steps
came 6 cycles apart at an interval of 3. The engine now waits for the owner,
and the specification now gives the scrub spacing as max(interval + 1, 6)
cycles. The results below are those of the fixed engine, before it was merged with
the stash path; the runs after that merge are under Results after the
stash merge below.

.. list-table:: Results with the seeds of ``dv/tests/rules.mk``
   :header-rows: 1
   :widths: 30 12 12 46

   * - Target
     - Result
     - Run time
     - Notes
   * - ``tb-errlog-resp``
     - passes
     - 12 s
     - Failed before the error-logging fixes: read ``DECERR`` logged as 2,
       write errors logged with syndrome 0
   * - ``tb-mnt-regs``
     - passes
     - 17 s
     -
   * - ``tb-mnt-sw-owned``
     - passes
     - 11 s
     -
   * - ``tb-mnt-range-inflight``
     - passes
     - 19 s
     -
   * - ``tb-mnt-clean-m``
     - passes
     - 12 s
     -
   * - ``tb-mnt-inv-dirty``
     - passes
     - 15 s
     -
   * - ``tb-mnt-all-random``
     - passes
     - 85 s
     - 329 core requests admitted in slice 0 during the first operation
   * - ``tb-mnt-done-wait``
     - passes
     - 14 s
     -
   * - ``tb-mnt-evb-victim``
     - passes
     - 14 s
     -
   * - ``tb-mnt-reset``
     - passes
     - 51 s
     -
   * - ``tb-mnt-ded-flush``
     - passes
     - 10 s
     -
   * - ``tb-scrub-ecc``
     - passes
     - 26 s
     -
   * - ``tb-scrub-owned``
     - passes
     - 14 s
     - Scrub met the set 6 times while the fill owned the way
   * - ``tb-mnt-flush-cycles``
     - passes
     - 57 s
     - See below

Run times are wall-clock times of the simulator with compilation, three
runs at a time on a shared machine. ``tb-mnt-flush-cycles`` took from 32
seconds to 3 minutes, depending on the load.

.. list-table:: Flush of one full slice (``make tb-mnt-flush-cycles``)
   :header-rows: 1
   :widths: 50 25 25

   * - Operation
     - Cycles
     - Line operations in flight at the peak
   * - Clean-and-invalidate of all lines (4,096 lines, 2,048 dirty, 512 of
       them held M by cores)
     - 25,876
     - 4
   * - Clean-and-invalidate of a range of 65,536 lines over the same filled
       slice
     - 25,876
     - 4
   * - Clean-and-invalidate of one dirty line alone
     - 164
     - 1

The whole slice takes 0.16 lines per cycle, against 671,744 cycles for
4,096 lines one at a time at the single-line figure. The range of 16 times
the slice's capacity takes exactly as long as the walk of all lines, because
a range larger than the slice is walked by set and way.

Results after the stash merge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the engine and scrub merged onto the stash path, every target of the
table passes again at the same seeds, with probe decisions from the slice
monitor, in 7 to 52 seconds each, and ``test-model-mnt`` passes. The flush
figures are unchanged (25,876 cycles for all lines and for the range, 164
for one line, 4 line operations at the peak). ``tb-mnt-all-random`` admitted
329, 422 and 363 core requests in slice 0 during its three operations, and
``tb-scrub-ecc`` saw 1,272 of 1,278 step gaps at exactly 6 cycles, none
shorter.

With the tag and completion tests added and the smoke tests under the
scoreboard, every target of the table and of the smoke tests passes at its
seed, ``tb-mnt-done-bound`` included, and ``test-model-mnt`` passes. The start of ``tb-mnt-reset`` in the first
cycle after reset is answered after wait states, which the specification
allows before the synchronized reset is released, and the APB property of
the formal proofs, bound into the test, allows them too. With the walker that forms its operation and next line in
registers, ``tb-mnt-flush-cycles`` measured 25,875 cycles for all lines and
for the range, and 163 for one dirty line, one cycle less than before, with
4 line operations at the peak. ``tb-mnt-all-random`` admitted 382, 382
and 340 core requests in slice 0 during its three operations. In
``tb-tag-lookup`` the reads over the single-bit error and over the stuck
bit each gave one ``REPLAY`` and then a hit, and the double-bit error a
miss. In both tag tests the double-bit error
was logged with a nonzero syndrome, with bit 7 set for the dirty entry of
``tb-scrub-tag`` and clear for the clean entry of ``tb-tag-lookup``. These
runs were made in the simulator. In the Verilator build of ``make coverage``
several maintenance and scrub tests fail, as the README's known issues list.
Among them, ``vl-tb-tag-lookup`` gives a ``REPLAY`` and a hit for the read
over a single-bit tag error, as in the simulator, but the slice also counts
one ``ERR_TAG_HARD``, and ``vl-tb-scrub-tag`` logs the two corrected errors
with set 0, way 0 and line 0. The cause, the Verilator build of the fault
module or the random start state of the flops in that build, has not been
found.

Completion bound
~~~~~~~~~~~~~~~~

The specification bounds done from both sides. A slice finishes a clean or a
clean-and-invalidate when its last line operation has retired and memory has
answered the write of every eviction-buffer entry in use at that moment, and
completion follows the last finish by at most 4 cycles. The model checks the
lower side at every done: every line in scope was reached, no line operation
is active, and memory has answered every write that the slice owed or had in
flight when its last line operation finished. A line operation finishes when
its tracker retires, or at the decision of a probe that acts on a line in
scope without a tracker. It does not check the upper
side, because the finish is set by tracker retirement and eviction-buffer
use, which the specification states inside the block and the ports do not
show.

``tb-mnt-late-victim`` and ``tb-mnt-done-bound`` build a case in which the
finish is a port event. The slice monitor shows the last retirement, the
only write owed at that moment is held, and every later write is held too.
The finish is then the cycle of the first write's response. The status flops
take their value at the clock edge that closes the cycle in which they are
set, so ``irq`` (done enabled alone) must be high at most 5 cycles after the
cycle of that response. The two targets run the same trials and checks,
except that only ``tb-mnt-done-bound`` fails on the 4-cycle bound.
``tb-mnt-late-victim`` prints the distance and fails when done waits for the
later writes.

.. list-table:: Results with seed 1
   :header-rows: 1
   :widths: 30 15 55

   * - Target
     - Result
     - Notes
   * - ``tb-mnt-late-victim``, ``tb-mnt-late-victim-s2``
     - passes
     - Done in every trial while both later writes were held, also with the
       later write of slice 1 held after that slice finished. M41 makes both
       fail in every trial
   * - ``tb-mnt-done-bound``
     - passes
     - ``irq`` high 5 cycles after the finishing response in all four
       trials, and status reads every 3 cycles first read done 7 cycles
       after it. Before the walker counted an entry free in the cycle of its
       free pulse and the top-level engine judged done on the finishes of
       the same cycle, ``irq`` came 7 cycles after it and the test failed

Maintenance smoke tests
~~~~~~~~~~~~~~~~~~~~~~~

These tests, written with the engine, check memory, the core models, the
registers and the error log themselves. They also run with the reference
model and the scoreboard, whose errors count in the verdict. They tell the
model of every accepted start and report done from the first cycle in which
``irq`` is high, as ``kl_mnt_seq`` does, and they clear interrupt status bit
1 before each start so that an old done is not taken for a new one.
``tb-scrub-smoke`` tells the model which line holds a double-bit error.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Target
     - Stimulus
     - Expected
   * - ``tb-mnt-smoke``, ``tb-mnt-smoke-s4``
     - Starts with op 0, scope 3, a way outside the build and a range ending
       below its start. Then a clean of all lines with one line held M, one
       dirty line and one line held E; a clean-and-invalidate of a range
       over them; a read of the flushed line; an invalidate by set/way of a
       dirty line; a clean by range of a line held M
     - Every bad start answers ``PSLVERR`` and leaves the status at 0.
       After the clean, memory holds the M and dirty data, and the holders
       are in S. Done sets interrupt status bit 1 and ``irq``, and both
       clear by W1C. After the flush the holders are in I and a read gets
       the flushed data from memory. After the invalidate memory keeps its
       older copy and a read returns it. The clean by range writes the M
       data and leaves the holder in S
   * - ``tb-scrub-smoke``
     - One line filled with one flipped data bit, one with two, then scrub
       at interval 0 over one full pass
     - One ``ERR_DATA_CE`` and at least one ``ERR_DATA_UE``, the first
       record naming the line met first. A later read of the corrected line
       logs nothing and returns memory's data; the other is still flagged
   * - ``tb-mnt-traffic``
     - Dirty-victim traffic from 8 cores over 2 slices, memory latency 40
       cycles; after 3,000 cycles a clean of all lines while traffic goes on
     - Done within 40,000 cycles of the start, no checker or watchdog
       firing
   * - ``tb-mnt-flush-slice``
     - 256 sets of 16 ways filled, every other line dirty and one in eight
       dirty lines kept M by its core, then a clean-and-invalidate of all
       lines
     - Memory holds every dirty value and every core holds its lines in I
       when done is read. The start-to-done cycle count is printed

All five pass with the scoreboard counted, at the seeds of
``dv/tests/rules.mk``. ``tb-mnt-flush-slice`` took 25,512 cycles from start
to done, as before.

``make test-mnt`` runs ``tb_kl_mnt``, the register block and ``kl_mnt``
with stand-ins for the slices that finish after 2 to 40 cycles, at three
build sizes. It checks the refusal of a start during the sweep, with a
reserved op or scope, a set, way or slice outside the build and a range
ending below its start; that refused starts store nothing and a write
without start stores op and scope; that busy reads 1 in the next transfer;
that a second start while busy is refused; that done comes only after the
slowest slice involved has finished and only those slices were started;
interrupt status bit 1; W1C of done; and a reset in mid-operation.

The bound checkers ``kl_chk_mnt``, ``kl_chk_mnt_walk``, ``kl_chk_aux_arb``
and ``kl_chk_scrub`` (``dv/checkers/kl_chk_mnt.sv``) run in every top-level
simulation. They check that a start is accepted only when it is not
refused, that busy never rises before the sweep ends, that done follows
every slice's finish, that the walker's retry queue cannot overflow and
that it finishes with nothing in flight, that the arbiter grants one source
that requests, with scrub last unless urgent, and that scrub runs one
tracker at a time.

Formal proofs
-------------

The formal proofs run in SymbiYosys on single units at small sizes. Each
proof reads the RTL with ``read_slang``, turns the asynchronous resets into
synchronous ones with ``async2sync`` and starts in reset. After that every
input of the unit is free, except for the assumptions of the proof's
environment module. The properties are written in checker modules
(``dv/formal/kl_fv_*.sv``) that are bound into the unit, both for the proof
and in every top-level test, so the same ``assert property`` is proved and
simulated. The formal front end takes a clocked ``assert property`` of one
expression only, without implications or sequences, so a property that
depends on history keeps that history in registers of its checker.

Running the proofs
~~~~~~~~~~~~~~~~~~

.. code-block:: sh

   make formal              # every proof, two at a time
   make formal-fifo-d5      # one proof

``make formal`` runs every proof with a limit of 300 seconds (the proof's
own ``timeout``, with a wall-clock guard of 330 seconds) and at most two at
a time (``FORMAL_JOBS``). The two stash proofs have 600 seconds (guard 630),
because they need about 100 seconds of processor time, of which more than
half goes into building the proof model, and on a loaded machine that took
over 150 seconds of wall time before the solver started. The log of a proof is
``build/formal/<name>.log`` and its work folder ``build/formal/<name>``.
The target prints one line per proof and a closing line
``N proved, N failed``, and it fails unless every proof ends in ``PASS``. A
failed assertion, an error, a time-out and an undecided proof are all
failures. A cover task passes only when every cover statement is reached.
``make formal`` is not part of the CI command yet.

Proofs
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 22 38 20

   * - Target
     - Unit and size
     - Properties
     - Method
   * - ``formal-fifo-d1``, ``-d2``, ``-d3``, ``-d5``, ``-d8``
     - ``kl_lib_fifo`` with 2-bit entries, depths 1, 2, 3, 5 and 8
     - Count, full, empty and the head agree with a reference queue, so no
       entry is lost, duplicated or reordered (``kl_fv_fifo``)
     - PDR, unbounded
   * - ``formal-arb-n2``, ``-n5``, ``-n16``
     - ``kl_lib_rr_arb`` with 2, 5 and 16 requesters
     - A requester that stays asserted is granted before N - 1 grants have
       gone to others (``kl_fv_rr_arb``). With N - 2 the proof fails, so
       the bound is exact
     - PDR, unbounded
   * - ``formal-fab-req-s1``, ``-s2``
     - ``kl_fab_req`` with 4 cores and 1 or 2 slices
     - The credits a core holds and its flits in the fabric never exceed
       ``CREDITS_REQ``, no credit is returned before the sweep has ended,
       the credit of a freed buffer is returned within 2 cycles, every flit
       reaches a slice exactly once and in the order sent, and a core's head
       is offered to one slice at a time (``kl_fv_fab_req``,
       ``kl_fv_credit``)
     - PDR, unbounded
   * - ``formal-fab-ursp-b1``, ``-b2``
     - ``kl_fab_ursp`` with 4 cores and 1 or 2 slices
     - As for REQ up, with ``CREDITS_URSP``, and in addition every flit
       reaches the slice it names, one flit of a core per cycle, and a
       waiting flit is delivered within 8 cycles (twice ``NUM_CORES``)
       (``kl_fv_fab_up``)
     - BMC, 15 cycles from reset
   * - ``formal-fab-udat-b1``, ``-b2``
     - ``kl_fab_udat`` with 4 cores and 1 or 2 slices
     - As for RSP up, with ``CREDITS_UDAT``. A core's flits are delivered
       within 16 cycles (four times ``NUM_CORES``) once a whole line of it
       waits, which 15 cycles cannot reach
     - BMC, 15 cycles from reset
   * - ``formal-apb``
     - ``kl_regs`` joined to one ``kl_sregs``, 1 slice, 64 sets, 8 ways,
       4 cores
     - ``apb_pready`` and ``apb_pslverr`` are low in reset,
       ``apb_pslverr`` comes only with ``apb_pready``, a global register
       answers with no wait state when ``kl_regs`` saw the setup phase out
       of its synchronized reset, and a slice window, or a transfer begun
       before the release, within 16 wait states (``kl_fv_apb``)
     - PDR, unbounded
   * - ``formal-stash-bmc``
     - ``kl_stash``, 1 slice, two IDs
     - A write line of an ID leaves for the slice only after the previous
       line of that ID is performed, a handle is reused only after its line
       is performed, and every line belongs to an accepted burst
       (``kl_fv_stash``)
     - BMC, 16 cycles from reset
   * - ``formal-stash-reach``
     - the same
     - Cover: a second line of one ID leaves for the slice, which shows that
       the bounded proof reaches the case it checks. It is first reached in
       cycle 14
     - Cover, 16 cycles

The last run of every proof, ``make formal`` two at a time on a shared
machine with a load average of 22 to 27, took these wall-clock times.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Target
     - Result
     - Run time
   * - ``formal-fifo-d1``, ``-d2``, ``-d3``, ``-d5``, ``-d8``
     - pass
     - 2, 2, 2, 6 and 23 s
   * - ``formal-arb-n2``, ``-n5``, ``-n16``
     - pass
     - 1, 1 and 7 s
   * - ``formal-fab-req-s1``, ``-s2``
     - pass
     - 68 and 118 s
   * - ``formal-fab-ursp-b1``, ``-b2``
     - pass
     - 31 and 25 s
   * - ``formal-fab-udat-b1``, ``-b2``
     - pass
     - 45 and 53 s
   * - ``formal-apb``
     - pass
     - 3 s
   * - ``formal-stash-bmc``
     - pass
     - 170 s
   * - ``formal-stash-reach``
     - pass, reached in cycle 14
     - 396 s

The whole run took 7 minutes 7 seconds. The two stash proofs were run again
on their own after the last change to the stash unit, at the same time as
each other, and the table gives those times.

Each proof was checked to be able to fail where that was in doubt: the
arbiter proof fails with a bound of N - 2, and the APB proof finds a slice
access with more than two wait states when asked to show none.

Environments
~~~~~~~~~~~~

Each proof starts in reset (``kl_fv_start`` or the start of its environment
module) and constrains only what the unit's users must keep to.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Proof
     - Assumptions
   * - FIFO
     - No push while full and no pop while empty, as the unit's checker
       ``kl_chk_lib_fifo`` demands of every user
   * - Arbiter
     - None
   * - REQ up
     - A core sends only while it holds a credit, by the credit rules of the
       specification (``kl_fv_core_env``). The sweep ends once and stays
       ended. Flit contents and slice readiness are free
   * - RSP up, DAT up
     - As for REQ up, and every flit names a slice of the build
       (``kl_fv_slice_env``). On DAT up a core sends beat 0 and then beat 1
       of a line with the same slice and tracker (``kl_fv_beat_env``), with
       any gap between them
   * - APB
     - The master keeps to APB: one setup cycle before every access phase,
       and select, address, direction and data held until ``apb_pready``.
       The sweep ends once. Maintenance status, counter events and error
       reports are free (``kl_fv_apb_env``)
   * - Stash
     - IDs 0 and 1, write bursts of one or two whole lines (INCR, size 5,
       line-aligned, every strobe set), each ID writing its own run of
       consecutive lines with the ID in address bit 14, AW and W held until
       taken, no reads, and a completion only for a write line that is in
       the slice, with ``OKAY`` or ``SLVERR`` (``kl_fv_stash_env``). The
       slice grants a credit for each free entry of its stash queue
       (``STQ_DEPTH``) after its sweep and drains the queue at any pace.
       Because no read burst is sent, the read path is replaced by an idle
       stand-in (``kl_fv_stash_rd_idle.sv``) that takes no burst and offers
       no line

Ownership at the core ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``kl_fv_own`` follows one line at the core ports of ``kl_llc`` with the
rules of the specification. A core holds the line in E or M from a
``DATA_E`` without the error flag, or a ``COMP`` for an ``UPGRADE`` of the
line, until it sends any request for the line or answers a snoop of it. It
checks that:

* no two cores hold the line in E or M at once
* ``DATA_S`` is sent only while no other core holds the line in E or M
* a core has at most one snoop of the line outstanding
* no snoop of the line reaches a core that owes the ``COMP_ACK`` of its
  answer

A line is picked by the first request of one core after reset. Every
top-level test binds four of these checkers, one for the first line
requested by each of cores 0 to 3. The checker never reports a holder that
the block could not know of, because a core that drops a line silently
still counts as a holder until it sends a request or answers a snoop.

These properties are not proved. At the smallest build (1 slice, 64 sets,
8 ways, 4 cores) the formal front end alone takes 310 seconds to read and
flatten ``kl_llc`` into 153,512 cells with 146 memories, before any solver
starts, so no proof of the block fits the five-minute limit. The unit
proofs above cover the parts of the port that can be proved alone.

Simulation of the properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/kl_fv_bind.sv`` binds the checkers into every top-level test
through ``kl_tb.f``: ``kl_fv_fifo`` into every ``kl_lib_fifo``,
``kl_fv_rr_arb`` into every ``kl_lib_rr_arb``, ``kl_fv_fab_req`` into
``kl_fab_req`` and ``kl_fv_fab_up`` into ``kl_fab_ursp`` and ``kl_fab_udat``,
comparing whole flits and with delivery bounds of twice and four times
``NUM_CORES``, ``kl_fv_apb`` into ``kl_regs``,
``kl_fv_own`` four times into ``kl_llc``, and ``kl_fv_stash_map`` into
``kl_stash``. The last one tells which ID each write line belongs to from
the accepted AW bursts and their line ranges, and passes it to the same
``kl_fv_stash`` that the proof uses. Where write bursts of two IDs cover
the same line at the same time, the line does not tell its ID, so the
per-ID check is skipped for that line and only its handle is followed.
``tb-stash-random-s2`` has such lines. The environment
modules are not bound in simulation, because there the testbench models
are the environment.

What is not proved
~~~~~~~~~~~~~~~~~~

* Ownership and data of a line at the core ports (see above), the directory
  invariants and the dirty-data invariant. They are checked only by the
  scoreboard, ``kl_fv_own`` and the protocol models.
* The stash order beyond 16 cycles from reset. PDR did not finish in 300
  seconds and BMC did not finish a 17th cycle in that time (both tried
  before the stash bus was credited), so the proof
  covers the first lines of both IDs and the first second line of one ID
  (from cycle 14), and nothing later.
* Bits of the data that the proofs do not compare. The FIFO proofs use
  2-bit entries, and the fabric proofs compare the low four bits of each
  flit (the opcode and one bit of the request ID on REQ up, the opcode or
  beat and the slice on RSP up and DAT up). Simulation compares whole
  entries and flits.
* The fabric proofs of RSP up and DAT up make the constant ``x`` bits
  that the formal front end leaves in ``kl_lib_ffs`` with four requesters
  free inputs, because the AIGER format has no ``x``. This allows more behaviour than the RTL has, so a
  pass still holds for the RTL.
* RSP up and DAT up beyond 15 cycles from reset. PDR did not finish in 300
  seconds on either, and BMC did not finish a 17th cycle. Within 15 cycles
  the DAT up delivery bound cannot be reached, so it is checked in
  simulation only.
* The down channels of the fabric, the slice units, the ingress
  arbitration with its age count and the tracker retirement bound.
* The APB proof joins ``kl_sregs`` to ``kl_regs`` directly, without the
  slice's reset synchronizer, and with one slice.
