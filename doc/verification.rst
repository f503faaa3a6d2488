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
retirement on a probe interface. The environment ``kl_env`` owns these
models:

* a core model (``kl_core_model``) per core port, with a MESI state and a
  copy of every line, a write-back buffer and its requests by request ID
* a memory model (``kl_mem_model``), one AXI4 slave per slice over one
  backing store, in which a line never written reads as
  ``kl_mem_init(line)``
* an APB master (``kl_apb_agent``) and the stash port's AXI4 master
  (``kl_dev_agent``), which only the stash tests enable
* a probe monitor per slice (``kl_probe_mon``), which passes the probe
  events to the scoreboard, and a throughput monitor (``kl_perf_mon``)
* the cover collector ``kl_cov``, which samples the covergroups of the
  test plan once per cycle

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
(``writeback_on_store``). It can also delay a share of its snoop answers
(``snoop_delay_pct``, up to ``snoop_delay_max`` cycles) or hold the answer
for one line (``snoop_hold``).

A core sends ``ATOMIC`` in any state of its line, from its sequence or from
a test (``issue_atomic``). It answers ``AT_GO`` with one ``AT_DATA`` after a
drawn delay (``at_delay_pct`` of them late, by up to ``at_delay_max``
cycles), to which a test can add cycles for every atomic (``at_hold``) or
for one line (``at_hold_line``). The ``AT_DATA`` joins DAT up behind any
line already queued, so it never splits two beats. The atomic ends once its
``DATA_AT`` has arrived and its ``AT_DATA`` has left, in either order, and
no ``COMP_ACK`` follows. A test can also send an ``AT_DATA`` with the slice
and tracker of its choice (``inject_at_data``), which the scoreboard then
expects the block to drop. For ``CAS`` a core takes the compare value from
the copy it holds or the last value it saw of the line in ``at_seen_pct`` of
the draws, so that random traffic reaches matches. The core model fails an
``AT_DATA`` that leaves more than ``L_core`` cycles after its ``AT_GO``, so
a test that holds ``AT_DATA`` back must raise the core limit it gives the
scoreboard (``set_env_limits``).

A core holds at most ``max_outstanding`` requests (8 by default), queued or
sent, and never more than its 32 request IDs. With ``max_outstanding`` at 32
and a stream sequence, 15 cores keep up to 480 misses in flight, which is
enough to hold a class at a quota of 56 trackers in each of 8 slices.

After reset a core returns its initial SNP down, RSP down and DAT down
credits (4, 4 and 8 unless the test changes them, at most 15), one pulse per
cycle on each channel from cycle 3, as the specification's Credits section
requires. It then returns one credit per flit it takes, each after the delay
its delay sequence draws.
The core model itself reports a response or beat for a request ID that is
not outstanding, ``COMP`` for a line that a snoop has already invalidated,
``DATA_S`` for ``RD_UNIQUE`` or ``UPGRADE``, a second beat without a first,
and two beats of one line that disagree on the error flag.

Memory model
~~~~~~~~~~~~

A read returns its two beats ``rd_latency`` cycles after its address is
accepted (128 by default), and a write is answered ``wr_latency`` cycles
after its last beat. A test can add a drawn spread to either
(``rd_jitter``, ``wr_jitter``), return reads in the order they fall due
rather than in address order (``rd_reorder``) and hold back the read data
of chosen lines (``hold_r_line``). The model fails a read of a line while a
write of it is outstanding, and a write while a read or another write of it
is outstanding. After every handshake the channel's ready or valid is
withheld for the wait that the port's sequence draws. A burst that is not
one line (length 1, size 5, INCR, line-aligned) is an error. A test can hold
back the write responses of chosen lines (``hold_b_line``), and responses of
other lines pass them, which AXI allows because every write of a slice has
its own ID. Errors are injected by line (``rd_err_line``, ``wr_err_line``)
or drawn per burst as ``SLVERR`` or ``DECERR``. A failed read returns random
data. A failed write leaves the backing store unchanged, so memory keeps its
older copy of the line.

A test can limit the line rate of the memory as a whole with
``env.mem_shared_limit(rate, depth)``, where *rate* is in 1/256 of a line
per cycle. Every read burst from its address and every write burst from its
last beat then joins one queue shared by all slices' ports. The queue
serves one line every 256/*rate* cycles, and the burst's latency counts from
the end of its service, so an unloaded read takes ``rd_latency`` plus one
service time. While *depth* lines wait for service, every port holds
``ARREADY`` and ``AWREADY`` low. A port whose address arrives in the same
cycle as another port's can still take it, so the queue can exceed *depth*
by up to one line per slice. A *rate* of 0 turns the limit off, which is
the default, so the other tests keep their timing.

Stimulus
~~~~~~~~

Every random choice comes from a sequence object with named constraints:
``kl_core_seq`` for the request mix, stores, line pool, class and spacing of
each core, ``kl_delay_seq`` for credit delays, ``kl_axi_seq`` for memory
waits (0 to 4 cycles) and errors, and ``kl_dev_burst`` with ``kl_dev_cfg``
for stash bursts and the B and R ready rates. ``kl_core_seq`` sends
``ATOMIC`` from every line state with weight ``w_atomic`` (1 against 4 for
``RD_SHARED``, and 0 in the stream sequence of the throughput tests), with a
func, a size and an aligned offset drawn per item, and operands at a sign or
carry boundary in ``at_edge_pct`` of the draws. ``at_bad_func_pct`` and
``at_misalign_pct`` draw undefined funcs and misaligned offsets. The plusarg
``+AT_WEIGHT=n`` sets the weight in the random and stress tests. Line *i*
of a pool lies in
slice *i* mod ``NUM_SLICES``, so a pool covers every slice evenly. A
sequence draws a batch of 64 items with one ``randomize()`` call, because
the call is slow in the Verilator build, and a failed ``randomize()`` fails
the test. A test narrows the stimulus through the knobs that the
constraints read, or with a subclass that replaces a named constraint.
``kl_mbw_seq`` draws regulator settings with ``$urandom``: ``EN`` in half of
the draws, ``RATE`` from 1 to 7 in a tenth of them, from 8 to 63 in three
tenths and from 64 to 255 otherwise, and ``BURST`` from 0 to 3 in a quarter
of them and from 0 to 63 otherwise. ``RATE`` 0 is left out, because a class
at 1/256 of a line per cycle drains a queue of misses over tens of
thousands of cycles. In the Verilator build an inline constraint on a field that has a ``dist`` can
fail, so replace the named constraint instead. Adding an object to the
testbench changes the seeds of the objects made after it, and with them the
stimulus of a test on the same seed.

Watchdog and end of test
~~~~~~~~~~~~~~~~~~~~~~~~

The environment fails the test when nothing moves while a request, a burst
or a tracker is outstanding, for longer than the larger of
``watchdog_limit`` (20,000 cycles unless the test sets it) and the longest
own work of one tracker. That own work is taken from the limits given to
the scoreboard (see `Checks`_): a stash write whose memory read fails, or
twice ``T_own_at`` once an atomic has run, whichever is longer, plus two
grant waits ``T_mbw`` of the slowest class regulated in the run. A
regulator grant counts as a move. At the end of a test, random traffic
stops and the environment waits until every core is idle, every burst is
answered and every tracker has retired, for at least the scoreboard's
retirement bound. It then calls
``final_check``, checks that every core holds all the credits the block gave
it, compares the regulator counters of every slice with the model
(``mbw_expect_counters``), and adds up the errors. Before that, the tests built on the atomic test
base, and ``tb-at-stash``, ``tb-stash-ded-clean``,
``tb-cex-stash-refetch-own-way`` and ``tb-stash-ded-stuck``, clean every
line and compare the memory model's store with the model's value of every
line that changed during the test (``wind_up``). A reset in
mid-test starts a new scoreboard and clears the backing store, because the
block loses every line on reset. Errors of the replaced scoreboard still
count.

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
  response, and the entry reserved for a victim held in E or M that came
  back clean may still match at a P1 in the cycle of the victim-line release
* a way-mask write within 8 cycles of victim choice may or may not apply
* a quota lowered within 4 cycles of an admission is checked at its old
  value
* ``REPLAY`` is accepted at any time, because tag errors are injected
  outside the model's view, but a replayed lookup must not replay again
* a by-address maintenance lookup may wait as if it had no candidate when
  the tracker of its line retires in the same cycle, and a probe of an
  absent line may wait for that line's eviction-buffer write
* a maintenance done need not wait for the writes of dirty victims chosen
  in the last 7 cycles or of device writes whose tracker is still active,
  because the ports do not show when their data enters the eviction buffer
* a stash allocation may use any value of ``REG_STASH_CLASS`` held between
  the burst's acceptance and its admission, because the class is read when
  the operation is issued

A chained tracker may re-enter only after the youngest tracker it met at P1
that requested its line retires, or the tracker evicting its line when none
requested it, retires or releases its victim line. It must not re-enter while another tracker evicts its line
and has not yet released it. A tracker that saw ``NO_WAY``
waits for any tracker of its set to retire, and one that saw ``EVB_WAIT``
for the write of its line to be answered.

The model follows the victim-line release through the slice probe
``vic_gone``, which it samples before the admissions of each cycle. A
tracker whose bit is set at P1 is not compared on its victim line, and the
requests chained behind it for that line are woken when the bit rises, as at
a retirement, so that they then wait for the eviction-buffer write of the
line or miss. The bit must rise once, before the retirement, for every
tracker that allocated a way, and only after every holder of its victim has
answered the back-invalidation. It must stay set until the retirement.

Atomics
~~~~~~~

An atomic is performed in the model at its place in the chain of its line,
which the block shows by its ``DATA_AT`` or its retirement, whichever comes
first. Nothing else observes the line in between, because the tracker holds
the chain. By then every snoop must be answered, the fill must be in and the
``AT_DATA`` must have arrived, except that a failed fill answers at once.
The model's own implementation of the operation table (``kl_at_model.svh``)
then gives the old value and the new line, and the directory is left valid
with no core recorded, dirty when the operation wrote. The ``DATA_AT`` must
carry exactly the old value, zero-extended, and nothing else, or only zeros
with the error flag. The flag is expected for an undefined func or a
misaligned offset, a failed fill and an uncorrectable target word of a
dirty line. A tracker that retires before its ``DATA_AT`` reaches the core
leaves the expected answer in a list that ``final_check`` requires empty.

A test names an uncorrectable word with ``corrupt_array_word`` (dirty line)
or ``poison_array_word`` (clean line). An atomic or a partial stash write
that reads such a clean line must re-enter as a miss, which the probes show
as a re-entry of the same tracker, and the model then drops the way and
serves the request from memory's copy. An atomic's own work is held to
``T_own_at`` of the specification's Tracker retirement bound, and once an
atomic has been admitted the chain bound doubles it.

Refused writes
~~~~~~~~~~~~~~

The model follows the table of later reads after a refused write in the
specification's Memory master section. It keeps a set of lines whose write
memory refused. Such a line that is still in the array keeps its array copy,
and a read that hits must return it. When the slice probes show the line
leaving the array without a write, the model falls back to memory's older
copy, and a whole-line write answered ``OKAY`` takes the line off the set.
No check is loosened for these lines. A maintenance probe may wait on an
invalid way whose failed fill still owns it.

Regulator charges
~~~~~~~~~~~~~~~~~

The model decides every ask from the lookup result and the directory state
of the victim, by the charge table of the specification's Memory bandwidth
regulator section. A victim needs an eviction-buffer entry when the model's
directory holds it dirty, or exclusive with a core in its vector, at the
lookup.

==================================================  ======  ======
Result in the model                                  Read    Write
==================================================  ======  ======
``MISS`` of a core read, ``UPGRADE`` or ``ATOMIC``   1       victim
``MISS`` of a partial hinted device write            1       victim
``MISS`` of a whole-line hinted device write         0       victim
``NOALLOC_MISS`` of a device read                    1       0
``NOALLOC_MISS`` of a device write                   0       1
Any other result                                     0       0
==================================================  ======  ======

A result whose charge is 0 makes no ask. An atomic or partial write that
runs again as a miss gets a second ``MISS`` and so a second ask. Every ask
is charged to the tracker's class, which for a device operation must be a
value of ``REG_STASH_CLASS`` held between the burst's acceptance and the
admission. The model adds each ask to its predicted ``SREG_MBW_RD`` and
``SREG_MBW_WR`` of the slice and class (``sb.mbw_rd``, ``sb.mbw_wr``).

A grant seen at the probes must find its tracker with an ask that is not
yet granted, in the class and with the read and write lines that the model
expects. A tracker must not ask twice before its grant, nor retire with its
ask not granted. A device write without the hint that goes to memory is
performed only after its grant, and its memory write must not come before
it.

A write of 1 to ``SREG_CNT_CLEAR`` of a slice sets the prediction to the
asks of that slice still waiting for their grant. The slice can take the
clear up to 20 cycles before the APB write completes, so the counters may
also hold the charges of grants made in those 20 cycles. A reset starts a
new model, and with it a new prediction.

Checks
~~~~~~

===================  ==========================================================
Call                 Checked
===================  ==========================================================
``probe_admit``      The tracker is idle, the line hashes to the slice, and the
                     request is one its core sent, in order among that core's
                     requests to the slice. A general tracker goes to a class
                     only while the class holds fewer than its quota
``probe_result``     Kind, hit way, victim way, victim valid flag and victim
                     line
``probe_retire``     Every snoop was sent and answered with its data, the
                     answer was sent, and the ``COMP_ACK``, write-back data and
                     memory read arrived
``core_snoop``       The snoop is one the tracker owes and goes to no core that
                     owes a ``COMP_ACK`` for the line
``core_snoop_resp``  The answer matches the copy the core holds
``core_rsp_down``    The answer goes to the requester with its request ID, is
                     the one the directory calls for, and follows every snoop
                     response and the fill
``core_data_down``   As ``core_rsp_down``, and the line is the latest value.
                     The error flag is set after a failed memory read and on a
                     hit of a line that a test made uncorrectable
                     (``corrupt_array``), and clear otherwise
``core_data_up``     Write-back and snoop data are the latest value
``core_at_data``     The tracker sent ``AT_GO`` to this core and has no
                     operand yet, or the test injected the beat
``core_data_at``     The tracker's answer follows its snoops and fill, and
                     carries the model's old value and error flag
``core_store``       Only the exclusive holder stores
``mem_read``         A read is owed and no write of the line is in flight
``mem_write``        A write is owed, carries the latest value under its
                     strobes, no core holds the line dirty, and its ``AWID`` is
                     free. A device write that goes to memory has its grant
``mbw_grant``        The tracker has an ask with the class and charge of the
                     grant, and its grant is not yet made
``final_check``      Nothing is outstanding, memory holds the latest value of
                     every line that nobody holds dirty, every core copy is in
                     its line's vector, and the array copy of a line that no
                     core holds in M is its latest value
===================  ==========================================================

After every grant the model checks that at most one core holds the line in
E or M and that the core-valid vector covers every copy. ``WB_STALE`` to a
core whose dirty data no snoop took is reported as lost data.

Every tracker must retire within ``C * T_own`` cycles from its allocation (plus
the no-candidate wait after ``NO_WAY``) and ``T_own`` cycles from its last
lookup. Note that the specification's Tracker retirement bound also adds the
re-entry wait ``T_reent`` to each step of a chain. The scoreboard leaves it
out, because ``T_reent`` depends on the ingress take limit ``R``, which has no
stated bound, so its check is the tighter one. You give the limits of the
environment with ``set_env_limits(l_mem, l_core, l_cred)``, 256, 64 and 16
cycles by default. A test that makes a model slower than these gives its
new limit there, in the same place as the model setting, because the same
call also sets the bound of ``kl_chk_trk`` and the watchdog. For a tracker
of a class that was regulated in the run, the bound from its last lookup
grows by the specification's ``T_mbw`` = ``TRK_NUM`` * (2 *
ceil(256/(``RATE`` + 1)) + 20), with the largest value that the class's
settings have given in the run. The chain bound grows by ``C`` times the
largest ``T_mbw`` of any class, twice that once an atomic or a stash write
can run again as a miss, and the no-candidate wait by (5 + ``TRK_NUM`` - 1)
times it.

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
an R beat does not match, the model swaps results with another performed
read of the line. Each burst must have been accepted before the admission
whose result it takes, and both results must still match every beat that
their reads have returned. The other read can be one whose beats have
started, because the two operations of a WRAP burst on one line can reach
the slice in either order. The probe
shows core and request ID 0 for every device admission, and these fields
are not checked.

The model expects each lookup result to act as the specification's Stash
slave section gives it. A write that hits invalidates every core in the
vector and merges the device's bytes over the latest value. A hinted write
that misses chooses its victim in the class of ``REG_STASH_CLASS`` and
merges a partial line over its memory read. If that read fails, the way
returns to invalid and the device's bytes go to memory with their own
strobes. A write without the hint that misses is one memory write, and a
read that hits snoops an E or M holder with ``SNP_SHARED``.

``BRESP`` follows every operation of its burst, in acceptance order per
``AWID``, and is ``SLVERR`` for a refused burst or a failed memory write of
the merge path. R beats come in acceptance order over every ID, with
``SLVERR`` for a beat that holds a poisoned word (``stash.mark_ue``) or a
failed memory read, and zero data for a refused burst.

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

Regulator checker
~~~~~~~~~~~~~~~~~

The bucket checker ``kl_mbw_checker`` runs in every test and recomputes the
balance of every class in every slice, cycle by cycle, as the
specification's Balance section gives it. It reads the grants from the
probes (``mbw_gnt_valid``, ``mbw_gnt_cls``, ``mbw_gnt_rd``, ``mbw_gnt_wr``
and ``mbw_gnt_trk``) and takes each grant's charge from the model. It
watches the APB bus itself, so a write of ``REG_MBW`` from any test thread
counts, and uses its settings from the second cycle after the write's
access phase completes. After reset every class has the reset settings and
a full balance of 16,384. The cap clamps the balance only at an update, so in
the first cycle of a smaller ``BURST``, or of ``EN`` set after a larger cap,
the balance charged is still the one held under the old settings.

=========================  ==================================================
Check                      Fails when
=========================  ==================================================
Allow                      ``mbw_allow`` of a slice differs from the
                           recomputed allow bits (``EN`` clear or balance 0
                           or more)
Grant                      A grant goes to a class that is not allowed, to a
                           tracker with no ask in the model, or with a class
                           or charge other than the model's
Balance                    A recomputed balance leaves -512 to ``CAP``
Window                     A slice charges a regulated class more than
                           ``BURST`` + 3 + *n* (``RATE`` + 1)/256 lines in
                           some window of *n* cycles since the class's
                           settings last changed
Memory read                An ``AR`` handshake at a slice's memory port
                           finds no read grant of its ``ARID`` since that
                           tracker's last ``AR``, or a read grant has no
                           ``AR`` at the end of the test
Held cycles                ``SREG_MBW_HELD`` at the end of the test lies
                           outside the count of cycles in which the class was
                           not allowed and had an ask in the model. For the
                           high end an ask granted in the cycle before also
                           counts, and for the low end only asks made at
                           least 16 cycles earlier
=========================  ==================================================

The window check does not use the balances. It keeps, per slice and class,
256 times the lines charged so far less the cycle count times (``RATE`` +
1), and fails when that value rises more than 256 * (``BURST`` + 3) above
its lowest value since the settings changed. This covers every window at
once.

Set ``env.mbw_checker_on`` to 0 to turn the checks off. Grants still reach
the model, so the charge and counter checks of the model keep working.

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

The tracker checkers hold the properties of the tracker proofs (see
Formal proofs) with looser limits. ``kl_fv_entry`` is bound into every
``kl_trk_entry`` and checks its 35 input rules as one property, and a busy
bound of 5,825 cycles worked from limits of 64 cycles for a grant, 256 for
memory, 128 for a core, 64 for the pipeline result and for the internal
data paths, 1,024 for a wake-up and 4 retries. A busy period in which the
testbench exceeds one of these limits is not held to the bound.
``tb-random`` holds a tracker busy for at most 399 cycles. Rules 8 and 9
check the pairing of lookup result and action that the entry relies on. A
device read that does not hit starts no snoop, and a ``MISS`` comes
exactly with a fill. ``kl_fv_chain`` and ``kl_fv_wake`` are bound into
``kl_trk_chain``. The first checks pool bookkeeping, the compare result
against a model of every line's chain and the class open flags. The second
checks that re-entries are offered oldest first and that a ready tracker
re-enters within 1,024 cycles while the ingress takes every offer within
16.

``kl_chk_trk`` fails any tracker that stays active for longer than the
specification's retirement bound, ``C * (T_own + T_reent)`` plus the
no-candidate wait ``(5 + TRK_NUM - 1) * T_own``. Every cycle from
allocation to retirement counts, held cycles of the regulator included.
The checker works the bound out in every cycle from the limits that the
testbench gave the scoreboard, which reach it through the package
``kl_chk_limits_pkg``, and from the lowest ``RATE`` of any class regulated
since reset. For ``T_own`` it takes the longest own work that a tracker can
have: a partial stash write that runs twice with a failed memory read in
each run, or, once an atomic has been allocated in the slice, an atomic
that runs twice, each with two grant waits ``T_mbw``. The specification
gives no bound for the ingress take limit ``R``, so the checker measures
it: ``R`` is one more than the longest stretch since reset in which a
re-entry was offered and not taken. A unit testbench that sets no limits
gets 256, 64 and 16 cycles. Note that at these limits the bound works out
to 407,684 cycles for the smallest build when ``R`` is 1, so the check
bounds little in a short run, and the tight bounds are the scoreboard's and
that of ``kl_fv_entry``.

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
   make tb-stress           # the stress and corner tests
   make tb-vl               # every top-level test in Verilator

The log of a target is ``build/sim/<target>/run.log``. Add ``+VERBOSE`` to
print every message that crosses a port. A test prints ``TEST PASSED`` only
when no check of the scoreboard, a model, a monitor or the test has failed,
and ``TEST FAILED`` with the error count otherwise. ``make test`` fails on
any failure outside the known failures (``KNOWN_FAIL_TARGETS``), which it
reports apart. Every top-level test has a ``vl-`` target that builds it in
Verilator. A Verilator run starts every flop and RAM word from a random
value (``+verilator+rand+reset+2``, seeded by the run's seed), and
``tb-rand-init`` with its siblings ``-s1``, ``-s4`` and ``-s8`` give a
random start in the simulator at four seeds and sizes. Every testbench
enters reset through a falling edge of ``rst_n`` a quarter cycle after
time 0, so every asynchronous reset is taken before the first clock edge.
A register behind a reset synchronizer that starts at 0 still keeps its
random value until the first clock edge, because two-state simulation only
models the edge of an asynchronous reset. The check that judges outputs
during reset (``a_apb_reset_quiet``) therefore skips only the samples
before the block has taken its reset, and the RAM checkers, which have no
reset, skip only the first clock edge of the run.

Two constructs run in the simulator but not in the Verilator build. A
call that names a base class's task (``kl_test_mnt_base::run(env)``)
dispatches to the override there and recurses until the stack overflows,
so call ``super`` instead. A ``foreach`` over a queue reads the queue's size
again after every ``push_back`` in its body and never ends, so collect into
a second queue.

Top-level tests
---------------

The build and seed of every test stand in ``dv/tests/rules.mk``. Builds
are given here as slices, sets, ways and cores. The test plan maps every
function of the specification to the tests that check it.

Traffic and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~

``tb-smoke`` sends one read that misses and returns memory data in E, then
hits after an ``EVICT``, at 1, 64, 8, 4, at 8 slices (``-s8``) and at the
default build (``tb-smoke-default``). ``tb-random``, ``tb-random-s8`` and
``tb-random-s1`` send random requests and stores from every core in four
classes over crowded sets, and ``tb-random-default`` runs the same test at
the default build for 4,000 cycles. ``tb-rand-init`` starts every flop of
the block from a random value. ``tb-backpressure`` throttles every memory
channel and delays credits, with reads answered after 60 cycles and writes
after 150, so that reads meet lines still in the eviction buffer.
``tb-dirty-victims`` makes most victims dirty, and ``tb-reset-mid`` resets
the block under traffic and sends a read in the first cycle after the first
credit returns.

``tb-narrow-random``, ``tb-narrow-mask``, ``tb-mask-shrink`` and
``tb-quota-classes`` check the class tables: classes of one or two ways,
``NO_WAY``, a refused zero mask, lines outside a shrunk mask that keep
hitting while new fills stay inside it, every class at its tracker quota
and a quota lowered below the trackers a class holds. ``tb-dir-states``
reaches the directory states with the requester alone in the vector.
``tb-apb``, ``tb-apb-s8`` and ``tb-apb-reset`` read identification and
build parameters, write the class tables with their refusals, access
unmapped addresses and counters, and start maintenance and read the status
in the first cycle after reset.

Races and protocol-model counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb-same-set-race`` meets a miss whose only candidate is dirty or shared
with a ``WRITEBACK``, ``UPGRADE`` or read of that line 1 to 4 cycles later.
In ``tb-upgrade-race`` four cores upgrade one line 0 to 3 cycles apart, and
exactly one ``COMP`` is sent. ``tb-backinv-upgrade`` meets a
back-invalidation with an ``UPGRADE`` of the line from the same core, and
``tb-fill-error`` checks that a failed fill leaves the core in I so that the
next ``RD_UNIQUE`` snoops nobody.

Each counterexample of the protocol models (see the protocol model guide)
has a ``tb-cex-*`` test at 1, 64, 8, 4. These tests log the probe events
and read from the log whether a trial reached its case, such as a read
chained behind an ``EVICT``, or a miss that takes the line that a chained
read waits for. A test fails when no trial reached its case, and a trial
that has not settled after 5,000 cycles fails the test, because a lost
wake-up shows as exactly that. The four window tests sweep the distance
between two requests cycle by cycle and correct each trial's offset by the
distance that resulted. ``tb-cex-chain-window`` and ``tb-cex-noway-window``
must see the owner retire 1 to 3 cycles after the later lookup's P1,
``tb-cex-evb-window`` the write response 1 to 3 cycles after it, and
``tb-cex-finish-window`` the fill retire 0 to 3 cycles after the later
acceptance. A test fails when a distance of its range was never reached.

Miss path
~~~~~~~~~

These tests run at 1, 64, 8, 4 unless given. ``tb-miss-fwd-victim`` lets a fill
reach its core while the write of its dirty victim waits for its response.
``tb-miss-retire-gap`` requests a line in the cycles right after its tracker
had its ``COMP_ACK``, while the directory write may still be queued, and the
request must see the new entry. ``tb-miss-backinv-retire`` back-invalidates a
line whose own tracker is retiring, and ``tb-miss-pool-full`` keeps every
general tracker in use while write-backs and maintenance progress on their
reserved pools. ``tb-miss-fwd-bound`` (2, 64, 8, 4) requires the first ``DATA``
beat of a fill at the core within 4 cycles of its first R beat.

``tb-slow-memory`` sets every memory model to answer a read 4,500 cycles
after its AR and gives 4,501 cycles as the memory limit. Core 0 reads a
line that is not cached, which must end in E with memory's data after the
tracker has been allocated for at least 4,500 cycles, with no assertion.
``tb-one-way-crowd`` and its seeds 2 and 3 give class 1 one way, and all
four cores in that class send reads, stores, write-backs and atomics to 12
lines of one set while memory answers in 1 to 220 cycles. Requests then
wait thousands of cycles for a way, and the tests fail when a lookup never
found ``NO_WAY`` or on any check of the scoreboard. Each prints the longest
time a tracker was allocated.

``tb-miss-fwd-gap`` (2, 64, 8, 4) sends the two R beats of a line 7 cycles
apart and requires the first ``DATA`` beat within 4 cycles of the second. In
``tb-miss-fwd-saturated`` (2, 128, 16, 16) core 0 misses 24 times while the
other 15 cores keep data out at least 90% busy, and fills that find it full
must still reach their core within ``T_out`` of the last R beat.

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

``tb-mem-error`` and ``tb-mem-error-s8`` answer 5% of memory bursts with
``SLVERR`` or ``DECERR`` under random traffic and check each slice's error
record. ``tb-ded-dirty-victim`` writes a dirty victim with a double-bit
error to memory exactly once with the flipped bits, and ``tb-ded-hit``
returns ``DATA_E`` with the error flag for a double-bit error and corrects a
single-bit one. ``tb-tag-lookup`` checks that a flipped tag bit gives one
``REPLAY`` and a hit, a stuck bit also ``ERR_TAG_HARD``, and a double-bit
error a miss and ``ERR_TAG_UE``. ``tb-errlog-resp``, ``tb-errlog-kinds`` and
``tb-proto-slice-id`` check every kind of error-log record, from memory
errors to unexpected core messages and a flit that names a slice outside the
build, also on beat 1 alone of a DAT up line.

Refused memory writes are checked against the later reads that the
specification gives for each source of the write. ``tb-clean-write-error``
(1, 64, 8, 4) and ``-s4`` (4, 64, 16, 8) clean, evict or flush a line while
memory answers ``SLVERR`` and read it before and after it leaves the array.
``tb-device-write-error`` and ``-s2`` refuse the writes of device writes.
``tb-mnt-mem-error`` (2, 64, 8, 8) and ``-s8`` run random traffic with
maintenance while memory refuses 4% of reads and 10% of writes.

Stash port
~~~~~~~~~~

The stash tests enable the device agent and check every burst against the
stash part of the model. ``tb-stash-slice`` sends one burst per slice flow,
and the directed tests cover a flag written after its data
(``tb-stash-flag``), partial merges (``tb-stash-partial``), poisoned words
(``tb-stash-poison``), failed merge reads (``tb-stash-merge-fail``), a
failed device read of a missing line (``tb-stash-read-fail``), refused
bursts (``tb-stash-bad-burst``), writes without the hint
(``tb-stash-noalloc``) and a one-way class with a quota of one
(``tb-stash-one-way``). ``tb-stash-race`` offers a partial write and a core
``RD_UNIQUE`` of one line from 2 cycles before to 10 after each other, and
both orders must occur. ``tb-stash-random-s1`` to ``-s8`` send 200 random
bursts over four IDs beside core traffic, with two IDs writing one line at
once, and ``tb-stash-backpressure``, ``tb-stash-mem-error`` (also ``-s2``)
and ``tb-stash-reset`` add slow B and R, memory errors and a reset. In
``tb-stash-hol`` and ``-s4`` slice 0 is held by a full quota, and 24 bursts
for the other slices must all be answered while it is held. ``make
tb-stash-flows`` runs the directed tests and the random ones at one and two
slices, shortest first.

Maintenance, scrub and error log
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests drive the maintenance registers through ``kl_mnt_seq``, which
predicts from the fields and its own busy state whether a start must answer
``PSLVERR``, takes the first cycle with ``irq`` high as done, and checks the
status and interrupt bits after it. ``tb-mnt-smoke`` and ``tb-mnt-regs``
check every operation, scope and refusal, and ``tb-mnt-inv-all`` runs an
all-lines invalidate with a counter read while a miss is in flight.
``tb-mnt-sw-owned`` and ``tb-mnt-range-inflight`` make an operation wait for
a miss that owns its way or line, ``tb-mnt-clean-m`` and
``tb-mnt-inv-dirty`` check the snoops and memory writes of a clean and an
invalidate, and ``tb-mnt-ded-flush`` flushes a double-bit error to memory
unchanged.

Done must wait for every write the flush owes (``tb-mnt-done-wait``,
``tb-mnt-evb-victim``) and for none of the victims evicted after the last
line operation retired (``tb-mnt-late-victim``). ``tb-mnt-done-bound``
requires ``irq`` at most 5 cycles after the response that finishes the
slice, the specification's 4 cycles plus the status flop.
``tb-mnt-all-random`` (8 cores), ``tb-mnt-all-random-c4`` (4 cores) and
``tb-mnt-traffic`` flush under traffic, and ``tb-mnt-traffic`` must finish
within 40,000 cycles. ``tb-mnt-reset`` refuses starts during the sweep, and
``tb-mnt-flush-slice`` and ``tb-mnt-flush-cycles`` flush one full slice of
256 sets and 16 ways. ``tb-scrub-smoke`` and ``tb-scrub-ecc`` require at
least 90% of scrub steps max(interval + 1, 6) cycles apart and none closer,
and ``tb-scrub-tag`` and ``tb-scrub-owned`` scrub tag errors and a way that
a fill owns. ``tb-mnt-flush-scrub`` flushes a slice of 512 lines once with
scrub off and once with scrub at interval 0. It fails when scrub takes a
tracker during the flush, when the flush keeps fewer than two line
operations in flight, or when scrub takes no tracker before or after the
flush.

Far atomics
~~~~~~~~~~~

Every random and stress test sends atomics, and ``AT_GO`` and ``DATA_AT``
are required cover points of every test whose random mix draws them. The
directed atomic tests run at 1, 64, 8, 4 unless given. ``tb-at-ops`` runs
every func at every size at the first and last aligned offsets of a word
and of a line, with old values and operands at the sign and carry
boundaries, operand bits above the size set, and ``CAS`` that matches and
that does not. It checks each
result against its own reading of the operation table and the worked
examples of the specification byte for byte. ``tb-at-lookup`` runs every
func at every size, at a drawn aligned offset, on a line no core holds,
held S by two cores, held M by another core, held by the requester, and on
a miss into an invalid way, over a clean victim and over a victim held M.
After each, no core may hold the line and a read from another core must
snoop nobody.

``tb-at-race`` sends ``WRITEBACK`` from 4 cycles before to 4 after an
atomic of the line, a miss that back-invalidates the atomic's line from 3
cycles before to 3 after, range clean, clean-and-invalidate and invalidate
and patrol scrub at interval 0 under atomics from every core.
``tb-at-stash`` (2 slices) meets atomics with whole and partial stash
writes and device reads, and ``tb-at-quota`` keeps 12 atomics against a quota of 2 and
shrinks the way mask while they wait. ``tb-at-reset`` resets the block with
atomics in flight and sends an atomic in the first cycle after the first
credit.

``tb-at-proto-error`` sends undefined funcs and misaligned offsets, on a hit
with a holder and on a miss, and checks the log (protocol kind 6).
``tb-at-ded-target`` and ``tb-at-ded-other`` place a double-bit error in a
dirty line, in the target word and in another word. ``tb-at-ded-clean`` and
``tb-stash-ded-clean`` place it in a clean line, held E by another core for
the atomic, and require the line fetched again with no error flag, the new
value read back and memory's copy intact after an eviction.
``tb-at-fill-error-late`` holds the ``AT_DATA`` 600 cycles past a fill that
memory refuses, while another core's atomic runs, and ``tb-at-stray`` sends
``AT_DATA`` from a core that no ``AT_GO`` asked, for an idle tracker, with
beat 1, and a second time from the requester. ``tb-at-data-twice`` and
``tb-at-data-beat1`` each send one such ``AT_DATA`` alone, to the tracker
that asked the core, and check the protocol log and the line.
``tb-cex-at-error-before-operand`` refuses the fill of an atomic at a memory
latency of 0 and holds its ``AT_DATA`` from 4 cycles before the error
``DATA_AT`` to 64 cycles after it, with a second ``ATOMIC`` to the line from
the same core queued behind it. Both must be answered and every tracker
must be idle at the end. ``tb-at-counters`` (2, 64, 8, 4) reads
``SREG_ATOMICS`` and ``SREG_ATOMIC_ERRORS`` of both slices after five
performed and three refused atomics on each and compares them with the
model's counts.
``tb-stash-poison`` now corrupts a dirty line, because a clean one is
fetched again.

Five tests make an atomic meet other work on its line in each order and read
the order from the probes. ``tb-at-backinv`` gives a class one way, lets
another core or the requester hold the line in M and answer snoops 40 cycles
late, and sends a miss that evicts the line from 3 cycles after the atomic
to 6 cycles before it. With the atomic first, the miss must see ``NO_WAY``
and then write the atomic's sum to memory. With the eviction first, the
atomic must be chained or wait for the buffer, miss, and return the holder's
data. ``tb-at-flush`` starts a range clean, invalidate and
clean-and-invalidate over a line whose atomic waits for its ``AT_DATA``, and
sends an atomic while such an operation waits for a late snoop answer from
an M holder. ``tb-at-scrub`` holds the ``AT_DATA`` of an atomic to a line
with a single-bit error while scrub runs at interval 0, and only the
atomic's own read may log the corrected error. ``tb-at-mask-keep`` sends
four atomics against a quota of two, shrinks the way mask while two of them
wait, and requires hits in the old ways outside the mask and misses inside
it. ``tb-at-stash-order`` meets atomics with plain, hinted, partial and
whole-line device writes and a device read, each order asserted through the
chain result, ``BRESP`` after the atomic's retirement and the merged line.
In ``tb-at-own-store`` a core that holds the line in E or M stores into it
in the cycle its ``ATOMIC`` leaves, before the atomic's own ``SNP_INV``
arrives, and the atomic must return the stored data.

``tb-at-upgrade`` and ``tb-at-evict`` send a request of another core from 24
cycles after an ``ADD`` to the line to 6 cycles before it, and both orders
must occur. In ``tb-at-upgrade`` the only S holder upgrades, answering
snoops at once and then 30 cycles late. Admitted first, the upgrade must get
``COMP`` and lose the line to the atomic from E. Admitted second, it must
have crossed the atomic's ``SNP_INV`` and get ``DATA_E`` with the sum. In
``tb-at-evict`` a core in E, or in S beside another core, evicts. Admitted
first, the ``EVICT`` spares its core the snoop. Admitted second, it must be
chained and its core must answer the snoop from I. Each trial ends with a
read that must hit and snoop nobody, and ``tb-at-evict`` also checks a
requester that evicts its own copy just before its atomic. With the RTL of
commit ``cf769e3``, ``make tb-at`` ran all 34 atomic tests, these two and
the four stash tests with their new memory image check included, and every
one passed. ``tb-at-upgrade`` reached 12 trials with the upgrade first and
26 with the atomic first, and ``tb-at-evict`` 6 with the ``EVICT`` first and
13 with the atomic first for each holder state.

Three findings have tests of their own, which also run in the coverage
set. ``tb-cex-at-error-before-operand`` lets memory refuse an
atomic's fill at its shortest latency while the core sends its ``AT_DATA``
1 to 64 cycles after the R beats. The core must answer the ``AT_GO`` also
when the error-flagged ``DATA_AT`` came first, a second atomic of the line
must then be performed with its own operand, and no tracker may be busy at
the end. ``tb-cex-at-refetch-own-way`` and ``tb-cex-stash-refetch-own-way``
give the requester's class a one-way mask over a clean line with a
double-bit error, so the re-run must take the way its tracker gave up.
``tb-at-ded-stuck`` and ``tb-stash-ded-stuck`` keep the fault in the way
across the fill, so the re-run finds it again and must end with the error
flag, or with the device's bytes in memory under their strobes.

Atomic checks
~~~~~~~~~~~~~

An atomic is checked at four levels. ``formal-atom-ops`` proves
``kl_atom`` against the reference ``kl_chk_atom_ref``, which the checker
``kl_chk_atom`` also binds into every simulation of the unit. The proof
takes the field, operands and order flip as the data array forms them
(aligned and trimmed to the size), and ``kl_chk_atom`` asserts that form in
every simulation that holds the data array. ``kl_fv_entry`` holds every tracker to the
rule that an atomic retires only after its ``AT_DATA`` and its one
``DATA_AT``. The reference model performs each atomic at its place in the
chain of its line with its own operation table (``kl_at_model.svh``), as
given under Atomics. The atomic runs of the message protocol model check
for lost updates, unexpected messages and deadlock with every core sending
atomics, and the protocol-model guide lists what they leave out.

``tb-at-latency`` (2, 64, 8, 4) measures atomics that hit a line no core
holds, with ``AT_DATA`` in the cycle after ``AT_GO``, from acceptance to the
first ``DATA_AT`` beat. ``tb-at-hotline`` (1, 64, 16, 16) and ``-s2``,
``-s4`` and ``-s8`` first run 6,000 cycles of atomics, reads, stores and
write-backs from 16 cores on four shared lines and one own line per core,
each own line alone in its set so that its write-backs can get ``WB_GO``.
Then every core keeps one ``ADD`` of 1 outstanding on one line, with a read
of one of four other lines of its set every fourth round. They count atomics over a 4,000-cycle
window and require the line to hold exactly the number of additions at the
end.

Stress and corner tests
~~~~~~~~~~~~~~~~~~~~~~~

A stress run mixes core traffic from every core, hinted and partial stash
writes and device reads, maintenance of every operation and scope, patrol
scrub, and writes of way masks, quotas and the stash class in mid-run.
Memory answers with a spread of latencies, reorders reads and applies
backpressure, and 30% of snoop answers are delayed. The run ends with a
drain and checks that every credit is back, every tracker has retired and
the device port is idle. ``+CYCLES=n`` sets the length.

``tb-stress-s1`` (1, 64, 8, 4, seed 101, 20,000 cycles), ``tb-stress-s2``
(2, 128, 16, 8, seed 102, 12,000), ``tb-stress-s4`` (4, 256, 8, 16, seed
103, 15,000) and ``tb-stress-s8`` (8, 64, 16, 16, seed 104, 10,000) run the
mix. ``tb-stress-s1-victim``, ``tb-stress-s4-chain`` and
``tb-stress-s8-chain`` keep three seeds that found faults, at 20,000
cycles each. ``tb-stress-reset`` (1, 64, 8, 4) resets the block during a
flush of all lines and sends a request in the first cycle after the reset.

The directed corner tests run at 1, 64, 8, 4, apart from ``tb-evb-device``
at 2 slices. ``tb-epoch-fill`` ends an epoch 0 to 7 allocations after a
held leader-set fill, in 16 rounds, and ``tb-epoch-leader`` ends one while a
leader-set fill waits for memory. ``tb-evb-device`` sends device reads and
writes of a line whose dirty victim write waits for its response.
``tb-mnt-range-chained`` lets a range probe reach a line whose read is
chained behind the tracker that evicts it, and ``tb-victim-chain`` reads a
line that an active tracker is back-invalidating while its ``SNP_INV``
answer is slow, and the read must chain and wait. ``make tb-stress`` runs
every stress and corner test.

The stress runs found two faults, both fixed in the chain unit. A range
probe did not chain behind a waiting request for its line, so an
invalidate left the line valid (``test-trk-probe-offer``), and a read was
granted E while another core's ``SNP_INV`` of the line was unanswered.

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

``tb-hit-latency`` (2, 64, 8, 4) and ``tb-hit-latency-s8`` measure
unloaded read hits in every slice. ``tb-hit-bandwidth`` measures data-out
busy under read hits from every core, and ``tb-hit-isolation`` core 0's
99th-percentile hit latency while the 15 other cores stream misses in their
own classes. In ``tb-miss-throughput`` every core streams ``RD_SHARED``
misses to new lines, up to 32 outstanding, against a 128-cycle memory
round trip, and the lowest slice must carry 0.5 misses per cycle. In
``tb-evict-throughput`` (8, 64, 16, 16) every line is dirty, and every
valid victim must be written to memory exactly once. ``tb-stash-stream``
and ``tb-stash-throughput`` send whole-line hinted bursts over 16 IDs, and
W must take a beat in every cycle from the first beat to the last. The
other measurement tests run at 8, 256, 16, 16.

The regulator measurements count the lines charged to a class in each
slice at the grant probes, as ``mbw_gnt_rd`` plus ``mbw_gnt_wr`` of each of
its grants, and over APB, as the rise of ``SREG_MBW_RD`` plus
``SREG_MBW_WR``. A meter in the test follows every write of ``REG_MBW`` on
APB and uses it from the second cycle after its access phase, as the
slices do. It checks each stretch between two such uses for a regulated
class against the bound of ``BURST`` + 3 + *n* (``RATE`` + 1)/256 lines and
prints it. The cores stream ``RD_SHARED`` misses to new lines, up to 32
outstanding each, against a 128-cycle round trip. A miss always gets
``DATA_E`` and the core drops the line silently, so once its set is full a
miss finds a victim held in E and charges two lines.

In ``tb-mbw-rate-s1`` (1, 64, 8, 4), ``-s2`` (2, 64, 8, 8), ``-s4`` (4, 64,
8, 16) and ``-s8`` (8, 64, 16, 16), classes 1, 2 and 3 first run together
at ``RATE`` 0, 15 and 31 with quotas of 4, 20 and 37, and the cores are
shared among them in proportion to the quotas. Class 4 then runs alone at
``RATE`` 95 with quota 61 and every core. ``BURST`` is 3 throughout. The
probe window of a slice and class opens in the first cycle in which the
class has an ask waiting and is not allowed (``mbw_ask_cls`` and
``mbw_allow``) and lasts 20,000 cycles. The APB window opens once every
slice has held every class of the phase and lasts 20,000 cycles, measured
between the cycles of the reads.

``tb-mbw-rate-steps`` (1, 64, 8, 4) changes the settings of class 1 under
traffic, as the test plan gives, while class 2, the stash class, takes 48
unhinted writes of lines that are not resident at ``RATE`` 15. Each of
these writes charges its write line alone, so the run reaches the
charge-only grant.

``tb-mbw-isolation`` (8, 64, 16, 16) gives the memory model a shared
service limit of one line per cycle for the whole block, with no limit on
the depth of its queue, on top of the 128-cycle round trip
(``env.mem_shared_limit(256, 0)``), and raises the memory limit of the
retirement bound to cover the queue. Core 0 in class 0, with quota 4,
sends 32 read misses one at a time, each to a new line and 16 cycles after
the previous answer. A miss's latency runs from the cycle its request
leaves the core to its first ``DATA`` beat. The mean is taken first with
every other core idle, then while the 15 other cores stream misses in
class 1, with quota 56, after 2,000 cycles of warm-up. Class 1 runs at
``RATE`` 15 and ``BURST`` 3, half the memory's line rate over 8 slices.
``tb-mbw-isolation-open`` runs the same with class 1 unregulated.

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
of LRU's, when fewer than eight epochs complete, when a pass after the first
misses as many lines as it reads, or when LRU keeps a far line from one pass
to the next. It prints the misses of every pass and the escape points after
every epoch.

``tb-loop-trace`` runs the same trace through ``kl_llc`` at 1, 256, 16, 4,
one access at a time. Core 0 reads each line in class 0 and then evicts it,
so every access reaches the cache and no eviction changes replacement
state. The test fails unless ``SREG_MISSES``, the scoreboard's demand misses
and the model's misses are equal, every access hits or misses as in the
model, and the escape points and the winner of class 0 match. You can give
another recipe with ``+RECIPE=path``.

The loop targets run the testbench of ``test-repl-target`` on plain loops,
whose recipes turn the near reuse and the hot region off
(``near_revisit off`` and ``hot_region off``). Each pass reads 1.5 times the
slice capacity once in line order, for 16 passes from reset, so the only
reuse is one pass apart. They apply the same checks, except that four epochs are enough,
because the loop fills less often once pseudo-LIFO keeps part of it. Each
target has a Verilator build with the suffix ``-vl``.

=========================  =================================  =====  ====  ==
Make target                Recipe in ``dv/tests/cases``       Sets   Ways  N
=========================  =================================  =====  ====  ==
``test-repl-loop-256x16``  ``plain_loop_256x16.recipe``       256    16    12
``test-repl-loop-128x16``  ``plain_loop_128x16.recipe``       128    16    12
``test-repl-loop-64x8``    ``plain_loop_64x8.recipe``         64     8     10
=========================  =================================  =====  ====  ==

``tb-loop-plain`` runs the first of these loops through ``kl_llc`` as
``tb-loop-trace`` runs its trace (98,304 accesses). Besides the checks of
``tb-loop-trace``, it compares ``SREG_ESCAPE`` with the model's points after
every pass, and it fails when pseudo-LIFO misses exceed 85% of the LRU
model's or when a pass after the first misses every line it reads, in the
model or in the block. It prints the misses of every pass and the model's
points at every epoch end. It runs for about as long as ``tb-loop-trace``,
1.5 to 3 minutes in the simulator, depending on the machine's load.

The after targets run the same plain loop of 16 passes after phases that
leave the slice full of lines that never hit again. An after-stream recipe
first reads a stream of twice the slice capacity once. An after-loop recipe
first runs 16 passes of another loop of the same size and then the stream.
The recipes set the phases with ``prior_loops``, ``prior_base``,
``stream_lines`` and ``stream_base``, and every case uses an epoch of
2\ :sup:`12` allocations. The testbench counts misses, epochs and the LRU
comparison over the measured loop alone and prints the misses of each phase
before it. A case fails when pseudo-LIFO misses exceed 85% of LRU's on the
loop, when a pass from the third on misses as many lines as it reads
(``+RETAIN_FROM=2``), or when fewer epochs than the table gives end during
the loop. ``test-repl-after-vl`` runs the four cases in Verilator one after
the other on one build.

=================================  ==============================  ====  ====  ======
Make target                        Recipe in ``dv/tests/cases``    Sets  Ways  Epochs
=================================  ==============================  ====  ====  ======
``test-repl-after-stream-256x16``  ``after_stream_256x16.recipe``  256   16    4
``test-repl-after-stream-64x8``    ``after_stream_64x8.recipe``    64    8     1
``test-repl-after-loop-256x16``    ``after_loop_256x16.recipe``    256   16    4
``test-repl-after-loop-64x8``      ``after_loop_64x8.recipe``      64    8     1
=================================  ==============================  ====  ====  ======

At 64 sets the loop allocates about 8,000 lines, which hold one or two
epoch ends depending on where the earlier phases left the fill count.

``tb-loop-after-stream`` runs the same loop through ``kl_llc`` at 1, 256,
16, 4 after a stream of 8,192 lines that are never read again, from
``dv/tests/cases/after_stream_256x16.recipe`` with the reset epoch of
4,096 allocations (106,496 accesses). The stream's lines are dead from the
start, so the loop can keep a share of itself only when pseudo-LIFO lets
them leave the deep fill positions. The test applies the checks of
``tb-loop-plain``, with the misses per pass, the 85% limit and the
retained share counted over the loop's 16 passes alone. It also compares
``SREG_ESCAPE`` with the model's points when the stream ends. It runs for
about as long as ``tb-loop-plain``.

Unit testbenches
----------------

Each unit testbench drives its unit alone from stand-ins for its
neighbours and checks it against values worked from the specification.

* ``test-model`` and ``test-model-mnt`` run the reference model on
  hand-worked cases of the specification (hash, fill stack, histograms,
  escape points, dueling, victims and the release draw) and on flows with
  planted faults, each of which must be reported.
* ``test-pipe`` covers ingress, the lookup pipeline and QoS, ``test-repl``
  the replacement engine at 8 and 16 ways, ``test-evb`` the eviction buffer
  with the memory master, ``test-fab`` the fabric with the hash,
  ``test-fab-dout`` data out, ``test-regs`` and ``test-sregs`` the register
  blocks, ``test-mnt`` the maintenance engine and ``test-lib-*`` the
  library cells.
* The reference of ``test-repl`` applies the release draw, and a random,
  leader, parity or reset run fails when the draw never moved a victim.
* ``test-repl-epoch`` drives the epoch and escape-point logic alone, at 16
  and 8 ways, with the worked examples of the specification, saturated
  counters, hits in the cycle of an epoch end, a reset within an epoch and
  60 random histograms, and checks the points, their masks and the epoch
  number against the rule in every cycle.
* ``test-tag`` and ``test-tag-watchdog`` cover the tag array, the second
  stopping a run after 1,000 cycles with neither a read nor an accepted
  tracker write. ``test-data-events`` fails any data-array error event
  without a read response in the same cycle.
* ``test-trk`` runs the trackers and the snoop engine under random flows,
  ``test-trk-error-log`` checks each logged stray ``SNP_RESP`` against the
  error-log format, and ``test-trk-stash``, ``test-trk-sw-wait`` and
  ``test-trk-mnt`` drive directed device, set/way and maintenance line flows.
  ``test-trk-probe-offer`` sends a maintenance probe while both snoop-driven
  trackers are busy, so that the probe carries tracker 0 as the pool's offer,
  and checks that a range operation still finds the line chained behind that
  tracker.
* ``test-stash`` drives the stash unit against stand-ins for the slices'
  stash queues in ten runs, from burst splitting and ordering to reset and
  a held slice.
* ``test-atom`` drives ``kl_atom`` with every func, size and offset at the
  sign and carry boundaries and at random, and checks it against its own
  model of the operation table. ``test-data`` runs atomics and device merges
  in the merge slot among hit reads, over clean and dirty lines with
  injected single and double errors.

Results
-------

Every row names the make target that measured it.

=========================  ==========================  ==========  ============
Make target                Quantity                    Limit       Measured
=========================  ==========================  ==========  ============
``tb-hit-latency-s8``      Unloaded read hit,          12 cycles   11 cycles
                           acceptance to first beat
``tb-hit-bandwidth``       Slice data-out busy, read   90%         97.0% lowest
                           hits from 16 cores
``tb-hit-isolation``       99th-percentile hit         22 cycles   12 cycles
                           latency of core 0, 15
                           cores streaming misses
``tb-miss-throughput``     Misses per cycle per        0.5         0.405
                           slice, 128-cycle round
                           trip
``tb-miss-throughput``     Miss lifetime               none        149.4 cycles
``tb-miss-fwd-gap``        Second R beat to first      4 cycles    4 cycles
                           ``DATA`` beat, beats 7
                           cycles apart
``tb-miss-fwd-saturated``  Last R beat to first        133 cycles  20 cycles
                           ``DATA`` beat, data out
                           saturated by hits
``tb-evict-throughput``    Dirty evictions per cycle   none        0.329 lowest
                           per slice, every victim
                           dirty
``tb-evict-throughput``    Memory write channel busy   none        65.8% lowest
``tb-stash-stream``        Stash W beats per cycle,    1           1.000
                           16 IDs
``tb-stash-throughput``    Stash lines per cycle,      0.5         0.500
                           bursts of 2, 4 and 8 lines
``test-repl-target``       Pseudo-LIFO misses against  85%         59.9%
                           LRU, nested-loop trace
``test-repl-loop-256x16``  Pseudo-LIFO misses against  85%         56.3%
                           LRU, plain loop, 256 sets
                           of 16 ways
``test-repl-loop-128x16``  The same, 128 sets of 16    85%         54.4%
                           ways
``test-repl-loop-64x8``    The same, 64 sets of 8      85%         68.0%
                           ways, N = 10
``test-repl-after-*``      The same loop after a       85%         58.5%,
                           stream, and after another               65.1%,
                           loop and a stream, 256                  57.9% and
                           sets of 16 ways and 64                  62.5%
                           sets of 8 ways, N = 12
``tb-loop-trace``          RTL misses against the      equal       44,243 both
                           model, same trace
``tb-loop-plain``          RTL misses against the      equal       55,313 both
                           model, plain loop, 256
                           sets of 16 ways
``tb-loop-plain``          Pseudo-LIFO misses against  85%         56.3%
                           LRU, same loop
``tb-loop-after-stream``   RTL misses against the      equal       65,655 both
                           model, the same loop after
                           a stream of 8,192 lines
``tb-loop-after-stream``   Pseudo-LIFO misses against  85%         58.5%
                           LRU, the loop's 16 passes
``tb-mnt-flush-cycles``    Flush of one full slice,    none        52,751
                           2,048 lines dirty                       cycles
``tb-mnt-flush-scrub``     Flush of 512 lines, scrub   none        6,413 cycles
                           at interval 0
``tb-random``              Longest tracker busy        5,825       399 cycles
                           period                      cycles
``tb-at-latency``          Unloaded atomic hit,        24 cycles   21 cycles
                           acceptance to first
                           ``DATA_AT`` beat
``tb-at-hotline``          Atomics on one line from    1 per 20    1 per 19.3
                           16 cores, reads of its set  cycles      cycles
                           mixed in
``tb-mbw-rate-s1``         Lines charged per cycle     2% or       0.9, 1.0,
                           per slice against (RATE +   ``BURST``   1.2, 0.2
                           1)/256 at RATE 0, 15, 31    + 3 lines   lines
                           and 95, largest deviation
``tb-mbw-rate-s2``         The same, 2 slices          2% or       0.9, 1.0,
                                                       ``BURST``   1.0, 0.5
                                                       + 3 lines   lines
``tb-mbw-rate-s4``         The same, 4 slices          2% or       1.8, 1.0,
                                                       ``BURST``   1.0, 2.0
                                                       + 3 lines   lines
``tb-mbw-rate-s8``         The same, 8 slices          2% or       1.8, 1.0,
                                                       ``BURST``   1.0, 1.5
                                                       + 3 lines   lines
``tb-mbw-rate-steps``      Room below the charge       0 lines     1.8 lines
                           bound, least of five
                           stretches
``tb-mbw-rate-steps``      Held ask granted after      20 cycles   2 cycles
                           ``EN`` is cleared
``tb-mbw-isolation``       Class 0 mean miss latency   1.25        1.014
                           loaded against unloaded,
                           class 1 at RATE 15
``tb-mbw-isolation-open``  The same, class 1           above 1.25  3.081
                           unregulated
=========================  ==========================  ==========  ============

Every row is of a run on RTL older than the present tree, and the Measured
results section of the README gives the figures of the present tree. The
rows of the two atomic targets and of the four targets of the requirements
(``tb-hit-latency-s8``, ``tb-hit-bandwidth``, ``tb-hit-isolation``,
``tb-miss-throughput``, ``test-repl-target`` and ``tb-loop-trace``) were
measured with every class unregulated. A miss now waits 5 cycles instead of
3 from its ``MISS`` result to its AR handshake, for its ask and grant, so
its lifetime grew from 147.5 cycles and its rate fell from 0.410 misses per
cycle. A rate run's figure is the largest deviation from
*n* (``RATE`` + 1)/256 lines of any slice, at the probes or over APB, for
``RATE`` 0, 15, 31 and 95 in turn. In ``tb-mbw-isolation`` class 0's misses took
144.0 cycles unloaded and 146.0 loaded, and 443.6 loaded with class 1
unregulated, when the shared queue held up to 325 lines.
``tb-at-hotline-s2``, ``-s4`` and ``-s8`` measure the same 222 atomics in
4,284 cycles, because the measured phase runs on one line and one set of
slice 0 at every size. The miss rate is set by the general trackers, all 61
of which stay in use. The memory part of a miss lifetime alone is
129 cycles, so even 64 trackers would carry less than 0.5 misses per cycle
at a 128-cycle round trip. A flush keeps two line operations in flight, one
for each snoop-driven tracker, and takes as long with scrub on as with it
off. In ``tb-miss-fwd-saturated`` all 24 fills waited for data out. The
limit of ``tb-random`` is the busy bound of ``kl_fv_entry``.

Known failures
~~~~~~~~~~~~~~

``make test`` runs the three targets of ``KNOWN_FAIL_TARGETS``, which fail
on known issues listed in the README, and reports them apart:

* ``tb-miss-throughput`` measures fewer than 0.5 misses per cycle per
  slice, a rate that the 61 general trackers set, as given above.
* ``test-repl-recover-d-256x16`` and ``test-repl-recover-d-64x8`` find
  pseudo-LIFO above 85% of LRU's misses, because the selectors that their
  setup saturates toward LRU keep every follower set on LRU through the
  loop.

``tb-stash-mem-error`` cannot run in Verilator at 1 or 2 slices, because
``randomize()`` of a device burst fails there, so the coverage set leaves it
out. ``tb-stash-merge-fail`` and ``tb-stash-read-fail`` reach its bins.

Line and branch coverage
------------------------

``make coverage`` builds three top-level configurations (1, 64, 8, 4 and
2, 64, 8, 4 and 8, 64, 16, 16) and the data-array, masked-RAM,
slice-register, escape-point and replacement engine (the last two at 16 and
8 ways) unit testbenches in Verilator with line, branch and covergroup
coverage. It runs 123 tests on
them, among them every far-atomic test of the two small sizes (the refetch
and gap tests too) and the data array's atomic tests, merges the data of
every passing run and reports lines, branches and every covergroup bin per
unit and in total in ``build/coverage/report.txt``. ``lines.info`` in
``build/coverage/merge`` can be given to ``genhtml`` for annotated sources.
CI runs the target in the same make as ``lint``, ``test`` and ``elab``, so
that its builds start while the tests run.

.. code-block:: sh

   make -j8 coverage                       # build, run, merge and report
   make coverage COV_TOP="top-1x64x8x4"    # one top-level build
   make coverage-report                    # report the last runs again

The two small builds run every top-level test of their size, apart from the
known failures and the tests of ``COV_LEFT_OUT``, whose Verilator run fails
on a listed known issue. The coverage log names each test left out with its
reason. The runs of ``COV_TOP_MOVED`` (``dv/coverage/rules.mk``)
take tests of other sizes onto them, each seen to pass there in the
simulator. The eight-slice build runs only ``tb-smoke-s8``, because its
random test reached nothing that the smaller builds missed. Verilator copies
the slice code for every slice, so that build is compiled without
optimization, at a quarter of the CPU time of ``-O1``. Each model is
compiled in groups under the calling make, so ``make -jN`` bounds every
compile. The other unit testbenches are left out, because the top-level runs
reach nearly all of their lines and branches. A line counts as covered when
any run reaches it in any instance of its module, and branch points are
merged by file, line and column over every build and instance. A
covergroup bin of a checker counts over every build that binds it.
Continuous assignments are not counted.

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

===================  =====================  ===============================
Measured             Value                  Target
===================  =====================  ===============================
Lines                99.6% (4,260 of        ``make coverage``
                     4,279)
Branches             99.4% (1,615 of        ``make coverage``
                     1,625)
Cover points         558 of 558             ``make coverage``
Runs passed          121 of 121             ``make coverage``
Builds and runs      1,191 s                ``make -j6 coverage``
===================  =====================  ===============================

These figures are of ``make -j6 coverage`` in the CI run of commit
``4298583``, pinned to six cores, and the Measured results section of the
README gives the figures of the present tree. 19 lines and 10 branches are
left: 17 lines and 6 branches of the trackers, one line and one branch of
the eviction buffer, one line of ingress, two branches of the stash unit
and one of the register block.
``tb-mnt-inv-all``, ``tb-stash-read-fail`` and
``tb-epoch-leader`` were written for cover points that no run of the set
reached in Verilator.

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

CI runs ``make formal`` on its own, with one proof a core below 8 cores and
with ``FORMAL_JOBS`` at half the cores from 8 up, because the limits are of
wall-clock time.

Every proof has its own wall-clock limit in ``dv/formal/rules.mk``. The
log of a proof is ``build/formal/<name>.log``. The target prints one line
per proof and ``N proved, N failed``, and it fails unless every proof ends
in ``PASS``. A failed assertion, an error, a time-out and an undecided proof
all fail, and a cover task passes only when every cover statement is
reached. PDR proofs are unbounded, and BMC proofs state their depth from
reset.

======================  ==================  ===================================
Target                  Unit, method        Properties
======================  ==================  ===================================
``formal-fifo-d*``      ``kl_lib_fifo`` of  Count, full, empty and head agree
                        depth 1, 2, 3, 5    with a reference queue, so nothing
                        and 8, PDR          is lost, duplicated or reordered
``formal-arb-n*``       ``kl_lib_rr_arb``   A held request of N requesters is
                        of 2, 5 and 16,     granted before N - 1 grants go to
                        PDR                 others. The proof fails with
                                            N - 2, so the bound is exact
``formal-fab-req-s*``   ``kl_fab_req``, 1   Credits and flits never exceed
                        or 2 slices, PDR    ``CREDITS_REQ``, no credit before
                                            the sweep ends, a freed credit back
                                            within 2 cycles, every flit
                                            delivered once and in order, and a
                                            reserved opcode only to slice 0
``formal-fab-ursp-b*``  ``kl_fab_ursp``,    As for REQ up, every flit at its
                        BMC 15              slice, a waiting flit within 8
                                            cycles
``formal-fab-udat-b*``  ``kl_fab_udat``,    As for RSP up, a whole line within
                        BMC 15, 630 s       16 cycles, an ``AT_DATA`` within 8
                        limit               cycles, the slice held for beat 1
                                            of a line from the same core and
                                            never for an ``AT_DATA``, and beat
                                            1 with an out-of-range slice
                                            flagged by the slice of its beat 0
``formal-apb``          ``kl_regs`` and     Ready and error low in reset, error
                        ``kl_sregs``, PDR   only with ready, no wait state for
                                            a global register, at most 16 for a
                                            slice window
``formal-stash-bmc``    ``kl_stash``, BMC   A write line leaves only after the
                        16                  previous line of its ID is
                                            performed, and a handle is reused
                                            only after its line
``formal-stash-reach``  Cover 16            A second line of one ID leaves, in
                                            cycle 14
``formal-dir-pipe``     Lookup pipeline,    E or M only to a sole holder, S
                        PDR                 only beside S holders, the other
                                            holders snooped, no exclusive entry
                                            with two holders
``formal-dir-reach``    Cover 4             The grants and snoops above are
                                            reached
``formal-dir-fin``      ``kl_trk_fin``,     The finish write leaves no other
                        PDR                 holder after a fill or an
                                            invalidating snoop and records
                                            every good grant
``formal-trk-pool``     ``kl_trk_chain``,   An admitted request takes the
                        PDR                 offered idle tracker of its pool
``formal-trk-entry-*``  See below
``formal-trk-chain-*``  See below
``formal-mbw-*``        See below
``formal-trk-port-s*``  ``kl_trk_port``,    One tracker granted at a time, and
                        PDR                 only one that has requested since
                                            its last grant
``formal-evb-bmc``      ``kl_evb``, BMC 13  An entry is offered only when free,
                                            sent once after its commit and
                                            its own line, and freed after its
                                            response
``formal-evb-reach``    Cover 13            A second write-back from one
                                            entry, and a stray line parked
                                            while its entry is reserved again
``formal-atom-ops``     ``kl_atom``,        Against the reference
                        k-induction 8,      ``kl_chk_atom_ref``, every
                        120 s limit         operation leaves two cycles after
                                            it entered, a defined aligned one
                                            with the reference word, old value
                                            and write flag, and an undefined
                                            one writes nothing
======================  ==================  ===================================

``make formal`` holds 44 proofs. The REQ up route is proved for reserved
opcodes only, because the unbounded proof did not close with the hash term
within its limit. The fabric checker and ``test-fab`` check the hash route
of every other opcode, ``ATOMIC`` included, in simulation.

Tracker proofs
~~~~~~~~~~~~~~

The entry proofs take one ``kl_trk_entry`` with its flow start decode
(``kl_fv_entry_top``) at 1, 64, 8, 4, with every input free but for the
entry's 35 input rules. The chain proofs take ``kl_trk_chain`` with 8
trackers (``KL_TRK_NUM``), of which 3 take work, and replace the entries,
the pipeline and the ingress by the entry's contract
(``kl_fv_chain_env``, ``kl_fv_order_top``).

===========================  ===============  =================================
Target                       Engine, depth    Properties
===========================  ===============  =================================
``formal-trk-entry-safe``    PDR, unbounded   Busy only from an allocation,
                                              retirement only while busy and
                                              once, every request held until
                                              its grant, one response, snoop
                                              job, AR, finish write and
                                              retirement per allocation,
                                              nothing owed at retirement, and
                                              an atomic retired only after its
                                              ``AT_DATA`` and its one
                                              ``DATA_AT``, re-run included
``formal-trk-entry-bound``   scorr and PDR,   Busy for at most 38 cycles under
                             unbounded        the entry limits, atomics left
                                              out
``formal-trk-entry-atomic``  scorr and PDR,   An entry that takes atomics
                             unbounded        alone is busy for at most 38
                                              cycles under the same limits,
                                              without the re-run as a miss
``formal-trk-entry-cover``   Cover 44         20 covers, among them a
                                              retirement after exactly 38
                                              cycles, so the bound is tight
``formal-trk-chain-pool``    PDR, unbounded   Pool offers, allocation, freeing
                                              once, retirement naming, chained
                                              waits and oldest-first re-entry
``formal-trk-chain-order``   BMC 22, two      The compare result against a
                             sets             model of every line's chain,
                                              first-in first-out order, and
                                              each re-entry held until its
                                              predecessor retires
``formal-trk-chain-serial``  BMC 28, one set  As for the order proof
``formal-trk-chain-wake``    BMC 34           A ready tracker re-enters within
                                              18 cycles
``formal-trk-chain-class``   BMC 18           The class open flags against
                                              the active trackers of each
                                              class
``formal-trk-chain-cover``   Cover 24         A re-chain at cycle 13, a chained
                                              re-entry at 15 and a second
                                              request in a chain at 20
===========================  ===============  =================================

The busy bound is ``B = P + K(W + 2P - 1) + 10G + S + 2D + M + 5`` for
grant limit ``G``, memory ``M``, core ``S``, pipeline ``P``, data path
``D``, wake-up ``W`` and ``K`` retries. The proof limits (``G``, ``M``,
``S``, ``P`` and ``W`` of 2, ``D`` of 1, one retry) give 38 cycles, on a
partial stash write whose memory read fails. The wake bound is 3 trackers
times an ingress take limit of 6 cycles, and is not shown tight. The order
proofs can find their shortest failures at about 9 (compare), 13 (first in,
first out) and 14 cycles (hold), well inside their depths.
``formal-trk-chain-serial`` fails when a set/way operation may head a
second chain of its line, or when an eviction-buffer waiter is not held
while its line is taken as victim, the two chain faults that these proofs
found.

Bandwidth regulator proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~

The balance proofs take ``kl_mbw`` with all 16 classes. The settings of
every class change freely in every cycle, and a grant goes only to a class
whose allow bit is set, with a charge of 0, 1 or 2 lines. ``kl_fv_mbw``
follows each balance with the rule of the specification and compares the
unit's balance flops with it. The arbiter proofs take ``kl_trk_mgnt`` with 8
or 4 trackers (``KL_TRK_NUM``) whose asks use classes 0 to 3, and with the
allow bits and AR ready free.

==============================  ==================  =======================================
Target                          Engine, size        Properties
==============================  ==================  =======================================
``formal-mbw-lo``, ``-hi``      k-induction,        Every balance stays within -512 and the
                                unbounded           ``CAP`` of its last update, and equals
                                                    the balance that the rule gives for the
                                                    grants so far, so each grant is charged
                                                    once. The allow bit is ``~EN`` or a
                                                    balance of 0 or more, and it falls only
                                                    in the cycle after a grant of its
                                                    class. A held class is allowed again
                                                    within 2 * ceil(256/(``RATE`` + 1))
                                                    cycles while its ``RATE`` and ``EN``
                                                    stay unchanged, for classes 0 to 7
                                                    (``lo``) and 8 to 15 (``hi``)
``formal-mbw-arb-grant``        PDR, unbounded, 8   At most one grant per cycle, only to a
                                trackers            tracker that asks, of an allowed class,
                                                    and for a read only with AR ready. The
                                                    grant outputs name that tracker, class
                                                    and charge, the AR handshake is exactly
                                                    the read grant and carries the
                                                    tracker's line, and the classes with
                                                    asks are reported a cycle late
``formal-mbw-arb-hold``         PDR, unbounded, 4   With allow bits that fall only after a
                                trackers            grant of their class, a raised AR waits
                                                    unchanged for its handshake, and no
                                                    more than 3 cycles in a row pass
                                                    without a grant while an allowed ask
                                                    waits and AR is ready
``formal-mbw-arb-order``        PDR, unbounded, 4   While an ask waits, no other tracker of
                                trackers            its class is granted twice
``formal-mbw-arb-order-bmc``    BMC 11, 8 trackers  As above, and the grants of its class
                                                    that an ask waits behind are fewer than
                                                    the trackers of the class that asked
                                                    while it waited
``formal-mbw-arb-classes``      PDR, unbounded, 4   Between two grants of a class that asks
                                trackers            and is allowed throughout, at most 3
                                                    grants go to the other classes
``formal-mbw-arb-classes-bmc``  BMC 40, 8 trackers  As above
==============================  ==================  =======================================

The order proofs bound the wait of an ask within its class. No other
tracker passes it twice, so it waits behind at most *Q* - 1 grants of its
class, where *Q* counts the trackers of the class that asked while it
waited, itself included. The class bound of 3 is the specification's 15 for
4 classes, and it is exact, because the BMC with a bound of 2 fails.

PDR did not finish the balance proofs within 300 s, so they run k-induction
over two steps in bitwuzla. The wait bound follows from a product, each held
cycle adding ``RATE`` + 1 to a balance that started at -512 or more, and the
product and the starting balance are stated as properties of their own so
that the induction closes. The wait properties of all 16 classes in one
proof took up to 212 s on a loaded machine, so they are split into two
halves. The fairness proofs did not finish by PDR within 300 s at 8
trackers, so they are unbounded at 4 trackers and bounded at 8. With tracker
pointers that never move, the order BMC fails at 8 cycles on an ask passed
twice by one tracker, so its depth of 11 reaches that case. On a machine of
8 cores running other jobs beside them, the proofs of the RTL at commit
``79c3bd5`` took 94 and 77 s (``lo`` and ``hi``), 139 s (grant), 31 s
(hold), 25 s (order), 108 s (order BMC), 26 s (classes) and 69 s (classes
BMC).

Every property of these proofs is also a concurrent assertion in
``kl_chk_mbw``, ``kl_chk_mbw_grant``, ``kl_chk_mbw_wait`` and
``kl_chk_mbw_order``, which every top-level test binds with 64 trackers and
16 classes. The proofs fail on a balance refilled by ``RATE`` alone, on an
allow bit taken from the wrong balance bit, on tracker pointers that never
move and on a class pointer that never moves.

Assumptions
~~~~~~~~~~~

================  =============================================================
Proof             Assumptions
================  =============================================================
FIFO              No push while full, no pop while empty
Arbiter           None
Tracker port      None
REQ up            A core sends only on a credit, and the sweep ends once
RSP up, DAT up    As for REQ up, every flit names a slice of the build, and on
                  DAT up beat 1 follows beat 0 of a line with the same slice
                  and tracker
APB               The master keeps to APB, and the sweep ends once. Maintenance
                  status, counter events and error reports are free
Stash             IDs 0 and 1, write bursts of one or two whole lines on each
                  ID's own run of lines, no reads, and a completion only for a
                  line in the slice. The slice grants a credit per free queue
                  entry after its sweep and drains at any pace
Directory result  Entries read at P3 keep the directory rule
Finish write      The entry keeps the directory rule, and the snoop masks are
                  those of the lookup result
Tracker pools     An entry becomes active on allocation and idle on retirement,
                  and a request is admitted only into a pool with an offer
Eviction buffer   A reserved entry is written and committed once and answered
                  once after memory took it. A tracker may write an entry
                  after dropping it, until the entry is freed, and such a
                  stray line carries a mark. Victim writes from D4 always
                  target an owned entry
Tracker entry     The 35 input rules. For the bound also the limits above
Tracker chain     Entries keep their contract, and the ingress takes an
                  offered re-entry within 6 cycles (wake proof)
Balances          A grant goes only to a class whose allow bit is set. Settings
                  and charges are free
Grant arbiter     An ask keeps its class, charge and line until its grant and
                  is dropped in the cycle after it, and its class is settled a
                  cycle before the ask. Asks use classes 0 to 3. For the hold
                  proof an allow bit falls only in the cycle after a grant of
                  its class, which the balance proofs show
================  =============================================================

What is not proved
~~~~~~~~~~~~~~~~~~

* Ownership and data at the core ports, and the dirty-data invariant. The
  formal front end alone takes over five minutes to flatten ``kl_llc`` at
  the smallest build, so the scoreboard, ``kl_fv_own`` and the protocol
  models check these.
* Tracker retirement within the specification's bound for the whole
  slice. One entry is proved to retire once and within 38 cycles, without
  a depth limit, but only under the small limits of its proof and with the
  entry's input rules assumed. The chain order and the wake bound are
  proved only to 22, 28 and 34 cycles, because PDR and k-induction did not
  finish them within 300 s. ``kl_fv_entry``, ``kl_fv_chain``,
  ``kl_fv_wake``, ``kl_fv_trk`` and ``kl_chk_trk`` check all of these in
  every top-level test, with looser limits.
* The entry relies on the pairing of lookup result and action from the
  pipeline, and the set owner compare of the chain on an active tracker's line
  staying fixed from P1 to P4. Rules 8 and 9 of ``kl_fv_entry`` check the first
  in simulation, and no checker asserts the second. The ingress take limit
  ``R`` has no stated bound.
* Victim writes from D4 into the eviction buffer are not checked for
  ownership. The buffer proof assumes that they target an owned entry.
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
* The fairness of the memory-grant arbiter at 8 trackers beyond 11 cycles
  within a class and 40 cycles across classes, and the AR hold and grant
  bound at 8 trackers. Both are unbounded at 4 trackers only, because PDR
  did not finish at 8 within 300 s. The arbiter proofs use 4 of the 16
  classes, and the order and class proofs hold every line at 0.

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
a unit group (``MUTANT_UNIT``) or a pattern of file paths
(``MUTANT_FILES``), which is how units without a row get one, and to the
lines changed since a commit (``MUTANT_SINCE``), which is how a feature
added to older files gets rows. Each line gets
the first of these operators that applies to its expression:
``eq-to-ne`` and ``ne-to-eq`` (``==`` and ``!=`` swap), ``and-to-or`` and
``or-to-and`` (``&&`` and ``||`` swap), ``relational`` (``<`` with ``<=``,
``>`` with ``>=``), ``step-1-to-2`` (``+ 1`` to ``+ 2``, ``- 1`` to
``- 2``), ``drop-not`` (the first ``~`` or ``!`` goes),
``bitand-to-bitor``, ``bitor-to-bitand``, ``xor-to-or`` (binary ``^`` to
``|``), ``flip-bit`` (the first ``1'b0`` or ``1'b1``), ``add-sub-swap``,
``negate-if`` (``if (c)`` to ``if (!(c))``), ``swap-arms`` (the arms of
``c ? a : b``) and ``invert-rhs`` (``x <= e;`` to ``x <= ~(e);``).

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
text, changes the line and runs the row's target there under a wall-clock
limit of 600 s (``MUTANT_TIMEOUT``). ``MUTANT_JOBS`` sets how many rows run
at once, and CI sets it to the number of cores. Before the rows, every target of the table runs on an unchanged
copy, unless it passed in the last ``make test`` (or, for a proof, the last
``make formal``) of the same build folder with no source changed since. Rows whose target fails unchanged are reported
and not run.

A row is killed when its target fails, by a check, an assertion, a
missing ``TEST PASSED`` or a testbench cycle watchdog, and survives when the
target passes. A row whose target is a proof (``formal-<name>``) is killed
when the proof fails. A build error, a timeout or an undecided proof is no
kill. A mutant that does
not compile is retried once. A row whose old text is no longer in its file
is reported as line gone and must be removed.

A row whose target is a proof (``formal-*``) is killed only by a
counterexample. A k-induction whose step fails ends without a verdict and
without a trace, and its base case can end before the mutant shows, so the
runner then runs the same proof task once more as a BMC from reset of depth
8 (``MUTANT_BMC_DEPTH``) and counts the row killed only when that BMC fails.
A proof that errs, runs out of time or stays without a verdict is no kill.

``make mutants`` fails when a row survives without ``equivalent`` or
``waived`` in its outcome, when a row does not build or times out, when a
row's target fails unchanged, or when a proof fails. A survivor gets a new test that kills it, a proof of
equivalence in ``dv/mutants/proofs``, or a written waiver. At most two rows
may be waived.

Mutation results
~~~~~~~~~~~~~~~~

The table holds 102 rows, numbered M01 to M115. The later draws added M63 to
M80, limited to the fabric's REQ up and DAT up files, the slice register
block, the atomic unit and the merge slot, and M81 to M89 on the lines that
far atomics changed in the tracker, data out and ingress. M73 and M79 were
removed before the atomic unit landed, because their lines are gone. M46 was
removed, with its proof, because the stash merge stage that held its line
now also carries atomics. M89 sits in the stash file of the tracker but acts
only on atomic merges, so its test is ``test-trk-atomic`` rather than the
stash flows. The outcome of every row stands in ``dv/mutants/mutants.tsv``.

M90 to M105 were drawn over the lines that the bandwidth regulator added
or changed since release 1.1, with seed ``kithara-mutants-13``, in seven
draws by file: four rows each in the balance unit ``kl_mbw`` and the
memory-grant arbiter ``kl_trk_mgnt``, three in the tracker's start decode,
one each in the tracker chains, the register block and the stash issue
stage, and two in the slice's settings flop. Of the 16 rows, 10 are control
and 6 datapath. The cap of four rows per draw counts the rows already in
the table, so the tracker's flow file and the slice register block, which
hold four rows each, got none for their regulator lines (the held asks and
the bandwidth counters). The two new files form the unit group ``mbw``, whose rows
are tested by the bandwidth proofs. No row of the regulator's release had
its line removed, and 14 rows moved to where their text now stands.

M106, M109 and M110 were drawn with seed ``kithara-mutants-14`` over the
lines of ``kl_repl_epoch`` that the lower-edge rule of the escape points
added or changed. The cap of four rows, which M13 counts on this file,
allows three: the prefix OR that marks the positions at or above the lower
edge (M106), a leaf of the rise count (M109) and the zero flag of a count
that grows (M110). M108 and M107 were removed when their lines went, as
the rise count began at position 2 and the drop flags took their reset
values after the compare at the epoch end, and M109 and M110 were drawn in
their place. Their test is ``test-repl-epoch``, the fastest that reaches
the lines, which kills all three. ``test-repl`` kills them too, through the
replacement checker's check of the next escape masks. M13 and M36 moved to
where their text now stands, and both are still killed by their tests.

M111 to M115 were drawn with seed ``kithara-mutants-15`` over the lines
that the release draw and the split atomic add changed. In ``kl_repl`` the
cap of four rows, which M26 and M27 count, allows two: the draw decode
(M111) and the register step (M112). ``kl_repl_victim`` got the escape pick
of P1 (M113) and the escape flag under LRU (M114). The cap allows one row in
``kl_atom`` (M115, the order compare of the upper halves), where M74, M75
and M80 count, and none in ``kl_data_mrg``, which M39 and M76 to M78 fill.
``test-repl`` kills the four replacement rows, M112 through the checker's
step assertion and the others through the victim compare, and
``test-atom`` kills M115. M72 was removed because its sign mask line left
the atomic unit when the merge slot took the sign masks. M26, M27, M39, M74
to M78 and M80 moved to where their text now stands, and all are still
killed by their tests.

========================  =====  ==============================================
Outcome                   Rows   Mutants
========================  =====  ==============================================
Killed by the row's test  90     M01, M03 to M05, M07 to M27, M31 to M33, M36,
                                 M39, M40, M44, M47, M49, M51 to M56, M58, M60
                                 to M71, M74, M75, M77, M78, M80 to M102, M104
                                 to M106, M109 to M115
Killed by a new test      6      M30 (``test-data-events``), M41
                                 (``tb-mnt-late-victim``), M42
                                 (``tb-scrub-smoke``), M50 (``test-tag`` with
                                 its cycle watchdog), M76 (``test-data``),
                                 M103 (``tb-mbw-enable``)
Equivalent                5      M38, M43, M48, M57, M59
Waived                    1      M29
========================  =====  ==============================================

The regulator's rows are killed by these targets:

==========================  ==============================  ==========================================
Target                      Rows                            Failing check
==========================  ==============================  ==========================================
``formal-mbw-lo``           M90 to M93 (reset balance,      The balance differs from the rule of the
                            charge match, the sums of no    specification, found by the BMC from reset
                            and two lines)                  in 2 or 3 cycles
``formal-mbw-arb-grant``    M94 (payload select), M97       The grant's reported fields, or the AR
                            (offer load)                    line, differ from the tracker's
``formal-mbw-arb-classes``  M95 (class pointer move)        More than 3 grants of other classes
                                                            between two grants of a class
``formal-mbw-arb-order``    M96 (class's tracker pointer)   A tracker passes a waiting ask twice
``test-trk-stash``          M98, M100 (device read and      A device read hit sends an AR, and a
                            write asks)                     device write to memory never retires
``test-trk``                M99 (fill read), M101 (victim   The tracker checker's active bound, and
                            chain flag)                     the scoreboard
``test-regs``               M102 (``REG_MBW`` write)        The settings output against the model
``tb-mbw-enable``           M103, M104 (slice settings      The regulator checker's allow bits
                            flop)                           against its model
``test-stash``              M105 (stash class)              The class of each line operation
==========================  ==============================  ==========================================

M90 changes the reset value of the balances, which the slice never reads,
because the settings flop of the slice resets with ``EN`` clear and the
first update then loads ``CAP``. The balance proof kills it, because its
settings are free from the first cycle after reset. M103 inverts the
settings at the slice input and survived ``tb-smoke``, whose single miss
the inverted settings still allow, so its test is ``tb-mbw-enable``.

Each equivalent row has a PDR proof in ``dv/mutants/proofs``, which
``make mutant-proofs`` runs. In every one the changed value is a reset
value that is never read, and the outcome column of the table names the
proof and gives the reason.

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

The testbench reads every flit, AXI and APB payload into two-valued fields, so
an x in a payload is read as 0 and the scoreboard catches it only where
the expected bit is 1. For this reason ``kl_chk_xprop`` also asserts that
every bit of an output payload is known (neither x nor z) in each cycle in
which the payload's valid condition holds. A failure names the field, the
core or slice, the number of unknown bits, the lowest of them and the
cycle, counted from 1 on the first rising edge after reset, and the
simulator then exits with an error.

=============  =====================================================  ==========================================
Channel        Payload                                                Checked when
=============  =====================================================  ==========================================
SNP down       ``core_snp_flit`` of the core (48 bits)                ``core_snp_valid`` of the core
RSP down       ``core_drsp_flit`` of the core (16 bits)               ``core_drsp_valid`` of the core
DAT down       ``core_ddat_flit`` of the core (274 bits)              ``core_ddat_valid`` of the core
AR             ``mem_arid``, ``mem_araddr``, ``mem_arlen``,           ``mem_arvalid`` of the slice
               ``mem_arsize``, ``mem_arburst``
AW             ``mem_awid``, ``mem_awaddr``, ``mem_awlen``,           ``mem_awvalid`` of the slice
               ``mem_awsize``, ``mem_awburst``
W              ``mem_wdata``, ``mem_wstrb``, ``mem_wlast``            ``mem_wvalid`` of the slice
Stash B        ``stash_bid``, ``stash_bresp``                         ``stash_bvalid``
Stash R        ``stash_rid``, ``stash_rdata``, ``stash_rresp``,       ``stash_rvalid``
               ``stash_rlast``
APB read       ``apb_prdata``                                         ``apb_psel``, ``apb_penable`` and
                                                                      ``apb_pready`` high, ``apb_pwrite`` low
=============  =====================================================  ==========================================

A payload held under backpressure is checked in every cycle of the hold.
The smoke and random tests send no stash traffic and read no register, so
``gate-stash`` and ``gate-apb`` run the ``stash_random`` and ``apb`` tests
on the netlist as well. ``gate-payloads`` adds up the cycles checked on
each channel over the four passing runs and fails when a channel has none,
because its check has then not run.

The results below are of the far atomics RTL at commit ``44cfe1a``, and the
Measured results section of the README gives the figures of the present
tree.

========================  =====================================================
Target                    Result
========================  =====================================================
``gate-netlist``          474,881 cells, 95,729 registers
``gate-smoke``            Passes, 214 cycles checked
``gate-random``           Passes, 20,334 cycles and 5,367 requests, 1,036 of
                          them atomics. The scoreboard checked 7,426 lookup
                          results, 4,120 grants, 3,955 snoops, 818 memory
                          writes and 1,036 atomic answers (986 of which wrote)
                          with 0 errors
``gate-stash``            Passes, 18,382 cycles and 4,639 requests from the
                          cores beside 703 device line operations, with 123
                          write responses and 487 read beats checked on the
                          stash port, and 0 scoreboard errors
``gate-apb``              Passes, 793 cycles and 61 register reads
``gate-xprop-fail``       Passes. The smoke test runs with ``irq`` forced to
                          X, and the target passes only when the check fires
``gate-xprop-data-fail``  Passes. The smoke test runs with bit 200 of core 0's
                          DAT down flit (data bit 182) forced to X for one
                          beat, and the target passes only when the payload
                          check fires on that bit
``gate-payloads``         Passes, every channel checked (table below)
``gate``                  All of the above in 451 s, of which synthesis took
                          211 s
========================  =====================================================

==========  =====  ======  =====  ===  =====
Channel     smoke  random  stash  apb  Total
==========  =====  ======  =====  ===  =====
SNP down    0      3,955   3,528  0    7,483
RSP down    0      1,182   940    0    2,122
DAT down    4      9,710   8,438  6    18,158
AR          1      2,501   2,334  3    4,839
AW          0      818     909    0    1,727
W           0      1,636   1,818  0    3,454
Stash B     0      0       123    0    123
Stash R     0      0       487    0    487
APB read    0      0       0      61   61
==========  =====  ======  =====  ===  =====

The table gives the cycles in which each payload was checked, summed over
the cores or slices. No unknown payload bit was found in any of them. In
the run of ``gate-xprop-data-fail`` the scoreboard reported 0 errors and
the test printed ``TEST PASSED``, so only the payload check failed the run.
With the DAT down assertion disabled, the same run exited without error
and the target failed.

The random test sends atomics from every core by default, and fails unless
it reaches ``AT_GO``, ``DATA_AT`` and a snoop that meets the core's own
atomic, so the merge slot and the atomic unit of the data array run from X
in this test.
The netlist runs cover only the smallest build and the four tests above,
so an unknown payload that only another size or test reaches is not
checked.

Equivalence
-----------

``make equiv`` proves each routed unit netlist of ``make pnr`` equal to its
RTL at the layout size (one slice of 256 sets). The x values of the RTL are
kept, so the netlist must agree with the RTL whatever an x holds, and an x
that can reach a register or an output fails the proof. ``EQUIV_SOURCE=synth``
proves the unit netlists of the proof's own synthesis instead, and
``make equiv-UNIT EQUIV_NETLIST=FILE`` proves one file. A proof that does
not finish within its wall budget of 1,800 s is not proved. The target
lists each unit that is not proved with its verdict, budget and reason, and
fails on any.

The RTL holds no x source. The references of every slice unit, and of
``kl_slice`` and ``kl_llc`` in the four shipped builds, name no read past
an array, no undriven net and no open ``case``. Where a clocked ``if`` chain
or ``case`` leaves a register unchanged, the reference writes that choice
as an x behind the register's own enable, which is why ten units still show
an ``x`` finding. The proofs below show that it never reaches the register.

These units were laid out again and their routed netlists proved with x
values kept. The rows of ``kl_repl``, ``kl_pipe``, ``kl_dout`` and
``kl_trk`` are of commit ``9259474``, those of ``kl_ingress``, ``kl_sregs``
and ``kl_data`` of the far atomics RTL at commit ``38e1534``, and the others
of the RTL before the far atomics. The Measured results section of the
README gives the proofs of the present tree. Time is that of the whole
``make equiv-UNIT`` run, with its synthesis and reference, in seconds.

================  ========  =====
Unit              Result    Time
================  ========  =====
``kl_aux_arb``    proved    3
``kl_scrub``      proved    3
``kl_mnt_walk``   proved    4
``kl_axim``       proved    4
``kl_stq``        proved    10
``kl_ingress``    proved    26
``kl_sregs``      proved    21
``kl_repl``       proved    21
``kl_pipe``       proved    39
``kl_snp``        proved    25
``kl_data``       proved    86
``kl_evb``        proved    45
``kl_dout``       proved    34
``kl_trk``        proved    337
================  ========  =====

On the far atomics RTL, the references of ``kl_data``, ``kl_repl`` and
``kl_trk`` still show an ``x`` finding, and those of ``kl_ingress``,
``kl_sregs``, ``kl_pipe`` and ``kl_dout`` show none. ``kl_qos`` and
``kl_tag`` have no x finding, so their proofs of release 1.0 already kept x
values, and they were not run again. The far atomics did not change their
RTL.
``make equiv EQUIV_SOURCE=synth`` was not run in full with x values
kept. It proved ``kl_aux_arb``, ``kl_scrub``, ``kl_mnt_walk``, ``kl_stq``
and ``kl_repl`` in at most 20 s of checking each.

The earlier head read of ``kl_lib_fifo``, which reads past the three
entries of the ``kl_stq`` queue, was put back in a copy of the RTL. The
proof of its synthesized ``kl_stq`` found no answer within a budget of
300 s (``make equiv-kl_stq EQUIV_SOURCE=synth EQUIV_WALL=300``), and the
target failed, as it must. At release 1.0, a ``kl_qos`` netlist with one
AND2 cell swapped for an OR2 failed the proof.
