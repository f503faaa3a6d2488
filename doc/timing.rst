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
default). A target fails while the clock is missed.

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

The ``make synth`` row was taken before the RTL fixes below, with the block
constraints as they are now. It has not been repeated since.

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

The full-size run shows the same leading path and two more groups that the
slice at 256 sets does not have. Its figures predate the RTL fixes.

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

Open paths and proposed fixes
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Unit
     - Slack (ps)
     - Proposal
   * - ``kl_snp``
     - -447
     - Register the decoded response (job index and response bits) before
       the job update and the job-empty search. Responses always sink, so
       a cycle of delay there holds nothing back.
   * - ``kl_trk_chain``
     - -338
     - Register the victim line and the victim-valid flag at P5 and set
       the victim tails from them, as the re-entry hold already does.
   * - ``kl_evb``
     - -136
     - Take the next offer as the smaller of the lowest idle entry of the
       busy flags and the entry that is freed now (``free_idx_q``), so its
       search starts from flops alone, and search the pending frees in two
       levels of eight groups of eight entries.
   * - ``kl_data``
     - -127 (full size)
     - Give each macro column its own registered copy of the address and
       enables in the distribution stage, so that one flop drives a few
       macros instead of all of them.
   * - ``kl_repl``, ``kl_pipe``, ``kl_qos``
     - -88
     - Register the occupancy events in ``kl_qos`` and count them one cycle
       later. The occupancy only feeds the register block, so the delay is
       not visible to software, but the bound checker of ``kl_qos`` must
       compare the delayed events.
   * - ``kl_trk``
     - -40
     - Register each entry's request bits to the 64-way port selections.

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
* ``make synth`` after the RTL fixes, so the full-size figures describe the
  RTL before them.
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
``kl_tag``. The groups that remain in the tracker and array units are
listed below, from the report unless marked as from the estimate.

.. list-table::
   :header-rows: 1
   :widths: 20 22 8 6 44

   * - Start
     - End
     - Slack (ps)
     - Ends
     - Note
   * - ``fab_drsp_ready`` (input port)
     - ``kl_trk`` response arbiter pointer
     - -218
     - 13
     - The ready of the port loads the pointer, payload and held request of
       the arbiter. A skid register in ``kl_trk_port`` would take it off
       this path.
   * - ``kl_repl`` set state (P4)
     - ``kl_data`` request queue
     - -205
     - 134
     - Victim choice and the victim-read request
   * - ``kl_trk_entry`` state
     - ``kl_trk_chain`` set block
     - -177
     - 8
     - Set-block request of each entry and its 64-way selection
   * - ``kl_repl`` epoch size
     - ``kl_repl_epoch`` mask
     - -149
     - 39
     - Epoch mask from the size
   * - ``kl_trk_entry`` state
     - ``kl_trk`` tag-write, eviction, retire, commit and memory-read
       arbiters
     - -130
     - 95
     - Request decode and the 64-way search, pointer and payload
   * - ``kl_repl`` set state (P4)
     - ``kl_repl_duel`` counters and ``kl_trk_entry`` state
     - -116
     - 130
     - Victim choice into the selector counters and into the tracker that
       takes the miss
   * - ``kl_pipe`` error line, ``kl_repl`` set state
     - ``kl_trk_entry`` fields
     - -70
     - 220
     - Lookup result into the tracker that takes it
   * - ``kl_ingress`` P1 line
     - ``kl_trk_chain`` re-entry offer
     - -37 (estimate)
     - 2
     - Re-entry take, the oldest-first choice and the offer registers
   * - ``kl_trk_buf`` victim-read pause
     - ``kl_trk`` data-read arbiter payload
     - -32 (estimate)
     - 1
     - The registered pause, the request mask and the 64-way search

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

The slice now meets 384 MHz on the estimate, and ``make synth-slice``
passes. The report still misses by 217 ps, and none of its failing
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
