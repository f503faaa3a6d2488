======
Timing
======

The block runs on one clock, ``clk``, at 384 MHz (2604 ps). It is timed at
the ASAP7 slow corner with the RVT standard cells and the fakeram and
fakeregfile macro libraries of the PDK. Every figure below comes from
synthesis, which estimates wires, clock tree and port buffers from a rough
placement. Layout has not been run, so no figure here is a sign-off number.
The tools and their versions are listed in ``tools/README.rst``.

Running synthesis
-----------------

Four make targets synthesize and time the design. All need ``FLOW_HOME`` to
point at the OpenROAD flow scripts, whose ASAP7 platform holds the libraries.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Target
     - Design
     - Output
   * - ``make synth``
     - ``kl_llc`` at full size (8 slices, 2048 sets, 16 ways, 16 cores),
       with ``syn/kl.sdc``
     - ``build/synth/llc-default``
   * - ``make synth-slice``
     - One ``kl_slice`` at the layout size (``NUM_SLICES=8``,
       ``NUM_SETS=256``, ``NUM_WAYS=16``, ``NUM_CORES=16``), with
       ``syn/kl_slice.sdc``
     - ``build/synth/slice-256``
   * - ``make synth-units``
     - ``kl_ingress``, ``kl_pipe``, ``kl_qos``, ``kl_evb``, ``kl_axim``
       and ``kl_dout`` on their own, at the slice size and with
       ``syn/kl_slice.sdc``
     - ``build/synth/unit-NAME``
   * - ``make synth-stash``
     - ``kl_stash`` at full size, with ``syn/kl_stash.sdc``
     - ``build/synth/stash``

Each run writes the netlist, the log and the reports that the tools guide
lists. The worst paths are in ``paths.txt`` and every failing endpoint is a
line of ``failing.txt``. ``SYNTH_THREADS`` sets the thread count (2 by
default) and ``SYNTH_PATHS`` the number of full paths reported (10 by
default).

A target passes only when both timings of the run meet the clock: the
estimate of the layout at the end of the log, and the netlist report, in
which no endpoint may have negative slack. The target also fails when a
report is missing or cannot be read. The estimate alone is not enough,
because it counts wide nets such as the address pins of the data macros as
buffered, while the report times them as they are in the netlist. The
target prints the figures of both, the number of failing endpoints and then
``timing met`` or ``timing not met``.

Constraints
-----------

``syn/kl.sdc`` constrains the block. Every data port gets 40% of the cycle
on the far side (1042 ps), because its partner outside is taken to be a
register with logic in front of it. The clock has 50 ps of uncertainty.

``syn/kl_slice.sdc`` constrains one slice as it sits inside the block. Its
partners are the fabric and the register block, whose timing is known, so
the slice ports get budgets of their own.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Ports
     - Delay
     - Reason
   * - ``fab_ursp_*``, ``fab_udat_*``, ``fab_dout_gnt``, ``cfg_*``,
       ``regs_req_*`` (inputs)
     - 15% (391 ps)
     - Driven straight from fabric or register-block flops
   * - ``fab_req_*`` (inputs)
     - 25% (651 ps)
     - Head of a fabric queue after its slice compare
   * - ``slice_dout_valid``, ``slice_dout_dest``, ``slice_dout_flit``
       (outputs)
     - 25% (651 ps)
     - An AND-OR of the slices in front of the fabric register
   * - All other data ports, including the memory master
     - 40% (1042 ps)
     - Block boundary, as in ``syn/kl.sdc``

Both files have one timing exception. ``rst_n`` is a false path, because
the reset is synchronized on deassertion inside the block.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Run
     - Cells
     - Registers
     - Worst slack, estimate (ps)
     - Worst slack, report (ps)
     - Failing endpoints
     - Run time
   * - ``make synth``, full size
     - 3,167,990
     - 617,983
     - -633
     - -1025
     - 28,187
     - 462 s, 2 threads
   * - ``make synth-slice``, block constraints, before the fixes
     - 1,219,606
     - 312,458
     - -1001
     - -1281
     - 4,296
     - 264 s, 2 threads
   * - ``make synth-slice``, slice constraints and the fixes below
     - 1,227,170
     - 313,044
     - -71
     - -447
     - 257
     - 158 s, 2 threads
   * - ``make synth-slice``, after `Closing the slice at 384 MHz`_,
       tags in flops
     - 1,239,666
     - 314,104
     - +59
     - +88
     - 0
     - 422 s, 2 threads
   * - ``make synth-slice``, the same with the tag array in macros
     - 386,538
     - 74,141
     - +13
     - -209
     - 191
     - 1,252 s, 2 threads
   * - ``make synth``, full size, after `Closing the slice at 384 MHz`_
     - 3,367,787
     - 633,886
     - +13
     - -130
     - 18,498
     - 1,424 s, 2 threads

The estimate column is the slack that synthesis reports at the end of its
log, with its estimate of the layout. The report column and the failing
endpoints come from a timing of the netlist with ideal clocks and wires by
fan-out (``paths.txt`` and ``failing.txt``). The full-size area is
9,937,662 um2 and the slice area is 326,219 um2. The first slice row used
``syn/kl.sdc``, which was the only constraint file at the time. The last
row also holds the timing changes made meanwhile in the tag array and the
trackers. The total negative slack of the slice fell from -1,119,007 ps to
-35,131 ps. The estimate misses the clock by 2.7%, less than the 3% by which
layouts commonly differ from it, on the path from ``beat1_q`` of
``kl_dout`` to ``slice_dout_flit``.

Note that when one path misses the clock by far, synthesis stops pushing
the other paths toward the clock, so they can miss by up to as much as the
worst one. The failing-endpoint counts are therefore upper bounds, and a
unit whose paths fail only by a little may pass once the worst paths are
fixed. For the same reason the worst path moves by about 100 ps from one
run to the next, as other units change. The unit runs below avoid this.

The first ``make synth`` row was taken before the RTL fixes below, with the
block constraints as they are now. The last two rows include the stash unit
and its slice ports. The estimate of the last row meets the clock, but
the netlist report still has failing endpoints at full size (see
`Open paths`_), so ``make synth`` fails on it. The full-size runs with the tag
array in macros are in `Full size`_.

Slice units on their own
------------------------

``make synth-units`` synthesizes each unit alone, so that a late path in
another unit does not relax its clock. Ports named in ``syn/kl_slice.sdc``
keep their budgets and every other unit port gets 40% of the cycle on the
far side. That is pessimistic for a unit port whose partner is a flop in the
slice, so a path from a unit input straight to a unit output can fail here
and still pass in the slice. The "before" figures come from the same
script and constraints, run on the RTL as it was before the fixes below.

.. list-table::
   :header-rows: 1
   :widths: 16 12 18 18 12 24

   * - Unit
     - Cells
     - Estimate (ps), before
     - Estimate (ps), after
     - Report (ps), after
     - Latest path, after
   * - ``kl_ingress``
     - 8,704
     - -287
     - -243
     - -164
     - ``trk_set_block_set`` to ``ing_alloc_line``, port to port
   * - ``kl_pipe``
     - 16,769
     - -45
     - -39
     - +66
     - ``repl_victim_way_p4`` to ``pipe_res_vic_line_p4``, port to port
   * - ``kl_qos``
     - 1,689
     - +428
     - +774
     - +696
     - Class input to an occupancy counter
   * - ``kl_evb``
     - 20,881
     - +7
     - +105
     - +136
     - ``pipe_cmp_line_p1`` to ``evb_cmp_idx_p2``
   * - ``kl_axim``
     - 3,584
     - not run
     - +639
     - +849
     - Write skid pointer to ``mem_wdata``
   * - ``kl_dout``
     - 35,327
     - +12
     - +4
     - +22
     - Fill skip count to ``slice_dout_flit``

The latest paths of ``kl_ingress`` and ``kl_pipe``, and every failing
endpoint of ``kl_ingress``, run from one unit port to another. Before the
fixes, the report of
``kl_evb`` had 10 failing endpoints at up to -153 ps, on the path from the
allocation request to the next offer.

Stash unit
----------

``make synth-stash`` synthesizes ``kl_stash`` at full size on its own.
``syn/kl_stash.sdc`` gives the AXI ports and the slices' ready 40% of the
cycle on the far side, and the completions, read data, credits and
configuration 15%, because they leave flops in the slices, the data-out
switch and the register block.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - RTL
     - Cells
     - Registers
     - Estimate (ps)
     - Report (ps)
     - Failing endpoints
   * - First version
     - 24,729
     - 5,583
     - +4
     - -263
     - 1,057
   * - Candidate queues and registered free slot
     - 25,078
     - 5,738
     - +35
     - +9
     - 0
   * - Completions used unregistered, hash in the issue stage
     - 24,731
     - 5,558
     - +42
     - +71
     - 0
   * - Line read as it is queued, no operation register
     - 27,763
     - 6,652
     - +17
     - +81
     - 0

In the first version the slice ready reached the write-slot arbiter and the
slot state through the issue decision, and the W handshake reached the
free-slot search. Each path also ran through a 32-bit first-set search. The
arbiter's pick now goes into a two-deep queue whose push depends on its own
count alone, and the next free slot is kept in a register, chosen between two
searches that start from registers. Taking completions straight from the
slices cut a cycle from each ID's round trip and put the W beat address
adder and the slice hash on the latest path, so the hash moved to the issue
stage, where it works on the queued candidates. Reading the line as it is
queued took the issue stage's operation register away, and with it another
cycle, for about 1,100 flops of line data in the queue. The latest path
still runs from the read pointer of the W burst queue through the beat
address adder into a slot's line field. Offering a line in the cycle its
predecessor's completion arrives would save one more cycle, but it put the
completion ports in front of the 32-slot arbiter and missed by 277 ps in the
netlist report, so it was left out.

Worst paths of one slice
------------------------

The ten worst endpoints of the final slice run all start at the
``fab_ursp_flit`` input and end at the job-empty flags of the snoop engine
(``u_snp.job_empty``), with slacks from -447 ps to -410 ps. Every failing
path of the run falls into one of the groups below, ordered by their worst
slack.

.. list-table::
   :header-rows: 1
   :widths: 18 18 8 6 50

   * - Start
     - End
     - Slack (ps)
     - Ends
     - Logic on the way
   * - ``fab_ursp_flit`` (input port)
     - ``kl_snp`` job registers
     - -447
     - 63
     - Response decode, the match against 64 snoop jobs and the job-empty
       search
   * - ``kl_repl`` set state (P4)
     - ``kl_trk_chain`` victim tails
     - -338
     - 64
     - Victim choice, victim entry select in ``kl_pipe`` and 64 compares of
       the victim line
   * - ``kl_evb`` free pulse
     - ``kl_evb`` offer index
     - -136
     - 69
     - Free mask on the busy flags, the 64-entry search for the next offer
       and its select by the allocation request
   * - ``kl_repl`` set state (P4)
     - ``kl_qos`` occupancy counters
     - -88
     - 54
     - Victim choice, victim class select in ``kl_pipe``, class decode and
       the counter step select
   * - ``kl_trk_entry`` state
     - ``kl_trk`` and ``kl_trk_chain`` port registers (``u_chain``,
       ``u_tag``, ``u_commit``, ``u_retire``)
     - -40
     - 7
     - Request decode in each of the 64 entries and a 64-way selection

Worst paths at full size
------------------------

The first full-size run showed the same leading path and two more groups
that the slice at 256 sets does not have. The table keeps its figures,
which predate the RTL fixes. What fails at full size now is listed under
`Open paths`_, and `Full size`_ has the runs with the tag array in
macros.

.. list-table::
   :header-rows: 1
   :widths: 22 22 10 8 38

   * - Start
     - End
     - Slack (ps)
     - Ends
     - Note
   * - ``kl_repl`` set state (P4)
     - ``kl_trk_chain`` re-entry registers
     - -1025
     - 900
     - As in the slice
   * - ``kl_dout`` fill skip count
     - ``kl_fab_ddat`` credit and grant registers
     - -334
     - 4704
     - Shortened in ``kl_dout`` since, not yet timed at full size
   * - ``kl_evb`` pending frees
     - ``kl_evb`` offer index
     - -223
     - 12
     - Shortened in ``kl_evb`` since, not yet timed at full size
   * - ``kl_repl`` set state
     - ``kl_trk_entry`` state
     - -164
     - 751
     - Victim result into the tracker that takes the miss
   * - ``kl_data`` write valid
     - Data macro address pins
     - -127
     - 21120
     - One register drives the address and enables of every 2048x39
       macro of the slice
   * - ``kl_pipe`` set (P4)
     - ``kl_trk_entry`` error flag
     - -39
     - 18
     - Within what the slack of the leading path can move

Fixes made
----------

Every fix keeps the cycle of every signal at the unit ports, so the
pipeline contract and the read-hit latency are unchanged.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Unit
     - Change
   * - ``kl_dout``
     - The lines of the granted destination are picked through the one-hot
       grant, and the chosen entry is read through its one-hot select, so
       the grant-to-flit path has no index encode and decode. The beat-0
       destination is taken from the grant index. This also removes a read
       past the end of the destination array. The room flag
       ``dout_rb_avail`` is formed from the reservation and use counts of
       the next cycle and registered.
   * - ``kl_pipe``, ``kl_pipe_way``
     - A replay's tag entries are corrected at P2 and registered beside the
       raw code, so the P3 compare reads register bits and the SECDED
       decoder is no longer in series with it. The hit entry is read
       through the one-hot first match. Other lookups compare on raw bits,
       which equal the corrected ones whenever their result is used,
       because any single error turns the lookup into a replay.
   * - ``kl_evb``
     - The offer and the free pulse are kept one-hot beside their
       indexes, and both are registered, so they leave straight from flops
       in the same cycle as before. The next offer is searched both with
       and without the allocation of the cycle, which arrives late, and
       the late request only selects one. The next free pulse is searched
       on the entries that stay pending, and the write response and the
       dropped commit of the cycle are placed by comparing their indexes
       with the one found.
   * - ``kl_qos``
     - Each occupancy counter forms its plus-one, minus-one and minus-two
       steps from the count alone, and the late events only select one.
   * - ``kl_ingress``
     - The winning core head is also selected one-hot, and its fields, set,
       pool and read flag are read through that select instead of the
       encoded winner.

After these changes the slice has no failing path from a port to a port,
none inside ``kl_dout``, ``kl_pipe`` or ``kl_ingress``, and none from the
trackers into ``kl_evb``.

Open paths
----------

With the tag array in flops the slice at 256 sets has no failing path.
With the tag array in macros, as on the final RTL, ``make synth-slice``
meets the clock on its estimate (+13 ps, from ``p2_set`` of ``kl_pipe`` to
the P3 tag compare), and its netlist report fails on these groups.

.. list-table::
   :header-rows: 1
   :widths: 18 18 8 8 48

   * - Start
     - End
     - Slack (ps)
     - Ends
     - Note and proposed fix
   * - ``kl_repl_epoch`` escape masks (P4 qualify)
     - ``kl_qos`` occupancy counters
     - -209
     - 157
     - Victim choice, the victim entry select of ``kl_pipe`` and the class
       decode of ``kl_qos``. The same path was at -124 ps before these
       fixes and passed with the tags in flops. Register the occupancy
       events in ``kl_qos`` and count them one cycle later, since the
       counts only feed the register block, and let the bound checker of
       ``kl_qos`` compare the delayed events.
   * - ``kl_repl_epoch`` escape masks (P4 qualify)
     - ``kl_dout`` room flag, ``kl_trk_entry`` fields
     - -31
     - 16
     - Victim choice into the room count and into the tracker that takes
       the miss
   * - ``kl_pipe`` error line
     - ``kl_trk_entry`` fields
     - -14
     - 11
     - Lookup result into the tracker that takes it
   * - ``kl_pipe`` P2 set
     - ``kl_pipe`` P3 compare
     - -7
     - 7
     - Tag compare at P3

The full-size ``make synth``, run before the tag array in macros was
merged, meets the clock on its estimate (+13 ps, from the write-data queue of
``kl_data`` through the SECDED encoder into ``wr_code_d1``), and its netlist
report has two groups of failing endpoints left.

.. list-table::
   :header-rows: 1
   :widths: 18 18 8 8 48

   * - Start
     - End
     - Slack (ps)
     - Ends
     - Note and proposed fix
   * - ``kl_data`` D1 write valid and bank
     - Address, enable and write pins of the 2048x39 data macros
     - -130
     - 18,480
     - One AND-OR gate per bank drives the pins of the bank's 60 macros
       (326 fF), and the report leaves that net unbuffered. The estimate,
       which buffers it, meets. The RAM wrappers now register the address
       and enables with one copy per macro column, as described under
       `Full size`_.
   * - ``kl_trk_chain`` set-block set
     - ``kl_trk_chain`` re-entry offer registers
     - -38
     - 18
     - At 2,048 sets the 64 compares of the 11-bit blocked set feed the
       oldest-first choice. Registering the compares delays the block of
       re-entries by one cycle, which the tracker testbench refuses
       (``trk-bound``), so the change was taken back.

Tests after the fixes
---------------------

These targets were rerun after each change and pass on the final RTL:
``make test-pipe``, ``make test-evb``, ``make test-fab``,
``make test-fab-dout``, ``make tb-smoke``, ``make tb-hit-latency`` and
``make tb-random``. The unloaded read-hit latency stays at 10 cycles
against the limit of 12. ``make tb-dirty-victims``, ``make tb-random-s8``,
``make tb-backpressure`` and ``make tb-mem-error`` also pass, and
``make lint-llc-s1``, ``make lint-llc-default``, ``make elab-llc-s1`` and
``make elab-llc-default`` are clean.

What was not run
----------------

* Layout (``make pnr``) and therefore the clock tree, real wires, hold
  timing and the fast corner. Synthesis does not time hold.
* Equivalence of the netlists against the RTL and a gate-level simulation.
* Timing of the other shipped builds (1, 2 and 4 slices).

Fixes in the tracker and array units
------------------------------------

The tracker, tag array, tracker buffer and snoop engine were changed after
a slice run whose figures are the "Before" column of the table below. The
last slice row of the results table above was taken by a later run. The
changes carry out the
proposals for ``kl_trk_chain``, ``kl_trk``, ``kl_tag`` and ``kl_trk_buf``
in the table of open paths. Only the first change moves a cycle that a unit
port shows, and only for the hold of a re-entry.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Change
   * - ``kl_trk_chain``, re-entry
     - The victim line and the tracker that evicts it are registered at P4.
       At P5 every tracker that is ready to re-enter for that line is held
       behind the evicting tracker, and the victim line gets its tail. Both
       compares now start at flops. The re-entry offer made in the P4
       cycle can still name a held tracker, but ingress cannot take it in
       the P5 cycle, because the set interlock still sees the P5 lookup of
       the same set. The same interlock keeps every lookup of the set out
       of the P1 compare until the tail is set. A tracker that becomes
       ready in the P5 cycle is now held too. The re-entry fields are
       picked through the one-hot oldest vector, with no priority search,
       because the allocation order is total over active trackers. The
       tracker testbench applies the hold and the tail one cycle after P4.
   * - ``kl_tag``
     - ``tag_bank_ok`` is a register. Each bank forms its queue counts and
       held slots of the next cycle, compares them with the room for zero,
       one and two late arrivals, and lets the admission and the tracker
       write of the cycle pick one result. The flag has the same value as
       the old combinational one in every cycle.
   * - ``kl_trk_chain``, allocation
     - Each pool keeps its free tracker as a registered one-hot beside the
       index. Allocation always takes the offer of its pool, so the new
       tracker is that one-hot gated by ``ing_alloc_pool``, and
       ``ing_alloc_trk`` is no longer decoded. The next offer is searched
       with and without the current one, and the allocation of the cycle
       selects the result. The class-full flags compare the count, the count
       plus one and the count minus one with the quota, and the allocation
       and retirement select one. Retirement is taken from the registered
       index of the retire port instead of a search of the retire vector.
   * - ``kl_trk_port``
     - The round-robin pointer is formed from prefix ORs of the requests,
       which run beside the search, instead of a decrement of the grant.
       The payload is picked through the one-hot grant. The shared
       ``kl_lib_rr_arb`` is unchanged.
   * - ``kl_trk_buf``
     - ``evb_fifo_busy`` is registered from the next state of the victim
       queue and the up-data assembler, so a flop gates the 64 victim-read
       requests. Its value is unchanged in every cycle.
   * - ``kl_snp``
     - A completed job without cores has its job-empty flag cleared one
       cycle later from a register, and the search leaves that job out in
       the meantime. The last response of the cycle then reaches one flop
       instead of all 64 flags. A job taken in the cycle of such a
       completion now keeps its own flag, which the old whole-vector write
       could overwrite.

A parallel match of snoop responses against all 64 jobs in ``kl_snp`` was
tried and taken out again. It loads the decoded response core with every
job, and the snoop path got worse in both figures.

Results after the fixes
-----------------------

You can repeat the runs with ``make synth-slice``. Both runs after the
fixes include the changes made to the other slice units in the same
period, so they do not separate the two. The second run differs from the
first only by the ``kl_snp`` change and those other changes.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Figure
     - Before
     - Tracker fixes
     - Final, with ``kl_snp``
   * - Cells
     - 1,227,084
     - 1,223,873
     - 1,222,932
   * - Registers
     - 313,410
     - 313,044
     - 313,109
   * - Worst slack, estimate (ps)
     - -277
     - +2
     - -133
   * - Worst slack, report (ps)
     - -702
     - -491
     - -218
   * - Total negative slack, report (ps)
     - -151,268
     - -47,594
     - -55,390
   * - Failing endpoints
     - 1,172
     - 475
     - 853
   * - Run time
     - 235 s, 1 thread
     - 151 s, 2 threads
     - 161 s, 2 threads

The slice does not meet 384 MHz on the final RTL. The latest path of the
estimate runs from ``kl_dout`` to ``slice_dout_flit`` (-133 ps), as in the
run before. The worst path of the report now misses by 218 ps. The run
before showed that the endpoints and totals of the report move by several
hundred endpoints between runs, so compare the worst slack rather than the
counts. Neither final figure has a failing path in ``kl_snp`` or
``kl_tag``. The paths that remained are fixed in the RTL as described in
`Closing the slice at 384 MHz`_.

Tests after the fixes
---------------------

These targets pass on the final RTL: ``make test-trk``,
``make test-trk-error-log``, ``make test-tag``,
``make test-repl``, ``make test-data``, ``make test-pipe``,
``make tb-smoke``, ``make tb-random``, ``make tb-random-s8``,
``make tb-dirty-victims``, ``make tb-same-set-race``,
``make tb-upgrade-race``, ``make tb-backinv-upgrade``,
``make tb-narrow-mask``, ``make tb-hit-latency``, ``make tb-hit-bandwidth``,
``make tb-hit-isolation``, ``make tb-mem-error`` and ``make tb-reset-mid``.
The unloaded read-hit latency stays at 10 cycles, the loaded 99th
percentile is 11 cycles, and each slice's data-out channel is at least
97% busy under saturating hits. ``make lint-llc-s1`` and
``make lint-llc-default`` are clean. Layout, the full-size ``make synth``
and the other shipped builds were not run after these fixes.

Tag array in macros
-------------------

At 256 sets the per-way tag RAMs (64 words of 58 bits) were under the
4,096-bit threshold of the RAM wrappers and were built from 237,568 flops
per slice. Each tag bank now keeps the 16 entries of a set
in one 928-bit word and writes one way through the bit mask of the
fakeregfile macros, and keeps the replacement state in a second RAM of the
same macros. A slice at this size holds 76 ``fakeregfile_64x64`` macros for
its tags. The Arrays section of the architecture guide lists the macros of
every build.

The first run after the change had its worst report paths at the write
enables of the tag macros. Each way's mask was an AND-OR of the sweep flag
and the way decode that drove 58 macro pins, and the drain of the queue was
decided from the P1 read and steered the shift of every queue entry. The
write of each cycle is now chosen a cycle ahead, from the admission at P0,
and held in registers that drive the macro pins. The second run holds that
change. Both columns were measured with ``make synth-slice``.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Figure
     - Before, tags in flops
     - Masked RAMs
     - Masked RAMs, write registers
   * - Cells
     - 1,222,932
     - 365,996
     - 367,969
   * - Registers
     - 313,109
     - 71,830
     - 73,150
   * - Area (um2, macros included)
     - not recorded
     - 208,305
     - 208,923
   * - Worst slack, estimate (ps)
     - -133
     - +36
     - +52
   * - Worst slack, report (ps)
     - -218
     - -709
     - -217
   * - Total negative slack, report (ps)
     - -55,390
     - -517,517
     - -30,968
   * - Failing endpoints
     - 853
     - 3,307
     - 518
   * - Run time
     - 161 s, 2 threads
     - 544 s, 2 threads, beside the test suite
     - 234 s, 2 threads

The slice now meets 384 MHz on the estimate, but the report still misses
by 217 ps, and none of its failing
endpoints lies in ``kl_tag``. The latest path of the estimate runs from
``ing_line_p1`` of ``kl_ingress`` to the victim compare of
``kl_trk_chain`` (+52 ps). The failing endpoints of the report fall into
these units.

.. list-table::
   :header-rows: 1
   :widths: 20 10 12 58

   * - Unit
     - Ends
     - Slack (ps)
     - Worst path
   * - ``kl_evb``
     - 75
     - -217
     - ``free_onehot_q`` to ``free_idx_q``
   * - ``kl_qos``
     - 53
     - -169
     - ``kl_repl`` set state (P4) to the occupancy counters
   * - ``kl_trk``
     - 261
     - -162
     - ``kl_repl`` set state (P4) to the entry fields
   * - ``kl_dout``
     - 1
     - -101
     - ``kl_repl`` set state (P4) to ``rb_avail_q``
   * - ``kl_data``
     - 127
     - -68
     - ``kl_repl`` set state (P4) to the request queue
   * - ``kl_repl``
     - 1
     - -2
     - ``kl_repl`` set state (P4) to a selector counter

These targets pass on the RTL of the last column: ``make lint``,
``make elab``, ``make test`` (56 targets, with ``tb-ded-hit`` and
``tb-ded-dirty-victim`` failing on their known issues), ``make test-tag``,
``make test-lib-ram``, ``make vl-tag``, ``make vl-lib`` and
``make mutant-M18``. After the changes that other units made in the same
period were merged, ``make lint``, ``make elab`` and ``make test`` (61
targets, with ``tb-stash-held`` and ``tb-miss-throughput`` failing on their
known issues) pass again, and ``make synth-slice`` gives +48 ps on the
estimate, -240 ps on the report and 1,209 failing endpoints, none of them
in ``kl_tag``. The full-size ``make synth`` and layout were not run with
this change.

Closing the slice at 384 MHz
----------------------------

The paths that the last slice run above left open were fixed in the RTL in
three rounds, each checked by ``make synth-slice``. No clock, port budget
or timing exception was changed. The false path to the former ``probe_*``
outputs is gone with the ports, because the testbench now reads those
signals through a bound monitor.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Change
   * - ``kl_trk_port``
     - The RSP down port has a skid register. A request is chosen whenever
       the skid register is empty, and ``fab_drsp_ready`` only steers the
       output and skid registers, so it no longer reaches the round-robin
       pointer, the search or the payload. The port still sends one
       response per cycle while the fabric takes them.
   * - ``kl_trk_port``
     - Every port searches its 64 requests in four groups of 16. Each group
       finds its first request above the pointer and its first request
       overall and selects both payloads, and the first group with a
       request picks among them, so no 64-bit search feeds a payload
       select.
   * - ``kl_pipe``
     - The hit read of the data array is decided from registered P4 state.
       A data read is never an allocation, so only a chain, an
       eviction-buffer wait or a replay can cancel it, and the victim
       choice no longer reaches the request queue of ``kl_data``. The bound
       checker asserts that the read is issued exactly when the action is
       ``ACT_DATA``.
   * - ``kl_repl_qual``, ``kl_repl_victim``
     - Victim choice uses two pairwise orders of the ways, formed at P3 from
       the checked set state and registered: which ways have a smaller fill
       position and which have a larger recency rank, with ties going to
       the lower way. At P4 each policy keeps the candidate that no other
       qualifying candidate precedes, which replaces the four search trees.
       The victim-valid flag is the OR of the candidates. The choice is the
       same as before for every set state.
   * - ``kl_repl_epoch``
     - The escape values of every position are registered one cycle ahead
       from the next histogram log and the next epoch size, with and
       without one more step of the log. The rises are counted by a prefix
       tree of saturating thermometer counts instead of three chained
       scans. The new points still apply to the lookup after the
       allocation that ends the epoch.
   * - ``kl_trk_chain``
     - The blocking set is taken through the one-hot search result.
   * - ``kl_dout``
     - Each destination's next line is chosen a cycle ahead and registered,
       from the entries as they stand when no line leaves in the cycle. A
       line that leaves puts beat 1 on the port in the next cycle, when no
       grant is taken, so the registered choice is always current when it
       is used. The grant then only selects among registered choices. The
       bound checker asserts that the registered destination flags equal
       the current ones whenever a grant can be taken.
   * - ``kl_evb``
     - The busy and pending-free sets are also kept without the entry that
       pulses, so the offer and free searches start from flops. Whether the
       write response or the dropped commit of the cycle goes first is
       decided by masking the pending set at and below its index, beside
       the search instead of after it.
   * - ``kl_lib_ffs``
     - The lowest set bit is isolated through a prefix OR. Synthesis built
       the former two's-complement form as a ripple chain of 64 gates in
       the eviction-buffer offer search.

Every change keeps the cycle of every signal at the slice ports, with one
exception: while the fabric holds ``fab_drsp_ready`` low, the RSP down port
chooses its next response one cycle earlier than before, so responses of
different trackers can leave in another order. The read-hit latency stays
at 10 cycles (``make tb-hit-latency-s8``).

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - ``make synth-slice``
     - Cells
     - Registers
     - Worst slack, estimate (ps)
     - Worst slack, report (ps)
     - Failing endpoints
     - Run time
   * - Before these fixes
     - 1,222,932
     - 313,109
     - -133
     - -218
     - 853
     - 172 s
   * - Response port, hit read, victim choice, epoch, set block
     - 1,224,820
     - 313,581
     - -54
     - -133
     - 107
     - 237 s
   * - Data out, eviction buffer, grouped port search
     - 1,234,793
     - 313,985
     - +73
     - -48
     - 6
     - 454 s
   * - First-set search, with the stash ports merged
     - 1,239,666
     - 314,104
     - +59
     - +88
     - 0
     - 422 s

All runs used two threads. The run times are wall-clock times on a shared
machine whose load varied, and the synthesis CPU time of the last three runs
was 195 s, 246 s and 246 s. The final slice area is 328,569 um2. The
second round left six endpoints at up to -48 ps in the eviction-buffer
offer index, where the offer search had become a ripple chain. The latest
path of the final estimate runs from ``beat1_q`` of ``kl_dout`` to
``slice_dout_flit``.

After the tag array in macros was merged, the slice run gives 386,538
cells, 74,141 registers and an area of 211,458 um2. Its estimate meets the
clock with 13 ps to spare, and its report fails by up to 209 ps on 191
endpoints, most of them from victim choice into the occupancy counters of
``kl_qos`` (see `Open paths`_). The wall-clock time of that run, 1,252 s,
reflects a heavily loaded machine, and its CPU time was 195 s.

The full-size ``make synth`` after these fixes (results table above), run
before the tag array in macros was merged, meets the clock on its estimate
with 13 ps to spare. Its netlist report
fails by up to 130 ps at the data macro pins and by 38 ps in the re-entry
offer, as listed under `Open paths`_. No failing path of that run is in the
fabric, the register block or the slice hash. The run took 8.6 GB of memory
and 686 s of CPU time.

These targets pass after the tag array in macros was merged: ``make lint``,
``make elab`` and ``make test`` (61 targets, with ``tb-stash-held`` and
``tb-miss-throughput`` failing on their known issues). After the stash path
of the trackers was merged as well, ``make lint``,
``make elab-llc-default``, ``make test-trk``, ``make test-data``,
``make test-pipe``, ``make test-repl``, ``make tb-smoke``,
``make tb-random``, ``make tb-random-s8``, ``make tb-backpressure`` and
``make tb-hit-latency-s8`` pass, and the whole suite was not rerun. ``make mutant-M07``, ``M08``, ``M13``, ``M17``, ``M19``, ``M22``,
``M26``, ``M27``, ``M28``, ``M31`` and ``M32``, whose lines lie in the
changed files, were run before that merge and are killed. The unloaded
read-hit latency stays at 10 cycles (``make tb-hit-latency-s8``), the loaded
99th percentile at 11 cycles (``make tb-hit-isolation``), and the lowest
data-out busy of a slice is 96.5% (``make tb-hit-bandwidth``).

Full size
---------

``make synth`` synthesizes the whole block at the default build (8 slices of
2,048 sets and 16 ways, 16 cores) with ``syn/kl.sdc``. It also writes
``units.txt`` beside the other reports. That file holds the worst paths into
and out of the fabric (``u_fab``), the register block (``u_regs``), the
maintenance engine (``u_mnt``) and the stash unit (``u_stash``), so that you
can read the margin of the top level while paths inside the slices fail. The
slice hash sits inside the fabric's request channel and inside the stash
unit, and is reported with them.

Every run below has the tag and replacement-state arrays in register-file
macros, and ran with two threads on a machine shared with other simulation
and synthesis jobs, so the run times are only a guide. The first column is
the last run before the fixes of `Closing the slice at 384 MHz`_, with the
slice side of the stash path but without maintenance and scrub. The other
columns name the RTL by the commit of the main line that the run was taken
on.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Figure
     - Before the slice fixes
     - Main at ``8b61b4b``
     - Main at ``71abd7d``, data macro registers
     - Main at ``d5bf2d1``, copies kept
   * - Cells
     - 3,729,444
     - 3,960,055
     - 3,949,191
     - 4,012,347
   * - Registers
     - 711,696
     - 739,683
     - 740,171
     - 762,880
   * - Area (um2, macros included)
     - 7,673,136
     - 7,707,573
     - 7,706,823
     - 7,719,319
   * - Worst slack, estimate (ps)
     - +82
     - +36
     - +12
     - +30
   * - Worst slack, report (ps)
     - -126
     - -305
     - -243
     - -325
   * - Total negative slack, report (ps)
     - -2,492,659
     - -2,612,635
     - -555,900
     - -63,419
   * - Failing endpoints
     - 21,165
     - 23,010
     - 7,407
     - 529
   * - Run time (wall clock, synthesis CPU)
     - 1,284 s
     - 1,753 s, 859 s
     - 1,834 s, 905 s
     - 642 s to the reports, 801 s
   * - Peak memory
     - 9.3 GB
     - 9.3 GB
     - 9.3 GB
     - 9.0 GB

The main line at ``8b61b4b`` holds the slice fixes, the stash path,
maintenance and patrol scrub, and drives the data macros as the first run
did. The third column adds the data macro registers described below, with
the slice and top level of ``71abd7d``. The last column is the final RTL of
this round: the main line at ``d5bf2d1``, which adds the tracker and
walker timing changes and the stash unit changes, with the copies of the
data macro registers kept apart and the maintenance done one cycle sooner.

``make synth`` fails on every run. The estimate meets the clock in each,
but the netlist report does not.

Data macro pins
~~~~~~~~~~~~~~~

On the main line at ``8b61b4b``, 21,120 of the 23,010 failing endpoints
were the address, enable and write pins of the 2048x39 data macros, at up
to -131 ps. Each of the four banks of a slice holds 60 of these macros (4
rows of 15 columns), and one register per bank drove all of their pins
through the choice between the read and the write address. ``kl_data`` now
passes the slot choice of D0 to its RAM wrappers, which register the
enables, the write enable and the address themselves, with one copy for
each column of macros (``CTRL_REG`` of ``kl_lib_ram_sp``). Every register
then drives the 4 macros of one column with no logic in between. The write
line still comes from ``wr_code_d1``, and every port of ``kl_data`` keeps
its cycle.

In the run of the third column, synthesis had joined the equal copies into
one register per bank. The macro pins passed all the same, because no logic
stood between that register and the pins any more. The copies are now kept
apart, so that layout does not have to rebuild them as buffer trees.

Failing endpoints
~~~~~~~~~~~~~~~~~

Every failing endpoint of the three latest runs lies in one of these groups.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Group (start to end)
     - Main at ``8b61b4b``, ends (worst, ps)
     - Main at ``71abd7d``, data macro registers
     - Main at ``d5bf2d1``, copies kept
   * - ``kl_data`` bank registers to the data macro pins
     - 21,120 (-131)
     - none
     - none
   * - ``kl_mnt_walk`` operation and group registers to the tracker entries
       and the tracker stash handles
     - 1,890 (-305)
     - 6,111 (-243)
     - none
   * - ``kl_repl`` epoch flag to the tracker entries, the ``kl_qos``
       counters and the room flag of ``kl_dout``
     - none
     - 485 (-114)
     - 1 (-66)
   * - Stash unit, W queue read pointer to the write slots
     - none (+5)
     - 810 (-179)
     - none
   * - Inside ``kl_mnt_walk``
     - none
     - 1 (-15)
     - none
   * - Stash unit, ``stash_wvalid`` input to the write slots
     - none
     - none
     - 183 (-93)
   * - ``kl_dout`` reservation count to the line chosen for each
       destination (``head_q``)
     - none
     - none
     - 345 (-325)

The tracker and walker changes of the last column removed their groups,
and the stash unit's W queue path moved to its W valid input. Note that
the stash path was at +5 ps in the first of these runs and at -179 ps in
the second on the same stash RTL, so a path near the edge moves by this
much between runs.

The worst group of the last run is new and lies in ``kl_dout``. The
reservation count (``reserved_q``) sets the room for a tracker line
(``dout_trk_ready``), the tracker write then places its line in the lowest
empty entry, and that entry joins the candidates of the per-destination
choice that is registered in ``head_q``. The path ends in nets of up to 253
pins, which the report leaves unbuffered. It can be cut by registering the
tracker's ready from the counts of the next cycle, as ``rb_avail_q``
already is, or by forming ``head_q`` with and without the tracker write and
letting the write select one. Neither has been done, so this path is open.

Top level
~~~~~~~~~

The top-level units keep these margins in the netlist report (from
``units.txt``). Inside means the worst path that ends in the unit, fed the
worst that starts in it and ends elsewhere.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Unit
     - ``8b61b4b``, inside (ps)
     - ``8b61b4b``, fed (ps)
     - ``d5bf2d1``, inside (ps)
     - ``d5bf2d1``, fed (ps)
   * - ``u_fab``
     - +612
     - +138
     - +560
     - +147
   * - ``u_regs``
     - +478
     - +964
     - +643
     - +880
   * - ``u_mnt``
     - not reported
     - not reported
     - not reported
     - not reported
   * - ``u_stash``
     - +5
     - +5
     - -93
     - not reported

The last run was stopped by the memory limit of the machine while it wrote
``units.txt``, after the results, the worst paths and the failing
endpoints had been written, so ``units.txt`` holds the fabric and the
register block only and no netlist was written. Its list of failing
endpoints has none in the maintenance engine, and the stash unit's worst
endpoint inside is the one of the table above. In the run of the third
column the maintenance engine kept +316 ps on the paths that end in it and
+1,555 ps on those that leave it. Paths that cross between the fabric and a
slice keep at least 138 ps in every run, so the port budgets of
``syn/kl_slice.sdc`` do not limit the block at full size.

Tests and what was not run
~~~~~~~~~~~~~~~~~~~~~~~~~~

On the RTL of the last column, ``make lint`` and ``make elab`` are clean,
and ``make test-data``, ``make test-evb``, ``make test-mnt``,
``make test-lib-ram``, ``make tb-smoke``, ``make tb-random-s8``,
``make tb-ded-hit``, ``make tb-ded-dirty-victim``, ``make tb-mnt-smoke``,
``make tb-hit-bandwidth`` (lowest slice 96.9% busy) and
``make tb-hit-latency-s8`` (10 cycles against the limit of 12) pass. Before
the last merge of the main line, ``make test-data-events``,
``make test-lib-fifo``, ``make test-lib-arb``, ``make test-lib-secded``,
``make test-lib-reset-sync``, ``make test-fab``, ``make test-fab-dout``,
``make test-regs``, ``make test-sregs``, ``make tb-random``,
``make tb-backpressure`` and the ``tb-mnt-*`` and ``tb-scrub-*`` tests
passed as well, except ``tb-mnt-done-bound``, a known issue, and
``tb-mnt-reset``, which trips the bound APB property as the verification
guide explains. The stash port tests passed with the data macro registers
before the stash properties were bound into the top-level tests. After
that merge they fail on a bound property of the stash unit, as they do on
the main line without these changes.
``make mutant-M04``, ``M20``, ``M30`` and ``M39`` (``kl_data``) and
``M07``, ``M31`` and ``M32`` (``kl_evb``) are killed, and
``make mutant-proofs`` passes. The whole ``make test`` was not run.

Layout has not been run at full size, so neither the clock tree nor real
wires nor hold timing have been checked there.

Slice with the stash and maintenance paths
------------------------------------------

Two more ``make synth-slice`` runs were taken on the merged RTL, one with
the slice side of the stash path and the slice fixes above, and one after
the maintenance engine, patrol scrub and the aux-source arbiter were
merged too. Both ran with two threads on a quiet machine.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18

   * - Figure
     - Stash path merged
     - Maintenance and scrub merged
   * - Cells
     - 440,652
     - 449,422
   * - Registers
     - 83,084
     - 85,657
   * - Area (um2, macros included)
     - 220,606
     - 222,348
   * - Worst slack, estimate (ps)
     - +16
     - +2
   * - Worst slack, report (ps)
     - -262
     - -634
   * - Total negative slack, report (ps)
     - -22,231
     - -1,609,362
   * - Failing endpoints
     - 348
     - 8,901
   * - CPU time
     - 223 s
     - 238 s

With the stash path merged, the failing endpoints are tracker entry fields
(``udat_open``, ``f_ealloc``, ``udat_mask``, ``ss_step``, ``evb_idx``) that
the lookup result at P4 loads, starting at the P3 set register of
``kl_pipe`` and at ``pipe_err_line``. The stash flows added these decodes to
every entry.

After the maintenance merge, 7,978 of the 8,901 endpoints are in
``kl_trk``, 545 in ``kl_ingress``, 250 in ``kl_mnt_walk`` and 128 in
``kl_qos``. The worst path starts at the ``cfg_slice_id`` input, runs
through the rebuild of the line of a set/way operation at P4 and ends at
the step and flag registers of a tracker entry (-634 ps). The slice
identifier is a constant of the build, but the slice constraints give it the
input budget of any port, so the rebuild must either take the line from a
register or move to P3. The next groups are the walker's range compare into
ingress and the P4 range compares, as the maintenance notes of the README
expect.

Two more ``make synth-slice`` runs were taken after the data macro
registers of `Full size`_ went in. The first ran on the main line at
``24009d7`` with those registers, and the second on the main line at
``cf24783`` with the copies kept apart and the maintenance done one cycle
sooner. Neither holds the tracker and walker changes that reached the main
line later.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18

   * - Figure
     - Data macro registers
     - Copies kept
   * - Cells
     - 451,763
     - 454,015
   * - Registers
     - 85,709
     - 87,078
   * - Area (um2, macros included)
     - 222,557
     - 223,180
   * - Worst slack, estimate (ps)
     - +14
     - +1
   * - Worst slack, report (ps)
     - -269
     - -63
   * - Total negative slack, report (ps)
     - -263,679
     - -18,359
   * - Failing endpoints
     - 2,760
     - 415
   * - Run time (wall clock, synthesis CPU)
     - 305 s, 211 s
     - 673 s, 224 s

``make synth-slice`` fails on both. No failing endpoint lies in
``kl_data`` or another unit of the data path. In the first run 2,759
endpoints are tracker entry fields reached from ``cfg_slice_id`` and one
starts at the P3 set of ``kl_pipe``. In the second, 398 start at
``cfg_slice_id`` and end in the trackers, and 17 run inside ``kl_pipe``
from its P3 code registers, at up to -27 ps. The latest path of the second
estimate runs from ``beat1_q`` of ``kl_dout`` to ``slice_dout_flit``, with
1 ps to spare.

Tracker allocation and lookup results
-------------------------------------

The tracker endpoints of the maintenance run were loaded through the
allocation of the cycle, which comes late from the ingress arbiter, and
through the flow decodes of the P4 result, repeated in every entry. Each of
them now meets only a final select. A tracker that its pool offers is idle,
so it takes the request fields in every cycle, keeps its flow flags clear
and holds the values that an allocation starts from, and the allocation
strobe only sets its lookup state. The stash queue head is written into the
offered general tracker in every cycle for the same reason. The flow start
of a result is decoded once for all 64 trackers in ``kl_trk_start``, and
each tracker only selects it. The run and active flags are registered
beside the lookup state, and each class count is formed with and without an
allocation of its class. No cycle at the tracker ports changed, and the
unloaded read-hit latency stays at 10 cycles (``make tb-hit-latency-s8``).

The run below was taken on the merged RTL, with the pipeline changes of
the same period, which take the P4 lines from registers and register the
slice number, and the credited stash bus. Every failing endpoint starts at
the escape masks of ``kl_repl_epoch`` (P4 victim choice). 247 of them are
the occupancy counters of ``kl_qos`` (-254 ps) and 42 the request register
of ``kl_mnt_walk`` (-55 ps). The other 64 are the response flags
``f_drsp`` of the trackers (-72 ps), which the P4 action starts, and that
action still depends on the victim choice in ``kl_pipe``. A run of the
tracker changes with the pipeline changes alone, before the stash bus was
merged, had no failing endpoint outside ``kl_pipe``.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - ``make synth-slice``
     - Cells
     - Registers
     - Worst slack, estimate (ps)
     - Worst slack, report (ps)
     - Failing endpoints
     - Run time
   * - Tracker, pipeline and stash bus changes merged
     - 452,811
     - 87,642
     - +15
     - -254
     - 353
     - 148 s, 2 threads
   * - Tracker and pipeline changes, before the credited stash bus
     - 453,728
     - 86,377
     - +31
     - -79
     - 102
     - 1,046 s, 2 threads

Lines of P4 from registers
--------------------------

The pipeline now keeps its own register of the slice number and rebuilds
the line of every way at P3, so the victim line at P4 is a select among
registers by the victim way, and a maintenance lookup puts its line in every
way. The range check of a set/way walk is made at P3. The walker forms its
operation, its next line, the range check of its first and last group and
the room for another probe a cycle ahead, the request buffers of ingress
write their tail on every push, and ``kl_qos`` registers the occupancy events
before it counts them. No output of ``kl_pipe`` moved to another cycle, and
the read-hit latency stays at 10 cycles (``make tb-hit-latency-s8``).

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - ``make synth-slice``
     - Cells
     - Registers
     - Worst slack, estimate (ps)
     - Worst slack, report (ps)
     - Failing endpoints
     - CPU time
   * - Registered P4 lines
     - 454,881
     - 86,176
     - +28
     - -212
     - 2
     - 205 s
   * - Walker registers
     - 449,361
     - 86,215
     - +2
     - -264
     - 994
     - 200 s
   * - Occupancy events registered, probe retry from P4 registers
     - 449,318
     - 86,281
     - +4
     - -84
     - 338
     - 193 s
   * - Probe room registered, with the tracker split merged
     - 451,032
     - 87,659
     - +18
     - -160
     - 830
     - 187 s

In the last run 768 of the failing endpoints lie in ``kl_trk``. With them,
29 selector counters of ``kl_repl`` (up to -160 ps) start at its epoch flag
and run through victim choice and the allocation commit of the pipeline,
and 33 retry-queue entries of ``kl_mnt_walk`` (-31 ps) start at the P3 set
and run through the admission decision of ingress into the queue's shift.
No endpoint of ``kl_pipe``, ``kl_ingress``, ``kl_qos`` or ``kl_tag`` fails
in this run. The report moves by about 100 ps between runs while other
paths fail. The third run had no failing endpoint outside ``kl_trk``, the
second had 784 tracker endpoints from the P4 set, which synthesis shares
between the victim line and every other use of the set, and the run of the
tracker changes above failed at the P3 tag compare of ``kl_pipe`` and its
P4 range flag instead. The slice therefore does not meet the report yet,
and the selector counters, the retry queue and the P2 set path into the tag
compare are the pipeline's part of what is left.

Slice after every merge
-----------------------

The last ``make synth-slice`` was run on the RTL with the tracker, pipeline,
data-array, maintenance and credited stash changes all merged. Its estimate
meets the clock with 10 ps to spare and its netlist report fails by 83 ps,
so the target fails.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 452,776
   * - Registers
     - 87,776
   * - Area (um2)
     - 223,372
   * - Worst slack, estimate (ps)
     - +10
   * - Worst slack, report (ps)
     - -83
   * - Total negative slack, report (ps)
     - -18,292
   * - Failing endpoints
     - 433
   * - CPU time
     - 177 s, 4 threads, 1.6 GB

432 of the failing endpoints start at the snoop-response input
``fab_ursp_flit`` and end in the masks of cores to keep of the snoop jobs in
``kl_snp``. The remaining one runs from the P2 set into the P3 tag compare
of ``kl_pipe``. None lies in the trackers, ``kl_qos``, ``kl_repl``,
``kl_mnt_walk`` or ``kl_data``, where the runs above failed, which again
shows the report moving by about 100 ps between runs. Registering the
snoop response before its decode in ``kl_snp`` would take the input off
these paths, at a cycle of snoop latency; it has not been done.
