Known issues
============

Every test that fails today, every target that is missed or not yet measured, and every feature
or weakness still open is listed here, each with its reason and its figure. A bullet that begins
with the name of a failing test in double backquotes, such as ``top:top:random_err`` (``long:top``
for the list of ``make test-long``), makes the runner report that test as a known failure instead
of failing the run. A formal task that fails, times out or stays undecided is named the same way
as ``formal:harness/file:task``, and a missed coverage figure as ``coverage:`` followed by
``lines``, ``branches`` or ``cover_points``. A tool error or missing result data fails the run
whether it is listed or not.

Failing tests
-------------

* ``top:top:random_err``: all six seeds pass on the shipped design, but one earlier run of
  ``seed_gentle_rain`` hung a CC.EN reset of function 43 (CSTS still 1h 60,000 cycles after the
  write, with an SQ fetch MRd leaving after the function's ABORT). It has not reproduced since and
  its cause is unknown, so the test stays listed until it is found. Reading the lifecycle's reset
  sequence and the fetch engine found one window. An MRd that the fetch engine loads into its
  output register in the last cycle before the function enters its reset stays offered under the
  handshake rule, and ABORT needs at least four more cycles to reach the back end, so under a TX
  stall the MRd leaves after ABORT. This is allowed, and its completion is dropped when it
  arrives, so the window does not explain the hang. Function 43 had no faulty completions in that
  test, so a quarantined fetch slot is not the cause either.
* ``top:top:fairness_link``: the link-bound fair share misses its target. In a run of the test
  alone on a loaded machine (1,086 seconds of wall clock, about 880 CPU-seconds, 1.83 million
  cycles) the worst deviation was 52.93% (function 8, weight 1, 87 commands against a share of
  56.9 in window 0) and 38.87% in window 1. In window 0, functions 0 to 7 dispatched 78, 156, 234
  and then 312 commands for every weight from 4 to 8, so the shares follow the weights up to 4
  and stay flat above it. Every SQ stayed backlogged, and the link moved one 4 KiB read every 104
  cycles. The test gives each function a ``SHARED_CAP`` in proportion to its weight (7 for
  weight 1, 56 for weight 8), so each function's tracker cap alone does not give equal counts
  above weight 4. What sets the flat part has not been found. In the last full ``make test`` the test ran
  into its 1,500-second wall-clock limit (1,298 CPU-seconds) beside the rest of the list.

Targets
-------

* Throughput with 128 KiB reads (90% of the link's payload bandwidth) is met (100.0%, see the
  README), but the figure is taken while every one of the 4,096 commands is part-way through its
  data. The back end hands out 4 KiB XFERs of all of them in turn, so the first 128 KiB command
  would complete only after most of the 512 MiB has moved (about 13 million cycles), and the
  window holds no SQE fetch, CQE or interrupt of these commands. These add a few beats per
  128 KiB.
* 128 KiB writes run at queue depth 4, not 64, because the host model builds every write's data
  ahead and 4,096 commands of 128 KiB would need 512 MiB of it. They reach 62.3% of the link
  payload rate with about 54 host reads of 512 bytes in flight, close to the 32 KiB completion
  buffer. There is no target for writes.
* Latency within 400 cycles at p99 while 63 functions are saturated is met (39 cycles, see the
  README). The load at queue depth 64 fits in the tracker, so its SQs are mostly empty and the
  arbiter serves only refills. A load with every SQ kept full, as in ``fairness``, is not
  measured.
* Fair share within 5% over every 16,384-command window: met in the arbiter-bound regime
  (``fairness``, 2.88% at worst) and missed in the link-bound regime (``fairness_link``, 52.93%
  at worst, see Failing tests).
* The arbiter-bound ``fairness`` run moves 0.250 commands per cycle, half the scheduler's grant
  rate, so something downstream of the arbiter sets its pace and the regime does not load the
  scheduler alone.
* FLR containment is met with all 62 other VFs running the 4 KiB read load
  (``flr_containment_full``: FLR done 5,983 cycles after ABORT_ACK, every other function within
  4.26% over 300,000-cycle windows) and with 8 loaded functions (``flr_containment``, 2.54%). The
  margin of the full-size test is small. Its worst function completed 47 and 45 commands in the
  two windows, so one command is about 2%, and the figure was 2.17% before the admin tracker slots
  and the register and fetch changes. A function gets only about 16 commands in a
  100,000-cycle window at full load, so the full-size test uses 300,000-cycle windows to resolve
  5% per function. The many-resets case (``flr_crowd``) is met at 8,646 cycles.
* 400 MHz on ASAP7 is not shown. The full-size design has no whole-chip cell count, area or timing.
  A full-size ``make synth`` of an intermediate merge (the register, fetch, DMA, PRP, MSI-X and
  cache changes, without the tracker, lifecycle and admin slot changes) was killed by the kernel at
  5.0 GB when the shared machine ran out of memory during technology mapping. A second run of the
  same merge was stopped after 85 minutes of wall clock, still in ABC mapping of ``bnv_arb_fn``, to
  free the machine for unit runs of the final RTL. This is the third full-size run that has not
  finished. The unit figures below come from ``make synth-unit`` at the slow corner, after the
  flow's buffering step and before placement, on the shipped RTL unless stated.

  - ``bnv_arb_fn`` -942 ps at 16 functions, from the generation compare through the candidate
    vector to a pop strobe with a fanout of 306. A registered scheduler pick (-145 ps at the full
    64 functions, TNS -8.2 ns, from the ``fw_fn_cfg`` inputs into the per-function limits) was
    built and passed the arbiter bench, ``fairness`` (3.71%) and ``rate_limit``, but it was not
    merged, because it conflicts with the admin tracker slots in the same module and the two have
    not been built together.
  - ``bnv_dma_h2c`` -199 ps (TNS -7.3 ns, 42,613 square microns), from ``p1_addr_q`` through the
    MRRS length and the line check to ``take_valid``, most of it the buffer tree of ``p1_take``.
    Next are ``err_ctx`` and ``drop_ctx`` (-197 ps), ``bytes_valid`` (-141 ps), ``axi_awaddr``
    (-140 ps, from the writer's tag through the 160-entry tag table) and ``bytes_func`` (-125 ps).
    The unit is 182,535 gates before mapping, most of it the 160-entry read tag table in flops
    read through five ports and the 64 x 160 decode of ``h2c_fn_busy``, and its synthesis took
    113 minutes of wall clock. A take decided a cycle earlier, a registered error report and the
    AXI address in RAM behind the wrapper would remove the failing paths.
  - ``bnv_dma_c2h`` -147 ps (TNS -0.1 ns), only on the path from the input ``dma_tx_wr_ready``
    straight through to the output ``take_valid``, which a unit run gives 40% of the period
    because both ends carry the 30% port budget. Register paths meet with +224 ps. Whether the
    path fails at the top level depends on the sender of that ready, which has not been timed
    with it.
  - Met: ``bnv_prp`` +170 ps (-609 ps before the registered list-read header),
    ``bnv_dma_queue`` +622 ps, ``bnv_regs`` +691 ps, ``bnv_qctx`` +727 ps,
    ``bnv_cpl_msix`` +330 ps, ``bnv_life`` +792 ps (before the bus master check during an enable),
    and from earlier probes without the buffering step ``bnv_pcie_tx`` +562 ps, ``bnv_fw_regs`` +605
    ps and ``bnv_pcie_rx`` +1,439 ps. The -4,883 ps decode of an earlier ``bnv_regs`` probe (one OR3
    driving 1,272 loads) is gone, because the CC, AQA, ASQ and ACQ arrays now have a one-hot read
    select and a registered one-hot write enable.
  - Not timed at the current RTL: ``bnv_track`` and ``bnv_fetch`` since the express lane, the
    masked and lane RAMs and the shared link list (before them ``bnv_track`` met with +294 ps and
    ``bnv_fetch`` with +612 ps). A word-level count gives ``bnv_track`` 190 register-file macros
    (288 before) and ``bnv_fetch`` 59.
  - Not timed: ``bnv_cpl`` (the rest of the completion engine) and ``bnv_atc``. The last mapping of
    ``bnv_atc`` was stopped after 40 minutes.
* ``make pnr`` of the reduced-size configuration (4 functions, 16 pool pairs, 256 tags) was
  started on the design as it was before the timing changes listed above. Its synthesis passed the
  memory check and finished after 3 hours of wall clock (7,422 CPU-seconds, mostly ABC) with
  940,746 cells in 176,897 square microns, and the flow went on to floorplan. It had not reached
  placement when this list was written, so there is no routing, DRC or slack figure at either
  corner. At this cell count the reduced size is far past the flow's 40,000-cell guide, and a
  unit-by-unit layout is the likely next step.

Checks
------

* ``.ci/run`` does not meet its half-hour aim, and on two cores it is not well inside the two-hour
  limit of CI. One clean-clone run of this design on the 8-core development machine, beside the
  layout run and five unit timing runs, passed in 3,346 seconds of wall clock and 15,772
  CPU-seconds: ``make lint`` 46 seconds, ``make elab`` 192, ``make test`` 1,844 (11,366 CPU-seconds,
  of which the top-level build took 791, with the longest test at 1,500 seconds of wall clock), ``make coverage`` 5, ``make
  formal`` 299 (941 CPU-seconds) and ``make mutants`` 960 (3,197 CPU-seconds). Its own estimate for
  two cores is 133 minutes, 94 of them for ``make test``. The top-level list grew by the state and
  first-access tests, and ``fairness_link`` (1,289 CPU-seconds to its wall-clock limit) and
  ``flr_containment_full`` (about 900) are long. The CPU figures were taken under load and run about
  25% above those of a quiet machine, so a quiet two-core run would take about 105 minutes by the
  same estimate.
* Line instrumentation of the RTL still costs a large share of the top-level simulation time. A
  build without any instrumentation ran ``read_4k`` in 9.5 CPU-seconds against 16.7 on the
  instrumented build of that time. Per-cycle loops in the RTL add to it, for example the
  arbiter's loop over all 1,088 SQs in ``bnv_arb_sq``, which increments a branch counter in every
  iteration.
* The full-CQ rule is checked to depth 28 on one 2-entry CQ, which passes one wrap, because the
  third CQE can leave at step 25. That harness has two tags, no translation, no interrupts and no
  deletes. With three CQs, translation and deletes it is checked only to depth 15, where a 2-entry
  CQ takes one CQE and a 4-entry CQ fills without wrapping. The ring rules have no unbounded
  proof. abc pdr was still undecided after about seven minutes on one 2-entry CQ, and
  k-induction would need lemmas that tie the CQ pointer RAM, the function rings and the transmit
  queue to the harness's view of each tag, which have not been written.
* The full-CQ rule and the host's phase check have no concurrent assertion. In simulation only the
  host model of the testbench checks them, because the completion engine does not see the host
  head and the arbiter's head copy also moves on doorbells that a faulty host writes.
* The share bound is proved for weights 1 and 3, 1, 3 and 8, and 8, 8 and 1, at QSCALE 1 only, and
  it is far from tight. Since an express grant is at most one quantum, the difference for weights 1
  and 3 stays between 0 and 13 against the proved -32 and 34 (in simulation and a cover search up to
  step 29), and for weights 3 and 1 it reaches -10. A tighter bound (a credit floor of minus the
  weight instead of -8) has not been proved.
* The doorbell harness is bounded to depth 12. Its pdr proofs did not finish within their time
  limit and were taken out of the task list, and k-induction with strengthening invariants has not
  been tried. At depth 12 ``bmc_progress`` cannot fail, because no event can be older than 11
  cycles there and its bound is 32, so the progress of doorbell events is not checked formally.
  The simulation twin (``a_db_in_time``) checks the same 32-cycle bound for every event that
  leaves.
* The mutation table has two waived rows, the most allowed. M25 is equivalent by reasoning (a DMA
  context's error flag is read only while the context is busy, and allocation clears it), but no
  miter proof has been written for it. A miter of the whole DMA engine would have to relate the
  state of both data movers, and one that cuts them would need assumptions on what they report.
  M33 lets the DMA engine's PRP request pointer also move in cycles without a taken request. The
  PRP engine's ready is its run flag, high in every cycle after reset, so the pointer moves only
  in idle cycles too, every pointer value offers a legal context, and no bench can hold that
  ready low. Its equivalence has not been proved either.
* M22 and M32 left the table because their lines are gone (the DMA read mover's and the MSI-X
  engine's rotating searches were rewritten), and M05 for the same reason. M33 to M36 were drawn
  in their place, so the table holds 30 rows again.

Weaknesses
----------

* An SQ is granted again only while fewer than 32 of its SQEs are in fetch, so one SQ gets at
  most about 32 commands per host round trip. With weight 1 and ``QSCALE`` 1 each grant carries
  one or two SQEs, so such a function spends a fetch slot and a read header on every command or
  two. A larger ``QSCALE`` gives larger reads.
* The translation cache's 32 MSHRs are shared with a cap of 8 per function, so four functions
  missing at once make a fifth function's misses wait (its hits are unaffected).
* A function with ATS enabled has one CQ page translation in flight at a time. CQEs on the same
  page share it, but a function whose consecutive CQEs go to different CQ pages gets at most one
  CQE per translation round trip.
* The tracker's grant queue for event slot requests now holds one grant per function, but no
  test drives more than 16 functions with full admin CQs at once.
* The sweep is one of eight sources of the tracker's entry pipeline and waits while an XFER is
  queued toward the DMA engine, so under heavy load a lap takes longer than 4,096 cycles. The lap
  time under saturation has not been measured.
* Each function's four admin tracker slots come from the shared pool, so while every shared slot
  is held (every function at 32 + ``SHARED_CAP``, at the reset values) an admin command waits
  until any function frees one. A fifth admin command in flight, for example a fifth
  Asynchronous Event Request, takes one of the function's I/O slots until an admin command
  completes.
* Hardware admin commands wait while function resets or enables use the queue context store, so a
  stream of resets of other functions delays a Create or Delete by one queue clear per reset. The
  length of such a delay has not been measured.
* The fetch engine takes 7 cycles from grant to MRd (5 before its timing stages), and idle
  doorbell-to-dispatch latency went from 30 to 32 controller cycles.
