Testbench and tests
===================

The top-level testbench ``kl_tb`` places one ``kl_llc`` with its four build
parameters and surrounds it with models written from the interface
specification. Every model is a plain class in ``kl_tb_pkg``
(``dv/tb``), and every test is a class in ``kl_test_pkg`` (``dv/tests``).
The testbench reaches the block only through its ports and through the probe
wires of each slice, which it samples as observation points.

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
   * - Probe monitor (``kl_probe_mon``)
     - One per slice. Passes admissions, results and retirements to the
       scoreboard and times each result against its admission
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
-------------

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

Core model
----------

A core sends ``RD_SHARED`` or ``RD_UNIQUE`` from I, ``UPGRADE`` from S,
``WRITEBACK`` from M and ``EVICT`` from E or S, and it keeps at most one
request per line outstanding. Its schedule is either directed, through
``issue()``, or random. The random schedule picks a line from the core's
address pool and chooses the request by the line's state with the weights
of ``kl_core_cfg``. Stores happen at random in lines held in E or M, or at
once on a grant when ``store_on_grant`` is set, and each store is reported
with ``core_store``. A directed request whose line has changed state by the
time it leaves is adjusted as a core would do it (an ``UPGRADE`` from I
becomes ``RD_UNIQUE``) or skipped.

After reset the core returns its initial SNP down, RSP down and DAT down
credits (4, 4 and 8 unless the test changes them, at most 15) and then one
credit per flit it takes. With ``credit_delay_pct`` set, a share of the
returns is delayed by up to ``credit_delay_max`` cycles. A line whose two
data beats disagree on the error flag is reported, and the line is treated
as bad.

The core model checks what it can know on its own. A response or data beat
for a request ID that is not outstanding, ``COMP`` for a line that a snoop
has already invalidated, ``DATA_S`` for ``RD_UNIQUE`` or ``UPGRADE`` and a
second beat without a first are errors.

Memory model
------------

A read returns its two beats ``rd_latency`` cycles after its address is
accepted (128 by default, 0 gives the next cycle), and a write is answered
``wr_latency`` cycles after its last data beat. Ready and valid signals can
be withheld at random on every channel. Read data is never interleaved
between bursts, and a valid stays high until it is taken. A burst that is
not one line (length 1, size 5, INCR, line-aligned) is an error.

Errors are injected by line (``rd_err_line``, ``wr_err_line``) or at a rate
in percent, as ``SLVERR`` or ``DECERR``. A read with an error returns random
data. A write with an error leaves the backing store unchanged, because the
specification says the line is lost.

Scoreboard calls
----------------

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

Within one cycle the probes are reported first, then the memory ports, then
the cores in core order. A reset in mid-test starts a new scoreboard and
clears the backing store, because the block loses every line on reset.
Errors counted by the scoreboard that was replaced still count in the
verdict.

Watchdog and end of test
------------------------

The environment fails the test when nothing moves for 20,000 cycles while a
request, a burst or a tracker is outstanding. At the end of a test, random
traffic stops and the environment waits until every core is idle, every
burst is answered and every tracker has retired. It then calls
``final_check`` and adds up the errors.

Measurements
------------

Read-hit latency counts from the cycle before ``probe_adm_valid`` (the
acceptance cycle) to the cycle in which the first DAT down beat of that
tracker is valid at the requesting core's port. Only lookups whose result is
a hit for ``RD_SHARED`` or ``RD_UNIQUE`` count. Data-out busy is the number of
DAT down beats carrying a slice's ID, over all core ports, divided by the
cycles of the measuring window.

Tests
-----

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
   * - ``tb-hit-latency``, ``tb-hit-latency-s8``
     - 2, 64, 8, 4 and 8, 256, 16, 16
     - Unloaded read hits in every slice reach the core within 12 cycles of
       acceptance
   * - ``tb-random``, ``tb-random-s8``, ``tb-random-s1``
     - 4, 128, 8, 16 and 8, 64, 16, 16 and 1, 64, 16, 8
     - Random requests and stores from every core in four classes over
       crowded sets, checked by the scoreboard
   * - ``tb-backpressure``
     - 2, 128, 16, 8
     - Random traffic with ready and valid withheld on every memory channel
       and delayed credit returns from every core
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
   * - ``tb-hit-bandwidth``
     - 8, 256, 16, 16
     - Each slice's data-out channel is busy in at least 90% of cycles under
       read hits from every core
   * - ``tb-hit-isolation``
     - 8, 256, 16, 16
     - Core 0's 99th-percentile hit latency stays within twice its unloaded
       value while 15 cores stream misses in their own classes
