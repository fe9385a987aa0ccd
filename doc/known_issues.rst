Known issues
============

Every test that fails today, every target that is missed or not yet measured, and every feature
or weakness still open is listed here, each with its reason. A failing test is named as
``mode:bench:test``, and ``make test`` reports it as a known failure instead of failing the run.
A formal task is named as ``formal:harness/file:task`` and a coverage figure as
``coverage:what``, and their runners treat them the same way.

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
* 400 MHz on ASAP7 is not shown. The full-size design has no whole-chip cell count, area or
  timing. A full-size ``make synth`` of an intermediate merge (the register, fetch, DMA, PRP,
  MSI-X and cache changes, without the tracker, lifecycle and admin slot changes) was killed by
  the kernel at 5.0 GB when the shared machine ran out of memory during technology mapping. A
  second run of the same merge was still in ABC mapping of ``bnv_arb_fn`` after about 90 minutes
  of wall clock when this list was written. The unit figures below come from ``make synth-unit``
  at the slow corner, after the flow's buffering step and before placement. Every run waited for
  one of three synthesis slots on a machine shared with eight other jobs, and most runs of this
  round never started, so several units are timed only on an earlier RTL or not at all.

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
  - ``bnv_track`` -182 ps (TNS -12.6 ns) in the wait lists' function pick, on the RTL before the
    wait lists kept the head's function in a register of their own. The changed tracker has not
    been synthesized.
  - ``bnv_prp`` -609 ps (TNS -454.6 ns) on the RTL before this round's changes, from ``fn_bme``
    through the list fetch's context choice to ``prp_tx_hdr``, then ``calc_page_left_q``
    (-430 ps), ``prp_atc_rel`` (-414 ps) and ``rd_addr_q`` (-370 ps). The list read's header and
    the epoch release now leave from registers, and the block pick reads bus mastering and the
    generation from flags registered a cycle earlier. The changed unit has not been timed.
  - ``bnv_dma_c2h`` -790 ps from a context's function input to ``take_valid`` on an RTL two
    changes old. Both planners now copy the picked context's segment in stage 0, so ``take_valid``
    depends only on ``offer`` and the ready inputs. Not timed since.
  - Met: ``bnv_regs`` +691 ps, ``bnv_fetch`` +612 ps, ``bnv_cpl_msix`` +330 ps, ``bnv_life``
    +792 ps (before the bus master check during an enable), and from earlier probes without the
    buffering step ``bnv_pcie_tx`` +562 ps, ``bnv_fw_regs`` +605 ps and ``bnv_pcie_rx`` +1,439 ps.
    The -4,883 ps decode of an earlier ``bnv_regs`` probe (one OR3 driving 1,272 loads) is gone,
    because the CC, AQA, ASQ and ACQ arrays now have a one-hot read select and a registered
    one-hot write enable.
  - Not timed: ``bnv_cpl`` (the rest of the completion engine), ``bnv_atc``, ``bnv_qctx`` and
    ``bnv_dma_queue``. The last mapping of ``bnv_atc`` was stopped after 40 minutes.
* ``make pnr`` of the reduced-size configuration (4 functions, 16 pool pairs, 256 tags) was
  started at the start of this round on the design as it was then. Its synthesis passed the
  memory check and finished after 3 hours of wall clock (7,422 CPU-seconds, mostly ABC) with
  940,746 cells in 176,897 square microns, and the flow went on to floorplan. It had not reached
  placement when this list was written, so there is no routing, DRC or slack figure at either
  corner. At this cell count the reduced size is far past the flow's 40,000-cell guide, and a
  unit-by-unit layout is the likely next step.

Checks
------

* ``coverage:cover_points``: ``make coverage`` on the data of the last run of ``make test`` hit
  91 of the test plan's 100 cover points, with 97.6% of lines and 95.8% of branches. A failing
  test leaves no data. The misses were resets in less common function states: abrupt shutdown
  while shutting down or fatal, CC.EN cleared while enabling, resetting or shutting down, FLR
  and VF disable while disabled, VF disable while fatal, and bus master cleared while enabling.
  The state tests added since (``shutdown_to_abrupt``, ``fatal_shutdown``,
  ``cc_clear_enabling``, ``cc_clear_resetting``, ``cc_clear_shutdown``, ``flr_disabled``,
  ``vf_disable_disabled`` and ``vf_disable_fatal``) pass and hit the first eight on their own
  coverage data. Bus master cleared while enabling is reached only by ``bme_enabling`` and
  ``bme_table_clear``, which fail, so it stays a miss until the lifecycle fault is fixed.
  ``make coverage`` over the whole list has not been run since. Command Abort
  Requested is counted on XFER_DONE with the other XFER_DONE statuses, because the block never
  writes it into a CQE (an aborted command completes with Command Aborted due to SQ Deletion, or
  with no CQE when its function is reset).
* ``make formal`` has not been run on the final design with this round's tasks, because not enough
  machine time was left for it. The new one-CQ harness (``bmc_full_cq2`` and
  ``cover_full_cq2``, depth 28) and the share cover with swapped weights (``cover_two_3_1``) have
  not run under SymbiYosys at all. The one-CQ harness passed every assertion in a simulation of
  20,000 random seeds, and the share covers reached their targets when run alone before the
  arbiter's pick was registered. Whether ``bmc_full_cq2`` ends within its 900 s limit is not known.
* Once it runs, the full-CQ rule is checked to depth 28 on one 2-entry CQ, which passes one wrap,
  because the third CQE can leave at step 25. That harness has two tags, no translation, no
  interrupts and no deletes. With three CQs, translation and deletes it is checked only to depth
  15, where a 2-entry CQ takes one CQE and a 4-entry CQ fills without wrapping. The ring rules have
  no unbounded proof. abc pdr was still undecided after about seven minutes on one 2-entry CQ,
  and k-induction would need lemmas that tie the CQ pointer RAM, the function rings and the
  transmit queue to the harness's view of each tag, which have not been written.
* The full-CQ rule and the host's phase check have no concurrent assertion. In simulation only the
  host model of the testbench checks them, because the completion engine does not see the host
  head and the arbiter's head copy also moves on doorbells that a faulty host writes.
* The share bound is proved for weights 1 and 3, 1, 3 and 8, and 8, 8 and 1, at QSCALE 1 only, and
  it is far from tight. Since an express grant is at most one quantum, the difference for weights 1
  and 3 stays between 0 and 13 against the proved -32 and 34 (in simulation and a cover search up to
  step 29), and for weights 3 and 1 it reaches -10. A tighter bound (a credit floor of minus the
  weight instead of -8) has not been proved.
* The doorbell harness is bounded to depth 12. Its pdr proofs did not finish within their time limit
  and were taken out of the task list, and k-induction with strengthening invariants has not been
  tried. At depth 12 ``bmc_progress`` cannot fail, because no event can be older than 11 cycles
  there and its bound is 32, so the progress of doorbell events is not checked formally. A run of
  the progress task to depth 40, where the bound can be passed, has not been made yet. The
  simulation twin (``a_db_in_time``) checks the same 32-cycle bound for every event that leaves.
* M13 inverts the reset branch of the block in ``rtl/bnv_prp_fetch.sv`` that holds a list read
  while the transmit side is not ready. It has survived every PRP unit test since the list-read
  header became a register, so ``make mutants`` fails. With the mutant the fetcher can offer
  another context's read before the first one is taken, and no assertion watches the handshake
  between the fetcher and the header register. It needs a test with transmit backpressure on list
  reads or a stable-payload assertion on that handshake.
* M33, drawn in this round, lets the DMA engine's PRP request pointer move on a ready without a
  request and on a request that is not taken (``rtl/bnv_dma.sv``). It survives every DMA unit
  test, so ``make mutants`` fails. No test seems to hold the PRP engine's ready low under a
  request, and no assertion checks that the request stays stable until it is taken.
* The mutation table has one waived row, M25. It is equivalent by reasoning (a context's error
  flag is read only while the context is busy, and allocation clears it), but no miter proof has
  been written for the DMA engine. A miter of the whole engine would have to relate the state of
  both data movers, and one that cuts them would need assumptions on what they report. M04 is
  killed by the arbiter checker's assertion that stage C follows stage B (``arb:race``). M18 is
  proved by eqy and M27 by an induction miter, both under ``dv/mutants/eqy``, which the mutation
  runner runs. M31 left the table because its line is gone.
* Mutant M22 (the read mover's rotating tag search in ``bnv_dma_h2c``) has lost its line,
  because the search was rewritten as two shallow find-first searches in the same order.
* The last run of ``.ci/run`` on a clean clone (six jobs on the 8-core development machine,
  shared with other work) stopped after ``make test`` because three tests failed that were not
  listed: ``bme_cutoff`` on two seeds, from a reference model that still allowed only four fetch
  reads per SQ, and ``coal_vector``, from the model's rule for coalescing by count. Both model
  rules are corrected. So that run measured no coverage, formal or mutants. Its top-level build took 817 seconds (765 CPU-seconds), the
  top-level tests 5,527 CPU-seconds with the longest at its 1,500-second limit
  (``fairness_link``), and the unit benches 1,746 CPU-seconds to build and 62 to run. The runner
  estimates 52 minutes on two cores for the top-level list and 17 for the unit list. With
  elaboration, formal (about 660 CPU-seconds in one earlier run) and mutants, a two-core run is
  estimated at about one and a half hours, inside the two-hour limit but not well inside it, and
  the run on this machine takes about an hour against the half-hour aim.
* Since that run, unit benches compile their model as one file and share one build of
  Verilator's runtime library, the top-level build counts lines and branches in the RTL only, and
  the fair-share feeders wait out a full SQ with one timed wait. ``.ci/run`` has not been run
  again. On the development machine at a load of 20 to 40, the whole unit list took 1,286
  CPU-seconds to build and 59 to run (200 passed), and the runner estimates it at 11 minutes on
  two cores. Three benches built by the old and the new runner under the same load took 53 and 25
  CPU-seconds (``fetch``), 103 and 64 (``cpl``) and about 126 and 74 (``arb``). The top-level
  build took 731 CPU-seconds, about as before. ``read_4k`` ran the same 29,830 cycles in 16.4
  CPU-seconds against 21.7 on a build from before these changes, with the same RTL line and branch
  counts and the same 100 cover points, and ``fairness`` passed with the same figure (2.88%) in
  70 CPU-seconds. Formal, lint, elab and the mutants were not run, except mutant M10, which was
  killed in 35 CPU-seconds with the shared runtime. ``fairness_link`` simulated about 2,050
  cycles per CPU-second in its measured windows against 1,370 on the build from before, and
  finished in about 880 CPU-seconds.
* If the top-level tests speed up as ``read_4k`` did, the list takes about 4,200 CPU-seconds, and
  ``make test`` about 52 minutes on two cores against about 68 before. With formal (660 CPU-seconds)
  and the mutants, whose time has not been measured, a two-core run is still estimated at more
  than an hour. ``.ci/run`` now prints its own estimate for every target and for the whole run.
* Line instrumentation of the RTL still costs a large share of the top-level simulation time. A
  build without any instrumentation ran ``read_4k`` in 9.5 CPU-seconds against 16.7 on the
  instrumented build of that time. Per-cycle loops in the RTL add to it, for example the
  arbiter's loop over all 1,088 SQs in ``bnv_arb_sq``, which increments a branch counter in every
  iteration.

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
* Every 4,096-entry array is 32 register-file macros deep whatever its width, so the tracker's
  free list, wait-list links and sweep copy (12 to 34 bits wide) leave most of their 64-bit
  macro words unused. The tracker holds 288 macros.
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
