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

Two make targets synthesize and time the design. Both need ``FLOW_HOME`` to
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

Both files have these timing exceptions, and no others:

* ``rst_n`` is a false path, because the reset is synchronized on
  deassertion inside the block.
* In the slice file, paths to the ``probe_*`` outputs are false paths,
  because those ports feed only the testbench scoreboard and are left open
  in ``kl_llc``.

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
     - 1,223,532
     - 313,409
     - -397
     - -609
     - 2,668
     - 259 s, 1 thread

The estimate column is the slack that synthesis reports at the end of its
log, with its estimate of the layout. The report column and the failing
endpoints come from a timing of the netlist with ideal clocks and wires by
fan-out (``paths.txt`` and ``failing.txt``). The full-size area is
9,937,662 um2 and the slice area is 326,058 um2. The first slice row used
``syn/kl.sdc``, which was the only constraint file at the time.

Note that when one path misses the clock by far, synthesis stops pushing
the other paths toward the clock, so they can miss by up to as much as the
worst one. The failing-endpoint counts are therefore upper bounds, and a
unit whose paths fail only by a little may pass once the worst paths are
fixed.

The ``make synth`` row was taken before the RTL fixes below, with the block
constraints as they are now. It has not been repeated since.

Worst paths of one slice
------------------------

The ten worst endpoints of the final slice run all start at the epoch state
of the replacement engine (``u_repl.u_epoch.epoch_bumped``) and end at the
re-entry registers of the tracker chain (``u_trk.u_chain.trk_reent_cls``,
``trk_reent_rid`` and ``trk_reent_core``), with slacks from -609 ps to
-568 ps. Every failing path of the run falls into one of the groups below,
ordered by their worst slack.

.. list-table::
   :header-rows: 1
   :widths: 18 18 8 6 50

   * - Start
     - End
     - Slack (ps)
     - Ends
     - Logic on the way
   * - ``kl_repl`` epoch and set state (P4)
     - ``kl_trk_chain`` re-entry registers
     - -609
     - 125
     - Victim choice, victim entry select in ``kl_pipe``, 64 compares of
       the victim line in ``kl_trk_chain``, oldest-first choice over 64
       trackers, priority search and the 64-to-1 field select
   * - ``kl_trk_entry`` state
     - ``kl_trk`` arbiter pointers (``u_ar``, ``u_drsp``, ``u_tag``,
       ``u_retire``, ``u_ealloc``, ``u_buf_rd``, ``u_commit``,
       ``u_snp_job``, ``u_rbrel``)
     - -355
     - 130
     - Request decode in each of the 64 entries, a 64-way round-robin
       search in ``kl_lib_rr_arb`` and its pointer update
   * - ``kl_tag`` admission counts
     - ``kl_trk_chain`` free tracker index
     - -355
     - 44
     - Bank hold counts over the admitted lookups, ``tag_bank_ok``, the
       admission rules and core round robin in ``kl_ingress``, tracker
       allocation and the free-tracker search
   * - ``kl_tag`` admission counts
     - ``kl_trk_entry`` fields
     - -286
     - 2046
     - The same admission logic, then the write of the new tracker's fields
   * - ``kl_trk_buf`` queue count
     - ``kl_trk`` data-read arbiter
     - -282
     - 10
     - Queue room, request decode and the 64-way round-robin search
   * - ``kl_repl`` epoch state
     - ``kl_qos`` occupancy counters
     - -166
     - 137
     - Victim choice, victim class select in ``kl_pipe``, class decode and
       the counter step select
   * - ``fab_ursp_flit`` (input port)
     - ``kl_snp`` job registers
     - -149
     - 48
     - Response decode, the match against 64 snoop jobs and the job-empty
       search
   * - ``kl_repl`` epoch state
     - ``kl_data`` request queue
     - -112
     - 108
     - Victim choice, victim select in ``kl_pipe`` and the victim-read
       request into the data array queue
   * - ``kl_trk`` retire port
     - ``kl_trk_chain`` class-full flags
     - -105
     - 5
     - Per-class tracker count update and the quota compare
   * - ``kl_trk`` commit port
     - ``kl_evb`` free pulse
     - -92
     - 4
     - Commit-drop index decode, the pending set and the 64-entry search
       for the next free pulse
   * - ``kl_trk`` eviction allocation
     - ``kl_evb`` offer index
     - -63
     - 3
     - Allocation into the busy set and the 64-entry search for the next
       offer
   * - ``kl_trk_entry`` state
     - ``kl_trk_chain`` set block
     - -51
     - 7
     - Set-block request of each entry and its 64-way selection
   * - ``kl_repl`` epoch state
     - ``kl_repl_duel`` counter
     - -4
     - 1
     - Leader-set miss into the selector counters of one class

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
     - Fixed in ``kl_dout`` since (see below)
   * - ``kl_evb`` pending frees
     - ``kl_evb`` offer index
     - -223
     - 12
     - Fixed in ``kl_evb`` since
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
       past the end of the destination array.
   * - ``kl_pipe``, ``kl_pipe_way``
     - A replay's tag entries are corrected at P2 and registered beside the
       raw code, so the P3 compare reads register bits and the SECDED
       decoder is no longer in series with it. The hit entry is read
       through the one-hot first match. Other lookups compare on raw bits,
       which equal the corrected ones whenever their result is used,
       because any single error turns the lookup into a replay.
   * - ``kl_evb``
     - The offer and the free pulse are kept one-hot beside their
       indexes, and the free pulse is searched on the next pending set and
       registered, so it leaves in the same cycle straight from flops.
   * - ``kl_qos``
     - Each occupancy counter forms its plus-one, minus-one and minus-two
       steps from the count alone, and the late events only select one.

After these changes no failing path starts and ends inside ``kl_dout``,
``kl_pipe`` or ``kl_evb``, and the slice has no failing path from a port to
a port.

Open paths and proposed fixes
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Unit
     - Slack (ps)
     - Proposal
   * - ``kl_trk_chain``
     - -609
     - Register the victim-line compare (``vic_ready_hit`` and
       ``vic_tail_hit``) and apply it one cycle later, and pick the
       re-entry fields with the one-hot oldest vector instead of the
       searched index. The re-entry offer is registered already, so the
       extra cycle falls only on a tracker that waits for an eviction.
   * - ``kl_trk``
     - -355
     - Register each entry's request bits to the nine 64-way arbiters, or
       split each arbiter into eight groups of eight with a registered
       group pointer.
   * - ``kl_tag``
     - -355
     - Register ``tag_bank_ok`` from next-cycle counts. The admitted
       lookups and the bank counts of the next cycle are known a cycle
       ahead, so the hold counters leave the admission cycle.
   * - ``kl_trk_buf``
     - -282
     - Compute ``evb_fifo_busy`` from the next state of the victim queue
       and register it, so that a flop gates the data-read requests.
   * - ``kl_repl``, ``kl_pipe``, ``kl_qos``
     - -166
     - Register the occupancy events in ``kl_qos`` and count them one cycle
       later. The occupancy only feeds the register block, so the delay is
       not visible to software, but the bound checker of ``kl_qos`` must
       compare the delayed events.
   * - ``kl_snp``
     - -149
     - Register the decoded response (job index and response bits) before
       the job update and the job-empty search, since responses always
       sink and a cycle of delay does not change the protocol.
   * - ``kl_data``
     - -127 (full size)
     - Give each macro column its own registered copy of the address and
       enables in the distribution stage, so that one flop drives a few
       macros instead of all of them.
   * - ``kl_trk``, ``kl_evb``
     - -92
     - Register the commit-drop index in ``kl_trk`` before it reaches
       ``kl_evb``, or let ``kl_evb`` search the pending set without the
       frees of the current cycle. Both delay a dropped entry's free pulse
       by one cycle, which the eviction-buffer match window must allow.

Tests after the fixes
---------------------

These targets were rerun after each change and pass: ``make test-pipe``,
``make test-evb``, ``make test-fab``, ``make test-fab-dout``,
``make tb-smoke``, ``make tb-hit-latency`` and ``make tb-random``. The
unloaded read-hit latency stays at 10 cycles against the limit of 12.
``make tb-dirty-victims``, ``make tb-mask-shrink``, ``make tb-apb``,
``make tb-random-s8``, ``make tb-backpressure`` and ``make tb-mem-error``
also pass, and ``make lint-llc-s1`` and ``make lint-llc-default`` are clean.

What was not run
----------------

* Layout (``make pnr``) and therefore the clock tree, real wires, hold
  timing and the fast corner. Synthesis does not time hold.
* Equivalence of the netlists against the RTL and a gate-level simulation.
* ``make synth`` after the RTL fixes, so the full-size figures describe the
  RTL before them.
* Timing of the other shipped builds (1, 2 and 4 slices).
