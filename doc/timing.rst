======
Timing
======

The block runs on one clock, ``clk``, at 384 MHz (2,604 ps). It is built
from the ASAP7 RVT standard cells and the fakeram and fakeregfile macros of
the PDK. Synthesis times the slow corner, and layout times setup and hold
at both the slow and the fast corner. The whole
block is synthesized and timed at full size. Layout is run on one slice at
256 sets, unit by unit from one flow configuration and one SDC, because
one slice at that size holds about 500,000 cells, too many for a single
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
slice tree. Each corner is timed in a mode of its own
(``pnr/corner_modes.tcl``), so the virtual clock takes the arrival of the
tree at that corner.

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

The minimum delays stand for a register of the neighbouring unit at the
same corner. An input changes no earlier than 20 ps after the earliest
register of the tree takes the edge, which is less than the clock-to-output
time of a register at the fast corner. An output must hold that long after
the latest register takes the edge, so that the neighbour's input delay
stays true. The hold check already adds the hold uncertainty, so the
minimum output delay is the 20 ps of hold uncertainty less 20 ps. Both
modes read the same SDC, and the check that every port has a minimum and a
maximum delay runs in the slow-corner mode.

The false path from ``rst_n`` holds only until the floorplan, because the
reset net has no buffer tree before placement. The floorplan hook removes
it in both modes, so reset recovery and removal are timed from placement
on. The slice reset synchronizer has no layout of its own. It is a library
wrapper of two registers whose input is the asynchronous block reset, which
has no budget at this level.

``pnr/config.mk`` places every unit at 40% core utilization, except
``kl_trk`` at 36%, with a 2 µm halo around every macro. Repair keeps 10 ps
of setup margin and 10 ps of hold margin, and 40 ps of hold in units with
macros, with the exception of ``kl_data`` given below. The macros ask 50 ps
of hold on every input pin, the rows beside their pins have no room left for
repair after global routing, and detailed routing took up to 16 ps of the
hold slack that global routing had left at the register inputs of
``kl_data``. The clock-tree hook lets hold repair add up to 60% more cells,
past the flow's default cap of 20%, because short register-to-register paths
of wide units need that many hold buffers at the fast corner.

RTL structure for timing
------------------------

The RTL takes these measures to keep the slice paths within the cycle. None
of them changes the cycle of a signal at the slice ports. The register of the
hit read at D0 adds one cycle to a read hit, which takes 11 cycles unloaded
(``make tb-hit-latency-s8``).

* The tag array keeps the 16 entries of a set in one 928-bit word of
  ``fakeregfile_64x64`` macros (76 per slice at 256 sets), written by way
  through the bit mask. The write of each cycle is chosen from the P0
  admission a cycle ahead and held in registers that drive the macro pins.
  Each tag bank registers its tracker write room a cycle ahead.
* ``kl_data`` registers the hit read of P4 (``hit_valid_d0``) before the
  slot choice, so the P4 result flags such as ``p4_chain`` reach one
  register rather than the bank enables of every macro column.
* ``kl_data`` passes the slot choice of D0 to its RAM wrappers, which keep
  one copy of the enables, write enable and address per column of macros
  (``CTRL_REG`` of ``kl_lib_ram_sp``). Each register drives the 4 macros of
  one column with no logic in between. The copies must be kept apart in
  synthesis, or layout has to rebuild them as buffer trees.
* Ingress reads one registered admission flag per class
  (``trk_cls_open``), which folds the general pool's offer into the quota
  check, so the offer no longer fans out to every core head. Admissions
  are tested against a register of the P1 set of their own, apart from the
  heavily loaded P1 line register.
* The P1 read row is matched against every tag and state queue entry as it
  will stand at P2, and the matches are registered, so the P2 forward
  starts from flops. A replay corrects its tag entries at P2, so the P3
  compare does not follow the SECDED decoder.
* Victim choice uses two pairwise orders of the ways formed at P3 and
  registered, and the escape values of ``kl_repl_epoch`` and the compares of
  neighbouring histogram counters that find the lower edge are registered
  one cycle ahead, so this cycle's hits only pick among prepared flags. The victim qualifiers are formed at P3 both for the epoch in
  force and for the next one, and one copy per way of the epoch-end flag
  (``epoch_bumped``) picks between them at P4. The release draw is read
  from bits [2:0] of the release register and gates only the last select,
  between the policy's escape pick and the oldest candidate. The pipeline
  rebuilds the line of every way at P3, so the victim line at P4 is a
  select among registers.
* Whether a fill lands on the way with a double-bit error is decided at P3,
  so the victim choice no longer reaches the result kind and the commit.
  This relies on the victim choice taking the lowest invalid candidate first
  and never counting a double-bit way as valid. ``a_victim_double`` in
  ``kl_chk_pipe`` checks it in simulation, and the lookup-result proof
  assumes it.
* The chain carries the set of each lookup's tracker from P1 to the result,
  so the set owner compare no longer waits for a 64:1 select by the P4
  tracker. This relies on an active tracker's line staying fixed from P1 to
  P4, which no checker asserts.
* A tracker that its pool offers is idle and takes the request fields in
  every cycle, so allocation only sets its lookup state. The flow start of
  a result is decoded once for all 64 trackers.
* The data-out room and the tracker ready flags are formed for the
  reservation of ingress alone, the release of P4 alone and neither, and the
  two strobes pick one. The reservation settles late, after the set block
  compare of every core head. Each destination's next line is chosen a
  cycle ahead and registered.
* The result kind of a maintenance lookup is decided from a copy of the P4
  maintenance flag (``p4_mnt_res``), kept apart from ``p4_mnt``, which
  selects every wide result field.
* Each snoop response is registered before the job lookup of ``kl_snp``,
  so the ``fab_ursp_flit`` input does not reach the 64 job compares.
* The tracker ports search their 64 requests in four groups of 16, and
  the RSP down port has a skid register, so ``fab_drsp_ready`` reaches no
  search.
* The merge slot of ``kl_data`` registers at D3, beside the whole word,
  the old field of an atomic shifted down to bit 0 and trimmed to the size
  (``atom_field_d4``), the operand and compare trimmed to the size, and the
  sign bit that a signed order flips (``atom_order_flip_d4``). The adder and
  the compares of ``kl_atom`` therefore start from registers and not from
  the byte offset shift or the size decode. ``a_atom_field``,
  ``a_atom_operands_trimmed`` and ``a_atom_order_flip`` in ``kl_chk_atom``
  check these values.
* ``kl_atom`` adds the two 32-bit halves apart, the upper half both with
  and without a carry in, and compares the halves apart. Stage 2 joins them
  by the carry and the compares of the lower half. Synthesis builds every
  add as a ripple chain of full adders, and a 32-bit chain alone takes about
  2 ns at the slow corner.
* The tracker queue of ``kl_data`` forms its next count and every slot's
  push match for no, one and two entries taken, so the late take strobes
  (``take_head``, ``take_second``) only pick among finished values.
* ``kl_dout`` keeps the index of each destination's next line in a
  register beside its one-hot choice (``head_idx_q``), so a grant reaches
  the beat 1 read address through one select rather than a priority
  encoder.
* The answer unit of the tracker file holds the oldest atomic in flight in a
  register beside its queue (``flight_head``), so a merge result is matched
  against flops and not against a read of the queue. Data out gives the
  atomic answer a ready that does not wait for the offer (``dout_at_ready``).
  When a result is taken in the cycle it arrives, each of the 64 entries
  finds itself in the decode of the merge report and in the decode of the
  oldest atomic in flight (``ans_flight_trk``), so neither the match of the
  two nor the offer to data out reaches the entries. The answer still ends
  the entry in the cycle its ``DATA_AT`` is taken, so neither the latency nor
  the rate of atomics on one line changes.
* The victim queue of the tracker buffer registers its own valid from the
  next queue state (``vq_valid``), so the select of each eviction-buffer
  write between a victim and a device line starts from a flop.
* The stash unit keeps the fast operand read of an atomic out of the port
  search whenever that read is tried (``fast_try``), not only when it is
  made. Whether the read stage is free settles late, after the
  eviction-buffer ready, and no longer reaches the search. A request that is
  kept out but not read joins the port a cycle later.
* ``kl_lib_ffs`` isolates the lowest set bit through a prefix OR, because
  synthesis builds the two's-complement form as a ripple chain of 64 gates.
* The stash unit registers each W beat before it is placed in a slot and
  hashes the line from that register, and keeps the next free slot one-hot.
* Each side of the stash unit keeps its oldest burst in registers in front
  of its burst queue, and a burst that meets an empty queue is written
  straight into them, so the latency and the room of the queue are
  unchanged. The beat address is one of these registers and steps in place
  (``split_addr_q``, ``w_beat_addr_q``), so its 39-bit increment starts from
  a flop rather than from a read of the queue by its pointer. The W
  handshake only enables the write address register, and the read side
  writes the line of a slot from the hash register (``hash_line_q``), which
  keeps the fan-out of both address registers low.
* A tracker that runs again after a refetch restarts from registers once its
  finish write is done (``restart`` in ``kl_trk_flow``), because the restart
  clears every flow register and must not follow a completion port or a
  grant. An atomic that is fetched again therefore re-enters one cycle after
  its finish write is taken, not in the same cycle.
* The direct merge of an atomic hit reads the snoop flag of the hit alone
  (``start_hit_snp``). The shared flow start decode also carries the victim's
  holders, which settle after the victim choice.
* A whole-line stash fill starts its merge with its lookup result unless the
  victim needs an eviction-buffer entry, and the tracker applies that victim
  flag last (``start_merge_vic``).
* The pipeline forms at P4, from registers and beside the victim choice,
  whether each way would need an eviction-buffer entry (``way_evb_p4``), so
  the victim way only selects a finished flag.
* The class of a way that a refetch invalidates is read through the one-hot
  grant of the tag port, not found by a priority search over the 64
  trackers.
* The P3 hit way is isolated through the prefix OR of ``kl_lib_ffs``, because
  the match follows the syndrome check and the two's-complement form is a
  carry chain. The new holders of a hit entry are chosen by the request
  alone, because only a shared read, another demand read or an evict writes
  the entry.
* The escape value of an empty histogram, one more than the epoch size, is
  kept in a register beside the epoch size (``epoch_log2_up`` in
  ``kl_repl_epoch``), so the increment no longer lies in front of the rise
  search at the end of an epoch.

Synthesis results
-----------------

The RTL was synthesized before far atomics were merged (commit
``c3399dd``), with far atomics as merged (commit ``8534be3``), at release 1.1
(commit ``f1e3977``), which adds the measures from the answer unit's
``flight_head`` to the end of the list above, and at each later change that
the headings below name. Each heading gives the RTL of its runs, and the
Measured results section of the README gives the figures of the present
tree. Slack is in ps.

Before far atomics:

=====================  =========  =========  ==========  ======  ======  ======
Target                 Cells      Registers  Area (µm²)  Est.    Report  Ends
=====================  =========  =========  ==========  ======  ======  ======
``make synth``         3,977,243  774,248    7,723,447   +5      +3.7    0
``make synth-slice``   452,958    89,088     224,388     +8      +63.9   0
``make synth-stash``   32,133     7,666      6,682       +34     +16.2   0
=====================  =========  =========  ==========  ======  ======  ======

All three targets pass there. ``make synth`` and ``make synth-slice`` each
passed in two runs in a row, with the same figures in both runs.
``make synth`` took 831 s of CPU time and 9.2 GB of memory,
``make synth-slice`` 178 s and 1.3 GB, and ``make synth-stash`` 9 s. The
margins of ``make synth`` were thin: the worst path of its netlist report
was the beat address step of the stash write side (``u_stash.u_wr.w_next_q``),
and the worst path of its estimate ran from the scrub correction flag of
``kl_data`` (``fix_valid``) through the write encoder into ``wr_code_d1``.
The top-level units kept these margins in that run: fabric +481 ps,
register block +542 ps, maintenance +818 ps and stash +3.7 ps.

With far atomics as merged (``make synth`` was not timed, because its run
was stopped before it finished):

=====================  =========  =========  ==========  ======  ======  ======
Target                 Cells      Registers  Area (µm²)  Est.    Report  Ends
=====================  =========  =========  ==========  ======  ======  ======
``make synth-slice``   478,167    91,450     227,829     +8      -336.5  1,001
``make synth-stash``   32,099     7,666      6,682       +104    +55.6   0
=====================  =========  =========  ==========  ======  ======  ======

Est. is the worst slack of the layout estimate, Report the worst slack of
the netlist report, and Ends the number of failing endpoints. Areas include
the macros. ``make synth-stash`` passes, with the same figures in two runs
in a row, and took 10 s of CPU time. ``make synth-slice`` meets the clock on
the estimate but fails the netlist report. It took 194 s of CPU time and
1.4 GB of memory.

The failing endpoints of ``make synth-slice`` fell into these groups. All
of them but the last ended in the flow registers of the 64 tracker entries
(``u_trk.u_table.g_entry[*].u_entry.u_flow``).

=======================================  ======================  ======  ====
Start                                    End                     Slack   Ends
=======================================  ======================  ======  ====
Head of the atomic answer flight queue   Entry flow flags, such  -336.5  73
(``u_trk.u_ans.u_flight.rd_ptr``)        as ``udat_open``
``fab_ursp_flit``                        Entry flow and step     -261.3  655
                                         flags
``fab_udat_flit``                        Entry flow flags        -140.5  138
Snoop response register                  Snoop done registers    -132.7  28
(``u_snp.rsp_trk_q``)                    and entry flags
P4 maintenance result                    Entry flow flags        -32.4   103
(``u_pipe.u_res.p4_mnt_res``)
Victim queue count                       Stash device line       -10.7   4
(``u_trk.u_buf.u_vq.count``)             register
                                         (``u_trk.u_stash``)
=======================================  ======================  ======  ====

The worst path matched the flight queue head against the merge slot's
report, offered the result to data out, took it there and returned the take
to all 64 entries, where the answer ended the entry in the same cycle
(``ans_done_valid`` into the atomic step of each entry). The port paths
reached the same entry end logic. Every one of them then ran on through the
re-run of a refetched tracker, which cleared all flow registers of the
entry, so the last levels of each path drove nets of 20 to 50 loads.

Before the head register of its read side, the stash unit missed the
netlist report by 9.7 ps on ``u_stash.u_rd.split_next_q``, which followed
the read of the queue by its pointer (``u_rd.u_rq.rd_ptr``) and a 39-bit
increment. Synthesis joins the two increments of a one-beat and a two-beat
step into one, so forming both in the RTL did not change the netlist. Its
worst path now runs into the slot arbiter of the write side
(``u_wr.u_issue_arb.prio_mask``).

On the RTL of commit ``f1e3977`` (release 1.1):

=====================  =========  =========  ==========  ======  ======  ======
Target                 Cells      Registers  Area (µm²)  Est.    Report  Ends
=====================  =========  =========  ==========  ======  ======  ======
``make synth``         4,192,684  794,865    7,753,345   +15     +48.9   0
``make synth-slice``   479,958    91,582     228,172     +8      +59.9   0
``make synth-stash``   31,900     7,587      6,640       +187    +101.0  0
=====================  =========  =========  ==========  ======  ======  ======

All three targets pass. ``make synth-slice`` gave the same figures in three
runs in a row. ``make synth`` passed in two runs in a row, the first (+58 ps
estimate, +67.7 ps report, 4,193,748 cells) on the RTL before
``REG_VERSION`` took its release 1.1 value, which changes one constant of
the register block, and the second, in the table, on that of commit
``f1e3977``. It took 988 s of CPU time and 9.9 GB of memory,
``make synth-slice`` 200 s and 1.4 GB, and ``make synth-stash`` 10 s. The
worst path of the estimate of ``make synth`` runs from the victim line of P4
(``p4_vic_line``) into the re-entry source of the tracker chain
(``trk_reent_src``), and in the first run from the set of P2 into the
chain's re-entry line. That of ``make synth-slice`` runs from the beat 1
flag of data out (``beat1_q``) to the data-out flit output. The top-level
units kept these margins in the second run of ``make synth``: fabric
+517 ps, register block +516 ps, maintenance +430 ps and stash +212.9 ps
(+321 ps, +645 ps, +750 ps and +93.7 ps in the first).

While the tracker paths were fixed, one run of ``make synth-slice`` failed
a path of the tag array that had not changed (``rs_drain`` to
``rs_wr_word``, -176.6 ps), which the next run no longer showed, and the
stash read side's beat address passed ``make synth-stash`` while it failed
``make synth`` by 260 ps before it was kept in place in its head registers.

With the memory bandwidth regulator:

=====================  =========  =========  ==========  ======  ======  ======
Target                 Cells      Registers  Area (µm²)  Est.    Report  Ends
=====================  =========  =========  ==========  ======  ======  ======
``make synth-slice``   498,277    94,211     230,489     +12     +6.1    0
``make synth-stash``   31,935     7,587      6,642       +158    +115.2  0
=====================  =========  =========  ==========  ======  ======  ======

``make synth`` on the regulator RTL (commit ``d0fce06``) failed the netlist
report by 75.6 ps on 480 endpoints (-35,442.7 ps in total). Earlier runs had
been stopped by the machine's memory limit. ``make synth-slice`` took 131 s
of CPU time and 1.4 GB of memory. Its worst path runs from the beat 1 flag
of data out (``beat1_q``) to the data-out flit output, as in release 1.1,
and inside the slice ``u_mgnt`` kept +222 ps and ``u_mbw`` +548 ps in an
earlier run on the regulator RTL. The first run of ``make synth-stash`` on
the regulator RTL met the estimate (+175 ps) but failed the netlist report
by 22.4 ps on 16 endpoints, from the slot flags of the write side
(``u_wr.slot_valid_q``) through the issue arbiter into
``u_wr.slot_issued_q``, a path whose RTL had not changed. The slot that is
taken is now marked through the arbiter's one-hot grant instead of through
its index, and the second run met both timings.

Synthesis merges the three adders that ``kl_mbw`` writes for the next
balances of a class into one adder behind a select of the step, so the
grant reaches the balance registers through that adder. The unit still
meets the clock by +408 ps in ``make synth-unit-kl_mbw``.

With the lower-edge escape-point rule, which changed only
``kl_repl_epoch``:

=====================  =========  =========  ==========  ======  ======  ======
Target                 Cells      Registers  Area (µm²)  Est.    Report  Ends
=====================  =========  =========  ==========  ======  ======  ======
``make synth``         4,312,130  816,449    7,773,199   +7      +28.6   0
``make synth-slice``   496,716    94,250                 +9      -186.5  4
``make synth-stash``   31,935     7,587      6,642       +158    +115.2  0
=====================  =========  =========  ==========  ======  ======  ======

``make synth`` took 438 s of CPU time and 9.9 GB of memory. Its worst
report path runs from the write side's slot flags of the stash unit
(``u_wr.slot_valid_q``) into the priority mask of its issue arbiter, and the
top-level units kept fabric +266.5 ps, register block +482.8 ps,
maintenance +539.2 ps and stash +28.6 ps. ``make synth-slice`` fails on
four endpoints of the atomic adder, from the size register of the data
array's merge slot (``atom_size_d4``) to ``u_atom.sum_a1``, where synthesis
builds part of the prefix adder as a ripple chain behind the size mask.
Inside the slice ``u_repl`` keeps +607.8 ps and its epoch unit +694.5 ps,
and the worst path leaving ``u_repl`` has +177.3 ps. The same unchanged
endpoints moved by hundreds of picoseconds from one RTL of the epoch unit
to the next:

=====================================  ========  =================  =======
Endpoint                               Before    First lower-edge   Kept
                                                 RTL                RTL
=====================================  ========  =================  =======
``u_atom.sum_a1``                      +248      +198               -186.5
Tracker entry 63 ``f_mem``             +196      -97                +48
``u_snp.job_keep[41][6]``              +438      -84                +303
=====================================  ========  =================  =======

Feeding the adder the untrimmed operands, which leaves the field of the sum
unchanged, took the adder to +22.5 ps, but the same run failed 4,113 other
endpoints in units whose RTL had not changed, worst -151.1 ps from
``u_snp.rsp_trk_q`` to ``u_snp.job_keep``, with -39.5 ps in the pipeline
and -33.8 ps in the eviction buffer. That change was not kept.

With the atomic operands trimmed at D3 and the add split into halves,
which changed only ``kl_data_mrg`` and ``kl_atom``:

=====================  =========  =========  ==========  ======  ======  ======
Target                 Cells      Registers  Area (µm²)  Est.    Report  Ends
=====================  =========  =========  ==========  ======  ======  ======
``make synth-slice``   495,642    94,416     230,534     +6      +3.1    0
=====================  =========  =========  ==========  ======  ======  ======

``make synth-slice`` passes, with the same figures in two runs in a row, and
took 86 s of CPU time and 1.4 GB of memory. No endpoint inside the atomic
unit has less than +328.4 ps. Its worst path runs from the old field
(``atom_field_d4[32]``) through the upper add with a carry in to
``u_atom.sum_high_plus_one_a1[31]``. The worst report path runs from the
P3 way (``u_pipe.p3_way``) to ``u_pipe.u_res.p4_m_in_range``, and the
latest path of the estimate from the victim line of P4 (``p4_vic_line``) to
the head of the stash queue (``u_stq.head``). Note that the slice margin of
+3.1 ps is well within the run-to-run movement above, while the margin of
the adder is not. Each half's carries were also tried as a parallel prefix
written out as logic. That gave the adder +612.8 ps, but the run failed 78
endpoints in unchanged units, worst -129.4 ps from the set register of the
tag array (``u_tag.pipe_stage_set``) to the class counts of the tracker
chain, so the plain adds were kept.

The RTL of commit ``ddb41c3`` adds the release draw in ``kl_repl`` to that
change, and these runs were of it:

=====================  =========  =========  ==========  ======  ======  ======
Target                 Cells      Registers  Area (µm²)  Est.    Report  Ends
=====================  =========  =========  ==========  ======  ======  ======
``make synth``         4,289,045  817,905                +5      -57.9   55
``make synth-slice``   496,069    94,432                 +6      +90.3   0
=====================  =========  =========  ==========  ======  ======  ======

``make synth-slice`` took 72 s of CPU time and 1.4 GB. Its worst report
path runs from the P3 way (``u_pipe.p3_way``) to
``u_pipe.u_res.p4_m_in_range``. ``make synth`` took 402 s of CPU time and
10.0 GB. Every failing endpoint of its report starts at the same-class
flag of the memory-grant arbiter (``u_trk.u_req.u_mgnt.pick_same_q``) and
ends at the offer's line (50) or write flag (5), in slices 1, 3, 4, 6 and
7. The flag selects the search mask in front of all 64 trackers, and its
net reaches every one of them before the search. The top-level units kept
fabric +276.3 ps, register block +330.9 ps, maintenance +479.7 ps and stash
+8.1 ps.

Two changes were tried for that path and not kept:

=====================================  ===================  ====================
Change                                 ``make synth``       ``make synth-slice``
=====================================  ===================  ====================
Both searches of the arbiter side by   -85.1 ps on 112      not run
side, the flag selecting the results   endpoints, all
                                       ``u_repl``
                                       ``qualify_next_p4``
The same, and the next epoch's ep1     +136.0 ps            -21.7 ps on 5
and ep2 qualified from the rises                            endpoints,
                                                            ``kl_mnt_walk``
                                                            cursor line
=====================================  ===================  ====================

The first moved the failure to the next-epoch qualify of the replacement
engine, from the empty-histogram escape value through the count of rises
into ``qualify_next_p4``. The second met the full-size report with +9 ps
on the estimate, but the slice report then failed in the maintenance
walker, from the range's first line (``first_q``) through the subtract of
the range span into ``cursor_line_q``. Neither unit had changed. The RTL
that meets ``make synth-slice`` was kept.

The way-wait hold of the trackers and the dropped-entry compare of the
eviction buffer then changed ``kl_trk`` and ``kl_evb``. These runs were of
commit ``b5265ec``, before commit ``e0e4669`` changed the size decode of
``kl_atom`` and ``kl_data_mrg``:

=====================  =========  =========  ==========  ======  ======  ======
Target                 Cells      Registers  Area (µm²)  Est.    Report  Ends
=====================  =========  =========  ==========  ======  ======  ======
``make synth``         4,276,422  817,905    7,772,328   +14     -91.7   33
``make synth-slice``   496,603    94,432     230,621     +13     +7.6    0
=====================  =========  =========  ==========  ======  ======  ======

``make synth`` took 415 s of CPU time and 9.4 GB. Its 33 failing report
endpoints are the priority masks of the stash unit's issue arbiters, 32 of
them from the write side's slot flags (``u_wr.slot_valid_q``) and one from
the read side's pending flags, the write-side path that failed once before
on the regulator RTL. The memory-grant arbiter no longer fails. The worst
report path of ``make synth-slice`` runs from the empty-histogram escape
value (``epoch_log2_up``) into the next-epoch qualify of ``kl_repl``
(``qualify_next_p4``), the path that the second change in the table above
had shortened.

These runs are of commit ``fd30b7e``, which adds the shared size decode of
commit ``e0e4669``:

=====================  =========  =========  ==========  ======  ======  ======
Target                 Cells      Registers  Area (µm²)  Est.    Report  Ends
=====================  =========  =========  ==========  ======  ======  ======
``make synth``         4,282,249  817,905    7,773,332   +3      +8.0    0
``make synth-slice``   502,708    94,432     230,991     +7      +46.5   0
``make synth-stash``   31,935     7,587      6,642       +158    +115.2  0
=====================  =========  =========  ==========  ======  ======  ======

All three targets pass. ``make synth`` took 528 s of CPU time and 9.9 GB,
``make synth-slice`` 91 s and 1.4 GB, and ``make synth-stash`` 5 s. The
worst report path of ``make synth`` runs from the register address of a
slice's register block (``u_sregs.req_addr_q``) to its read data
(``slice_regs_rdata``), and the latest path of its estimate from the victim
line of P4 (``p4_vic_line``) to the re-entry source of the tracker chain
(``trk_reent_src``). The top-level units keep fabric +343.6 ps, register
block +608.0 ps, maintenance +635.0 ps and stash +306.6 ps. The worst
report path of ``make synth-slice`` runs from the P3 code
(``u_pipe.p3_code``) to the data-read flag of P4
(``u_pipe.u_res.p4_data_rd``), and the latest path of its estimate from the
beat 1 flag of data out (``beat1_q``) to the data-out flit output.

Slice units alone
~~~~~~~~~~~~~~~~~

``make synth-unit-U`` times one unit with ``syn/kl_slice.sdc``, so every
port between units gets the 40% budget of the block boundary, which is more
than the slice leaves it. A failing path that starts at such a port is
therefore timed whole only by ``make synth-slice``. These rows are of the
far atomics RTL at commit ``e83fb00``.

=============================  ======  ======  =====  ===========================
Target                         Est.    Report  Ends   Failing paths
=============================  ======  ======  =====  ===========================
``make synth-unit-kl_atom``    +115    +46.9   0
``make synth-unit-kl_data``    +30     -30.0   18     ``trk_mrg_set`` to the
                                                      tracker queue through the
                                                      direct merge write
``make synth-unit-kl_dout``    +6      +192.1  0
``make synth-unit-kl_trk``     -30     -271.8  2,794  Every one from a port
                                                      (``ursp_flit``,
                                                      ``tag_trk_wr_ready``,
                                                      ``evb_trk_wr_ready`` and
                                                      others)
=============================  ======  ======  =====  ===========================

On commit ``b5265ec``, ``make synth-unit-kl_trk`` reports -332.6 ps
(-30,515 ps in total, 246 endpoints) with the block budgets on its ports,
against -196.9 ps on the release 1.1 RTL. ``make synth-unit-kl_repl`` meets
the clock with +166.4 ps on the RTL of commit ``ddb41c3``, and
``-kl_pipe`` and ``-kl_dout`` with +98.6 ps and +260.6 ps on the release
1.1 RTL. On the RTL of commit ``7469a1c``, with the atomic add split into
halves, ``make synth-unit-kl_atom`` reports -65.5 ps on 3 endpoints, all
from the operand ports into the upper add, which in the slice start from the
D3 registers of the merge slot. ``make synth-unit-kl_data`` reports -78.0 ps
on 70 endpoints there, all from ``trk_mrg_set`` to the tracker queue as
before. Both figures are of the RTL before commit ``e0e4669``. On commit
``fd30b7e``, ``make synth-unit-kl_atom`` reports the same -65.5 ps on 3
endpoints, and ``make synth-unit-kl_data`` -75.0 ps on 70 endpoints. The
layout of each unit is judged on its own constraints, below.

Layout results
--------------

``make pnr`` synthesizes each of the 17 slice units with
``make synth-unit-U`` when its netlist is older than the RTL, and lays it
out. WC is the slow corner and BC the fast one, and slack is the worst in
ps. Areas are of the standard cells and macros placed. Every row below
passes. No unit has a negative total slack, an unrouted net or a router
DRC violation.

These rows are of commit ``b5265ec``, with the way-wait hold in ``kl_trk``
and the dropped-entry compare in ``kl_evb``. The RTL of both units has not
changed since. ``kl_evb`` was laid out at the first attempt. The first
layout of ``kl_trk`` failed global routing with overflow where about 1,100
nets leave the unit along one stretch of its left edge, and the unit now
takes a core utilization of 36% (``pnr/config.mk``). Both routed netlists
were proved equal to the RTL with ``make equiv-kl_evb`` and
``make equiv-kl_trk``, with x values kept.

=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====
Unit           Cells    Macros  Area µm²  Setup  Setup  Hold   Hold   Result  Layout  Proof
                                          WC     BC     WC     BC
=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====
``kl_evb``     54,976   2       9,935     632    848    89.8   37.2   pass    3       20
``kl_trk``     312,343  20      44,060    145    565    51.5   29.7   pass    9       162
=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====

This row is of the RTL of commit ``7469a1c``, with the atomic operands
trimmed at D3 and the add split into halves, which changed only
``kl_data_mrg`` and ``kl_atom`` inside ``kl_data``. It was laid out with
``make pnr-kl_data PNR_CORES=2`` at the first attempt with the settings of
``pnr/config.mk``, and its routed netlist was proved equal to that RTL with
``make equiv-kl_data``, with x values kept. Layout is in minutes and Proof
in seconds of the whole make runs. The row of commit ``fd30b7e`` below
replaces it.

=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====
Unit           Cells    Macros  Area µm²  Setup  Setup  Hold   Hold   Result  Layout  Proof
                                          WC     BC     WC     BC
=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====
``kl_data``    72,908   48      142,246   490    1,179  78.5   30.5   pass    5       18
=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====

The cells fill 41.0% of the core, and hold repair added 26,360 buffers
(17,511 after the clock tree and 8,848 after global routing). The
reference holds one x constant, and the proof holds for every value it
takes. Commit ``e0e4669`` decodes the atomic operand size in one function
that ``kl_atom`` and ``kl_data_mrg`` share, and the same routed netlist was
proved equal to the RTL of that commit with ``make equiv-kl_data`` in 20 s.

This row is of commit ``fd30b7e``, whose ``kl_data`` RTL is that of commit
``e0e4669``. It was laid out with ``make pnr-kl_data PNR_CORES=4`` at the
first attempt with the settings of ``pnr/config.mk``, and a second layout
on 2 cores gave the same routed netlist. The routed netlist was proved
equal to the RTL with ``make equiv-kl_data``, with x values kept.

=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====
Unit           Cells    Macros  Area µm²  Setup  Setup  Hold   Hold   Result  Layout  Proof
                                          WC     BC     WC     BC
=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====
``kl_data``    80,735   48      142,896   444    1,167  91.0   30.9   pass    7       43
=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====

The cells fill 41.2% of the core, and hold repair added 35,242 buffers
(17,512 after the clock tree and 17,730 after global routing). The
reference holds one x constant, and the proof holds for every value it
takes.

This row is of the RTL that adds the release register to ``kl_repl`` and
the release draw to ``kl_repl_victim``. It was laid out with
``make pnr-kl_repl`` at the first attempt with the settings of
``pnr/config.mk``, and its routed netlist was proved equal to that RTL with
``make equiv-kl_repl``, with x values kept.

=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====
Unit           Cells    Macros  Area µm²  Setup  Setup  Hold   Hold   Result  Layout  Proof
                                          WC     BC     WC     BC
=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====
``kl_repl``    14,231   0       1,943     657    1,232  38.6   8.7    pass    1       9
=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====

The cells fill 42.6% of the core, and hold repair added 315 buffers (139
after the clock tree and 176 after global routing). The fast-corner hold
slack, 8.7 ps at a P5 state register (``rs_p5``), is less than the 10 ps
that repair keeps, but positive.

These three rows are of the regulator RTL. ``kl_mbw`` is a new unit, and
``kl_sregs`` and ``kl_trk`` changed for the regulator. Each was laid out
with ``make pnr-U`` and its routed netlist proved equal to that RTL with
``make equiv-U``, with x values kept, on a machine loaded with other jobs.
All three passed at their first layout with the settings of
``pnr/config.mk``.

=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====
Unit           Cells    Macros  Area µm²  Setup  Setup  Hold   Hold   Result  Layout  Proof
                                          WC     BC     WC     BC
=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====
``kl_mbw``     2,794    0       344       808    1,304  50.7   23.2   pass    1       6
``kl_sregs``   22,072   0       2,988     759    1,434  27.0   9.6    pass    2       25
``kl_trk``     316,495  20      44,123    185    561    70.3   13.6   pass    26      234
=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====

The cells fill 44.1%, 44.6% and 47.4% of the core. Layout is in minutes
and Proof in seconds of the proof alone. ``make synth-unit-kl_trk`` fails
on its own with the 40% port budgets of the block boundary, as it did in
release 1.1, and the layout, which is judged on the unit budgets of
``pnr/units.sdc``, meets the clock at both corners. The other thirteen
units keep their layouts of the same unit RTL, in the rows below.

These four rows are of the far atomics RTL with the timing fixes, at
commit ``9259474``. The RTL of ``kl_pipe`` and ``kl_dout`` has not changed
since, and ``kl_trk`` and ``kl_repl`` have newer rows above. Each unit was
laid out with ``make pnr-U PNR_CORES=4`` and its routed netlist proved
equal to that RTL
with ``make equiv-U``, with x values kept. All four passed at their first
layout with the settings of ``pnr/config.mk``. Layout is the time of the
whole ``make pnr-U`` run in minutes, and Proof that of the whole
``make equiv-U`` run in seconds, with its synthesis and reference.

=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====
Unit           Cells    Macros  Area µm²  Setup  Setup  Hold   Hold   Result  Layout  Proof
                                          WC     BC     WC     BC
=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====
``kl_repl``    13,375   0       1,829     631    1,221  46.1   10.0   pass    2       21
``kl_pipe``    24,886   0       3,445     535    765    16.7   7.7    pass    3       39
``kl_dout``    44,465   0       6,136     274    903    52.9   14.3   pass    5       34
``kl_trk``     302,414  20      42,779    217    600    81.0   29.6   pass    24      337
=============  =======  ======  ========  =====  =====  =====  =====  ======  ======  =====

The layouts took 119 s, 207 s, 286 s and 1,434 s, and a synthesis of the
full block ran on the same machine during most of the ``kl_trk`` layout. The
cells fill 42.8%, 46.1%, 43.9% and 47.3% of the core. Hold repair added 291
buffers in ``kl_repl``, 1,770 in ``kl_pipe``, 656 in ``kl_dout`` and 36,480
in ``kl_trk`` (28,846 after the clock tree and 7,634 after global routing),
against 15,284 in the layout of ``kl_trk`` before the far atomics. The three
macros that ``kl_trk`` adds hold the atomic operands (``u_stash.u_at_ram``).
The worst setup path of ``kl_trk`` at the slow corner ends at the output
``trk_fwd_tag``, and its worst hold slack at the fast corner is on the write
data of an operand macro. The fast-corner hold slack of ``kl_pipe``, 7.7 ps
at a P3 register, is less than the 10 ps that repair keeps, as it was in the
earlier layout of the unit (8.8 ps). The references of ``kl_repl`` and
``kl_trk`` each hold one ``x`` finding, and those of ``kl_pipe`` and
``kl_dout`` none.

These three rows are of the far atomics RTL at commit ``38e1534``. The RTL
of ``kl_ingress`` did not change after that commit, so its row also stands
for the present RTL, and ``kl_sregs`` and ``kl_data`` have the rows above.
Each unit was laid out with ``make pnr-U`` on 3 cores and its routed netlist
proved equal to that RTL with ``make equiv-U``.

===============  =======  ======  ========  =====  =====  =====  =====  ======
Unit             Cells    Macros  Area µm²  Setup  Setup  Hold   Hold   Result
                                            WC     BC     WC     BC
===============  =======  ======  ========  =====  =====  =====  =====  ======
``kl_ingress``   11,231   0       1,436     264    630    26.0   9.5    pass
``kl_sregs``     12,620   0       1,772     769    1,422  30.6   9.9    pass
``kl_data``      78,935   48      142,772   751    1,265  65.5   16.9   pass
===============  =======  ======  ========  =====  =====  =====  =====  ======

The layouts took 205 s for ``kl_ingress``, 139 s for ``kl_sregs`` and
1,164 s for ``kl_data``, on a machine loaded with other jobs. The cells
fill 46.2%, 46.3% and 41.1% of the core. In ``kl_data``, 32,147 of the
78,935 cells are hold buffers (17,791 added after the clock tree and 14,356
after global routing), against a synthesized netlist of 32,371 cells. Its
worst hold slack at the fast corner is on the chip enable of a data macro.

The rows below predate the far atomics, and the notes after the table say
which RTL they are of.

===============  =======  ======  ========  =====  =====  =====  =====  ======
Unit             Cells    Macros  Area µm²  Setup  Setup  Hold   Hold   Result
                                            WC     BC     WC     BC
===============  =======  ======  ========  =====  =====  =====  =====  ======
``kl_aux_arb``   315      0       30        611    806    29.4   14.0   pass
``kl_scrub``     226      0       27        871    933    31.7   13.5   pass
``kl_qos``       2,170    0       272       1,393  1,665  47.3   20.2   pass
``kl_mnt_walk``  3,385    0       480       651    846    25.7   9.8    pass
``kl_axim``      5,294    0       665       1,179  1,351  24.5   9.0    pass
``kl_stq``       11,105   0       1,483     1,328  1,440  29.9   11.5   pass
``kl_ingress``   11,171   0       1,439     261    625    22.9   8.4    pass
``kl_sregs``     11,943   0       1,703     906    1,432  28.3   9.5    pass
``kl_repl``      13,106   0       1,813     646    1,221  45.2   9.8    pass
``kl_pipe``      25,133   0       3,451     464    729    18.5   8.8    pass
``kl_snp``       26,957   0       4,320     993    1,079  46.3   10.5   pass
``kl_data``      77,612   48      142,402   691    1,243  104.0  25.4   pass
``kl_evb``       54,380   2       9,934     633    839    96.9   38.2   pass
``kl_dout``      44,024   0       6,054     282    904    31.1   9.4    pass
``kl_tag``       72,946   76      27,505    576    793    92.9   24.5   pass
``kl_trk``       291,769  17      40,580    167    538    88.0   31.4   pass
===============  =======  ======  ========  =====  =====  =====  =====  ======

Hold repair in ``kl_trk`` added 15,284 hold buffers, and its last layout
took 1,373 s on 4 cores (``make pnr-kl_trk PNR_CORES=4``), against 1,189 s
before on a less loaded machine. ``make equiv`` proves all 17 routed
netlists equal to the RTL they were laid out from, with the RTL's x values
kept (see the verification guide).

After the head read of ``kl_lib_fifo`` changed for depths that are not a
power of two, the six units that hold one (``kl_axim``, ``kl_stq``,
``kl_snp``, ``kl_evb``, ``kl_data`` and ``kl_trk``) were laid out again with
``make pnr-UNIT PNR_CORES=4``, and so were ``kl_aux_arb``, ``kl_scrub``,
``kl_mnt_walk`` and ``kl_repl``, to prove their routed netlists with x values
kept. Only ``kl_stq``, whose queue holds three entries, changed. The others
keep the read by index and gave the same figures as before. The rows of
``kl_data``, ``kl_dout`` and ``kl_pipe`` are of their RTL after the timing
changes above (commit ``c3399dd``): the hit read register at D0, the data-out
flag pick and the copy of the maintenance flag. ``kl_pipe`` and ``kl_dout``
passed at their first layout. The first layout of ``kl_data`` failed hold at
the fast corner by 8.9 ps (19.2 ps in total) on the address and write-data
pins of its macros, so ``pnr/config.mk`` gives ``kl_data`` a hold margin of
60 ps (``HOLD_SLACK_MARGIN``), after which it passed twice with the same
figures, in 13 and 11 minutes. ``make equiv`` proved the three routed
netlists equal to that RTL with x values kept: ``kl_pipe`` in 74 s,
``kl_dout`` in 103 s and ``kl_data`` in 66 s. The reference of ``kl_data``
holds two x constants, which the reference gives two selects for the case
in which none of their conditions holds, and the proof holds for every
value they take.

Where a unit also has a row in the tables above, that row is of newer RTL
and replaces the one in this table. The eight units without such a row
(``kl_aux_arb``, ``kl_scrub``, ``kl_qos``, ``kl_mnt_walk``, ``kl_axim``,
``kl_stq``, ``kl_snp`` and ``kl_tag``) were not laid out again, because
neither their modules nor the library modules that they hold changed after
commit ``c3399dd``. The far atomics added names to ``kl_msg.vh``,
``kl_regmap.vh`` and ``kl_slice_defs.vh`` and moved the fields of the up and
down data messages (``UDAT_*``, ``DDAT_*``), and none of the eight units
reads an added or moved name. The full-size block is not laid out, and
neither is the top level outside the slices (fabric, register block,
maintenance engine and stash unit), which only ``make synth`` times.
