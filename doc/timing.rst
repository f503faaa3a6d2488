======
Timing
======

The block runs on one clock, ``clk``, at 384 MHz (2,604 ps). It is built
from the ASAP7 RVT standard cells and the fakeram and fakeregfile macros of
the PDK. Synthesis times the slow corner, and layout times setup and hold
at both the slow and the fast corner. The whole
block is synthesized and timed at full size. Layout is run on one slice at
256 sets, unit by unit from one flow configuration and one SDC, because
one slice at that size holds about 450,000 cells, too many for a single
layout run. Failing paths are fixed in the RTL, never by relaxing the
clock. The tools that run each step and their versions are listed in
``tools/README.rst``.

Running synthesis and layout
----------------------------

Synthesis and layout need ``FLOW_HOME`` to point at the OpenROAD flow
scripts, whose ASAP7 platform holds the libraries.

=====================  ============================  ==========================
Target                 Design                        Output
=====================  ============================  ==========================
``make synth``         ``kl_llc``, 8 slices, 2,048   ``build/synth/llc-default``
                       sets, 16 ways, 16 cores,
                       ``syn/kl.sdc``
``make synth-slice``   One ``kl_slice`` at 256       ``build/synth/slice-256``
                       sets, 16 ways, 16 cores,
                       ``syn/kl_slice.sdc``
``make synth-unit-U``  Slice unit ``U`` alone at     ``build/synth/unit-U``
                       256 sets, with
                       ``syn/kl_slice.sdc``
``make synth-units``   ``kl_ingress``, ``kl_pipe``,  ``build/synth/unit-U``
                       ``kl_qos``, ``kl_evb``,
                       ``kl_axim``, ``kl_dout``
``make synth-stash``   ``kl_stash`` at full size,    ``build/synth/stash``
                       ``syn/kl_stash.sdc``
``make pnr``           Every slice unit through      ``build/pnr/U``
                       layout, then a summary
``make pnr-U``         One unit through layout       ``build/pnr/U``
``make pnr-summary``   The summary of the last runs  printed
=====================  ============================  ==========================

A synthesis target passes only when two timings meet the clock. The first
is the layout estimate at the end of the log, which counts wires, the clock
tree and port buffers from a rough placement. The second is the netlist
report, with ideal clocks and wires by fan-out, in which no endpoint may
have negative slack. The estimate alone is not enough, because it counts
wide nets as buffered while the report times them as they stand. Each run
writes ``results.txt`` (cells, registers, area, worst and total negative
slack), ``paths.txt`` with the worst paths and ``failing.txt`` with every
failing endpoint. ``make synth`` also writes ``units.txt`` with the worst
paths into and out of the fabric, the register block, the maintenance
engine and the stash unit.

Note that when one path misses the clock by far, synthesis stops pushing
other paths toward it, so they can miss by up to as much. Failing-endpoint
counts are therefore upper bounds, and the worst slack of a run can move by
about 100 ps as unrelated units change.

A layout passes when every net is routed, the router reports no DRC
violation, no endpoint has negative setup or hold slack at either corner,
and every port has both a minimum and a maximum delay. ``make pnr``
prints one row per unit with these figures and fails on any unit that does
not pass.

Constraints
-----------

Every SDC gives ``clk`` a period of 2,604 ps with 50 ps of uncertainty
and loads every output with 2 fF. The synthesis SDCs give every input and
output a minimum delay of 20 ps. The only timing exception is a false path
from ``rst_n``, because the reset is synchronized on deassertion inside the
block and only reaches the asynchronous pins of the synchronizer.

Block and stash unit
~~~~~~~~~~~~~~~~~~~~

``syn/kl.sdc`` gives every data port of the block 40% of the cycle
(1,042 ps) on the far side, because its partner outside is taken to be a
register with logic in front of it. ``syn/kl_stash.sdc`` gives the AXI
ports and the operation bus 40% as well, because the bus runs to the far
side of the die. Completions, queue credits, read data, configuration and
the end of the sweep get 15% (391 ps), because they leave flops in the
slices, the data-out switch and the register block. Note that the pattern
``stash_ddat_*`` of that rule also names the output ``stash_ddat_credit``,
which keeps its 40% output delay.

Slice
~~~~~

``syn/kl_slice.sdc`` budgets the slice as it sits in the block. Its
partners are the fabric and the register block, whose timing is known.

==================================  =============  ============================
Ports                               Delay          Reason
==================================  =============  ============================
``fab_ursp_*``, ``fab_udat_*``      15%, 391 ps    Launched from fabric flops
``fab_dout_gnt*``                   15%, 391 ps    Launched from fabric flops
``cfg_*``, ``regs_req_*``           15%, 391 ps    Launched from register-block
                                                   flops
``fab_req_*``                       25%, 651 ps    Head of a fabric queue after
                                                   its slice compare
Data-out beat outputs               25%, 651 ps    ``slice_dout_valid``,
                                                   ``slice_dout_dest`` and
                                                   ``slice_dout_flit`` pass an
                                                   AND-OR of the slices in front
                                                   of the fabric register
All other ports                     40%, 1,042 ps  Block boundary
==================================  =============  ============================

Slice units in layout
~~~~~~~~~~~~~~~~~~~~~

``pnr/units.sdc`` constrains every slice unit in layout. Port delays refer
to a virtual clock that the layout aligns with the arrival of the unit's own
clock tree, because the neighbouring units sit on branches of the same
slice tree. Note that the virtual clock has one latency for both corners,
which reads port paths somewhat worse than they are.

==================================  ============================  =============
Ports                               Maximum delay                 Minimum
==================================  ============================  =============
Between two units                   30%, 781 ps, on each side     20 in, 0 out
``fab_*``, ``mem_*`` inputs         40%, 1,042 ps, as the slice   20
``mem_*``, ``slice_*`` outputs      40%, 1,042 ps, as the slice   0
Flop-driven slice inputs            15%, 391 ps, as the slice     20
``fab_req_*``, data-out beat        25%, 651 ps, as the slice     20 in, 0 out
``rst_n``                           15%, 391 ps                   20
==================================  ============================  =============

The two 30% shares leave 40% of the cycle unclaimed, so a path that runs
through two units is timed whole only by ``make synth-slice``. Every input
is driven by a ``BUFx2_ASAP7_75t_R``. Hold uncertainty is 20 ps, smaller
than the 50 ps of setup, because hold is checked on one edge, where jitter
does not count.

The false path from ``rst_n`` holds only until the floorplan, because the
reset net has no buffer tree before placement. The floorplan hook removes
it, so reset recovery and removal are timed from placement on. The slice
reset synchronizer has no layout of its own. It is a library wrapper of two
registers whose input is the asynchronous block reset, which has no budget
at this level.

``pnr/config.mk`` places each unit at 40% utilization with a 2 µm halo
around every macro. Repair keeps 10 ps of setup margin and 10 ps of hold
margin, 25 ps of hold in units with macros, because the macros ask 50 ps of
hold on every input pin and the rows beside their pins have no room left
for repair after global routing. The clock-tree hook lets hold repair add
up to 60% more cells, past the flow's default cap of 20%, because short
register-to-register paths of wide units need that many hold buffers at the
fast corner.

RTL structure for timing
------------------------

The RTL takes these measures to keep the slice paths within the cycle. None
of them changes the cycle of a signal at the slice ports, and the unloaded
read hit stays at 10 cycles (``make tb-hit-latency-s8``).

* The tag array keeps the 16 entries of a set in one 928-bit word of
  ``fakeregfile_64x64`` macros (76 per slice at 256 sets), written by way
  through the bit mask. The write of each cycle is chosen from the P0
  admission a cycle ahead and held in registers that drive the macro pins.
* ``kl_data`` passes the slot choice of D0 to its RAM wrappers, which keep
  one copy of the enables, write enable and address per column of macros
  (``CTRL_REG`` of ``kl_lib_ram_sp``). Each register drives the 4 macros of
  one column with no logic in between. The copies must be kept apart in
  synthesis, or layout has to rebuild them as buffer trees.
* The P1 read row is matched against every tag and state queue entry as it
  will stand at P2, and the matches are registered, so the P2 forward
  starts from flops. A replay corrects its tag entries at P2, so the P3
  compare does not follow the SECDED decoder.
* Victim choice uses two pairwise orders of the ways formed at P3 and
  registered, and the escape values of ``kl_repl_epoch`` are registered one
  cycle ahead. The pipeline rebuilds the line of every way at P3, so the
  victim line at P4 is a select among registers.
* A tracker that its pool offers is idle and takes the request fields in
  every cycle, so allocation only sets its lookup state. The flow start of
  a result is decoded once for all 64 trackers.
* The data-out room and the tracker ready flags are formed with and without
  the release of P4, and the release picks one. Each destination's next line
  is chosen a cycle ahead and registered.
* Each snoop response is registered before the job lookup of ``kl_snp``,
  so the ``fab_ursp_flit`` input does not reach the 64 job compares.
* The tracker ports search their 64 requests in four groups of 16, and
  the RSP down port has a skid register, so ``fab_drsp_ready`` reaches no
  search.
* ``kl_lib_ffs`` isolates the lowest set bit through a prefix OR, because
  synthesis builds the two's-complement form as a ripple chain of 64 gates.
* The stash unit registers each W beat before it is placed in a slot and
  hashes the line from that register, keeps the next free slot one-hot, and
  keeps a first-line flag beside the read split count.

Synthesis results
-----------------

Each row is the last run of its target. Slack is in ps.

=====================  =========  =========  ==========  ======  ======  ======
Target                 Cells      Registers  Area (µm²)  Est.    Report  Ends
=====================  =========  =========  ==========  ======  ======  ======
``make synth``         3,941,553  764,360    7,714,084   +2      -25     70
``make synth-slice``   456,100    89,096     224,413     +9      -142    12
``make synth-stash``   32,133     7,666      6,682       +34     +16     0
=====================  =========  =========  ==========  ======  ======  ======

Est. is the worst slack of the layout estimate, Report the worst slack of
the netlist report, and Ends the number of failing endpoints. Areas include
the macros. ``make synth-stash`` passes. The other two fail on the groups
listed under Open paths. The slice row was taken on the present RTL. The
full-size row was taken before the miss-path change of the trackers and
data out, and has not been repeated since. The total negative slack is
-1,266 ps at full size and -394 ps for the slice. ``make synth`` took 511 s of CPU time and
9.6 GB of memory.

The top-level units keep these margins, each the worst slack of a path
that ends in the unit. ``make synth`` lists them in ``units.txt``.

================================  ===========  ================================
Unit                              Slack (ps)   Target
================================  ===========  ================================
Fabric (``u_fab``)                +388         ``make synth``
Register block (``u_regs``)       +557         ``make synth``
Maintenance (``u_mnt``)           +576         ``make synth``
Stash (``u_stash``)               +16          ``make synth-stash``
================================  ===========  ================================

Paths into and out of the fabric keep over 380 ps, so the port budgets of
``syn/kl_slice.sdc`` do not limit the block at full size.

Layout results
--------------

``make pnr`` synthesizes each of the 16 slice units with
``make synth-unit-U`` when its netlist is older than the RTL, and lays it
out. WC is the slow corner and BC the fast one, and slack is the worst in
ps. No unit has a negative total slack, an unrouted net or a router DRC
violation.

===============  ======  ======  ========  =====  =====  =====  =====  ======
Unit             Cells   Macros  Area µm²  Setup  Setup  Hold   Hold   Result
                                           WC     BC     WC     BC
===============  ======  ======  ========  =====  =====  =====  =====  ======
``kl_aux_arb``   316     0       30        595    793    33.0   20.6   pass
``kl_scrub``     220     0       27        867    925    21.2   16.2   pass
``kl_qos``       2,209   0       277       1,409  1,664  21.8   13.0   pass
``kl_mnt_walk``  3,502   0       491       604    803    20.9   14.1   pass
``kl_axim``      7,390   0       838       1,085  1,303  20.3   12.8   pass
``kl_stq``       13,945  0       1,746     1,204  1,396  23.0   14.3   pass
``kl_ingress``   12,892  0       1,603     99     520    21.6   13.6   pass
``kl_sregs``     12,737  0       1,722     780    1,392  38.0   9.3    pass
``kl_repl``      13,540  0       1,855     606    1,155  28.9   9.5    pass
``kl_pipe``      32,128  0       4,060     331    622    31.7   9.2    pass
``kl_snp``       28,693  0       4,433     697    885    26.6   17.9   pass
``kl_data``      79,390  48      142,871   539    947    39.4   14.9   pass
``kl_evb``       49,973  2       9,548     483    693    23.4   17.4   pass
``kl_dout``      52,133  0       6,673     130    779    24.5   17.6   pass
``kl_tag``       78,514  76      28,062    107    460    33.4   20.4   pass
===============  ======  ======  ========  =====  =====  =====  =====  ======

``kl_trk`` has no routed result yet (``make pnr-kl_trk``). Areas are of
the standard cells and macros placed. The full-size block is not laid out,
and neither is the top level outside the slices (fabric, register block,
maintenance engine and stash unit), which only ``make synth`` times.

Open paths
----------

These groups hold every failing endpoint of the runs above.

=======================  ======================================  ====  ======
Target                   Path                                    Ends  Worst
=======================  ======================================  ====  ======
``make synth``           Epoch flag of the replacement engine    70    -25 ps
                         (``epoch_bumped``) into the data-up
                         and snoop masks of the tracker entries
                         (``udat_mask``, ``snp_mask``)
``make synth-slice``     Pool offer of the trackers              12    -142 ps
                         (``trk_free_valid``) into the tracker
                         ready and room flags of ``kl_dout``
                         and the request register of
                         ``kl_mnt_walk``
``make pnr-kl_trk``      Fast-corner hold at the tracker         44    -113 ps
                         outputs (``trk_d4_line``) after
                         global routing
=======================  ======================================  ====  ======

The full-size path starts at the flag that ``kl_repl_epoch`` raises when an
epoch ends and ends in the snoop and data-up masks that every tracker entry
loads from the lookup result. All 70 endpoints lie in one slice. Before the
miss-path change the slice failed on the same kind of path, from the class
of the P4 result (``p4_cls``) into the active flag of every tracker entry,
by 63 ps on 63 endpoints.

The slice path of the present RTL starts at the pool offer, which the
miss-path change also sends to data out, so that a fill can be forwarded
to a line that data out has room for. Registering the offer before data
out, or forming the ready and room flags from registered pool counts, would
take it off the path.

The tracker layout was run twice. The first run was stopped in clock-tree
synthesis after 17 minutes, with hold repair past 49,000 buffers. The
second, on 4 cores and on the RTL before the last timing and miss-path
changes, ended global routing with fast-corner hold failing on 44 output
ports, and was stopped in detailed routing after 34 minutes with about 250
violations left. Until ``kl_trk`` is laid out, ``make pnr`` fails, and the
equivalence check of the routed tracker netlist cannot run.
