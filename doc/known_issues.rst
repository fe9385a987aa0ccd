Known issues
============

Every test that fails today, every target that is missed or not yet measured, and every feature
or weakness still open is listed here, each with its reason. A failing test is named as
``mode:bench:test``, and ``make test`` reports it as a known failure instead of failing the run.
A formal task is named as ``formal:harness/file:task`` and a coverage figure as
``coverage:what``, and their runners treat them the same way.

Failing tests
-------------

* ``top:top:random_err``: all six seeds pass on the shipped design, and again each on one build
  with the admin tracker slots, the bus master check during an enable and the reset priority in
  the queue context store (run with twice the list's wall-clock limit on a loaded machine, 41 to
  62 CPU-seconds each), but one earlier run of
  ``seed_gentle_rain`` hung a CC.EN reset of function 43 (CSTS still 1h 60,000 cycles after the
  write, with an SQ fetch MRd leaving after the function's ABORT). It did not reproduce on later
  builds and its cause is unknown, so the test stays listed until it is found. Reading the
  lifecycle's reset sequence and the fetch engine found one window. An MRd that the fetch engine
  loads into its output register in the last cycle before the function enters its reset stays
  offered under the handshake rule, and ABORT needs at least four more cycles to reach the back
  end, so under a TX stall the MRd leaves after ABORT. This is allowed, and its completion is
  dropped when it arrives and frees the slot one host round trip later, so the window does not
  explain the hang. Function 43 had no faulty completions in that test, so a quarantined fetch
  slot (see Weaknesses) is not the cause either. The CC.EN resets
  after a normal shutdown that hung on ``seed_amber_hill``, ``seed_quiet_brook`` and
  ``seed_tidal_reed`` came from quarantined read tags that still counted as busy, and they no
  longer count.
* ``top:top:fairness_link``: the test now finishes inside its 1,500-second limit (1,086 seconds
  of wall clock and about 880 CPU-seconds on a loaded machine, 1.83 million cycles) and misses
  the share. The worst deviation is 52.93% (function 8, weight 1, 87 commands against a share of
  56.9 in window 0) and 38.87% in window 1. In window 0, functions 0 to 7 dispatched 78, 156, 234
  and then 312 commands for every weight from 4 to 8, so the shares follow the weights up to 4
  and stay flat above it. Every SQ stayed backlogged, and the link moved one 4 KiB read every 104
  cycles. Whether the tracker caps, which give each function its 32 reserved slots plus a shared
  part in proportion to its weight, or the scheduler set this has not been found.
* ``top:top:bme_table_clear``: ``fn_bme`` of function 12 falls 141 cycles after its CC.EN = 1 was
  taken, while the enable waits for the queue table clear that follows ``rst_n``. CSTS reads
  0000_0001h 20,000 cycles later and no EV_FATAL is raised. This is the fault of
  ``bme_enabling`` with a window of hundreds of cycles instead of a few.

Targets
-------

* Throughput with 128 KiB reads (90% of the link's payload bandwidth) is met (100.0%, see the
  README), but the figure is taken while every one of the 4,096 commands is part-way through its
  data. The back end hands out 4 KiB XFERs of all of them in turn, so the first 128 KiB command
  would complete only after most of the 512 MiB has moved (about 13 million cycles), and the
  window holds no SQE fetch, CQE or interrupt of these commands. These add a few beats per
  128 KiB.
* 128 KiB writes run at queue depth 4, not 64, because the host model builds every write's data
  ahead and 4,096 commands of 128 KiB would need 512 MiB of it. They reach 60.3% of the link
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
  scheduler alone. Before the express grant cap it was 13.87% off for function 0 in the first
  window, from one eight-command wake-up grant repaid inside the window.
* FLR containment is met with all 62 other VFs running the 4 KiB read load
  (``flr_containment_full``: FLR done 5,983 cycles after ABORT_ACK, every other function within
  2.17% over 300,000-cycle windows) and with 8 loaded functions (``flr_containment``). A
  function gets only about 16 commands in a 100,000-cycle window at full load, so the full-size
  test uses 300,000-cycle windows to resolve 5% per function. The many-resets case of review row
  R14 (``flr_crowd``) is met, 8,646 cycles after ABORT_ACK in one run of that test alone on the
  current design, since function resets go ahead of queued Delete I/O SQ commands in the queue
  context store (49,217 cycles before).
* 400 MHz on ASAP7: not shown for the full-size design, which has no whole-chip cell count, area
  or timing. The one full-size ``make synth`` of this round was started before the DMA TLP queue
  moved to RAM and stopped at the flow's memory check on that queue after 67 minutes of wall
  clock on a heavily loaded machine, and it was not repeated. With the queue in RAM, the
  reduced-size synthesis passes the check (largest inferred memory 3,776 bits, the fetch issue
  and info RAMs). The unit figures, all before placement at the slow corner:

  - ``bnv_track`` -182 ps (total -12.6 ns) with ``make synth-unit``, all in the wait lists'
    function pick, which took the function that the entry pipeline's second stage reads from
    RAM. The wait lists now keep that function in a register of their own, set when the pipeline
    takes the head, but the tracker has not been synthesized since, because no synthesis slot of
    the shared machine came free in time.
  - ``bnv_regs`` +691 ps with ``make synth-unit`` (17,226 square microns), from the pool range
    input (``fw_fn_cfg``) through the doorbell's pool index to the size RAM read enable. The CC,
    AQA, ASQ and ACQ arrays now have a one-hot read select and a registered one-hot write enable,
    and none of their endpoints is among the worst 200, which all have at least +1,056 ps. Before
    that change the same flow gave +722 ps on the same input path, with the CC array at +978 ps,
    and +242 ps when timed without the buffering step. So the -4,883 ps decode path of an earlier
    probe (one OR3 driving 1,272 loads) no longer appears in the flow's netlist.
  - ``bnv_arb_fn`` -942 ps register to register at 16 functions (generation compare through the
    candidate vector to a pop strobe with an unbuffered fanout of 306). A registered pick brought
    it to -18 ps, but that change failed the top-level ``rr_sqs`` on a shared credit assertion
    and was taken out again, so the shipped arbiter has the -942 ps path.
  - ``bnv_dma_c2h`` -790 ps from a context's function input to ``take_valid`` and -599 ps to the
    staging ring's line flags, in a probe made before the movers looked up MPS and MRRS a stage
    earlier. Since then stage 0 of both planners also copies the picked context's segment (address,
    remaining length and position), so stage 1 and ``take_valid`` depend on nothing from outside
    but ``offer`` and the ready inputs. The unit has not been timed again. Its run waited more than
    an hour for a synthesis slot on the shared machine and was withdrawn.
  - ``bnv_prp`` -609 ps after repair_design (TNS -454.6 ns) in a probe of the design before this
    round's changes, from ``fn_bme[17]`` through the list fetch's context choice to
    ``prp_tx_hdr``. The next endpoints were ``calc_page_left_q`` (-430 ps, from the pick through
    the CC page mask), ``prp_atc_rel`` (-414 ps) and ``rd_addr_q`` (-370 ps, the pick's enables).
    The list read's header and the epoch release now leave from registers, the block pick reads
    bus mastering and the generation from per-context flags registered a cycle earlier, and the
    page mask comes from the walker's own copy taken at the walk's start. The changed unit has
    not been timed.
  - ``bnv_fetch`` +612 ps with ``make synth-unit`` (31,500 square microns), from the read timeout
    input (``fw_glb_cfg``) through the sweep's timeout compare to the slot time stamps. Before the
    release engine took the slot's fields at pick time and compared generations one-hot, and
    before quarantined slots left the busy counts at release, the same flow gave +558 ps (the
    quarantine timer compare into the busy counts), and -533 ps when timed without the buffering
    step, with every failing endpoint in the release engine's pick and generation check (the
    reassembly buffer read enable and the finish registers) or in the busy counts. The changed
    design has not been timed without the buffering step.
  - ``bnv_pcie_tx`` +562 ps, ``bnv_fw_regs`` +605 ps and ``bnv_pcie_rx`` +1,439 ps from earlier
    probes without buffering.
  - ``bnv_life`` +792 ps with ``make synth-unit``, on the lifecycle before it took a fall of
    ``fn_bme`` during an enable as fatal. The worst path runs from a function's step through the
    reset finish pick to the function state.
  - ``bnv_dma_h2c`` -199 ps (TNS -7.3 ns, 42,613 square microns) with ``make synth-unit``, from
    ``p1_addr_q`` through the MRRS length and the line check to ``take_valid``, most of it the
    buffer tree of ``p1_take``, which also enables the tag table's issue writes. Next are
    ``err_ctx`` and ``drop_ctx`` (-197 ps, from the registered completion tag through the tag
    table check), ``bytes_valid`` (-141 ps), ``axi_awaddr`` and ``axi_awid`` (-140 ps, from the
    writer's tag through the 160-entry table), ``bytes_func`` (-125 ps) and the stage 0 copies
    ``p1_addr_q`` and ``p1_rem_q`` (-34 ps). The synthesis took 113 minutes of wall clock and 51
    CPU-minutes, most of it in ABC, on a netlist of 182,535 gates, the same size as before the
    writer's rotating search was rewritten. The bulk is the read tag table in flops, read through
    five ports, and the 64 x 160 function decode of ``h2c_fn_busy``. A take decided a cycle
    earlier, a registered error report and the AXI address in RAM behind the wrapper would
    remove the failing paths. None of these is done.
  - ``bnv_dma_queue`` has not been timed. Its run waited more than an hour for a synthesis slot
    and was withdrawn.
    The search for the next function now runs a cycle ahead of the turn move, so the 64-entry
    deficit and weight arrays are indexed from a flop.
  - ``bnv_qctx`` has not been timed. A ``make synth-unit`` of it waited 98 minutes for a
    synthesis slot on the shared machine and was stopped before it began.
  - ``bnv_cpl_msix`` +330 ps (total 0) with ``make synth-unit``, from ``fn_msix_mask`` through
    the pending-bit service's vector pick and the table read address to the entry valid flop.
    Its synthesis took 38 minutes, 30 of them in ABC on 134,702 gates. Before, the mapping of
    ``bnv_cpl`` was stopped after 105 minutes, still in ``bnv_cpl_msix``. The engine has lost
    its rotating 64-step search over the functions (now two find-first searches over registered
    ready bits), and it registers its CQE requests, the entry valid and vector mask lookups and
    the scan's settings, so no 2,048-way flop select feeds another.
  - ``bnv_cpl`` (the rest of the completion engine) and ``bnv_atc`` have not been timed. The
    mapping of ``bnv_atc`` was stopped after 40 minutes. The cache now registers the set's valid
    bits, the function's generation and its ATS enable in p0, counts a hit in its epoch a cycle
    after p1, and reads each parked miss's room from a flop, but it has not been run through the
    flow since.
* ``make pnr`` of the reduced-size configuration has not produced a layout. A run started on the
  design with the DMA TLP queue in RAM passed the flow's memory check, but on the shared
  development machine its synthesis was still in ABC technology mapping after about 3 hours
  (more than 45 CPU-minutes of ABC on ``bnv_dma_h2c`` alone), and it was stopped there. An
  earlier run of the same configuration was ended by the kernel when the machine ran out of
  memory. So there is no routing, DRC or slack figure at either corner.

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
