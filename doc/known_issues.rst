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
  write, with an SQ fetch MRd leaving after the function's ABORT). It did not reproduce on later
  builds and its cause is unknown, so the test stays listed until it is found. The CC.EN resets
  after a normal shutdown that hung on ``seed_amber_hill``, ``seed_quiet_brook`` and
  ``seed_tidal_reed`` came from quarantined read tags that still counted as busy, and they no
  longer count.
* ``top:top:flr_crowd``: the FLR, the two other FLRs, the VF disable and the CC.EN reset all
  finish, but none of function 8's 16 Delete I/O SQ commands is fetched, so the test never
  measures the FLR time. Function 8 has 64 commands held in the back end, which is its 32
  reserved tracker slots plus its ``SHARED_CAP`` of 32. ``delete_at_cap`` shows the same stall
  with one function alone.
* ``top:top:delete_at_cap``: function 3 has 64 commands held in the back end, its 32 reserved
  tracker slots plus its ``SHARED_CAP`` of 32, and then deletes SQ 1. The Delete I/O SQ command
  is never fetched, because its grant waits for a tracker slot of the function, so the commands
  it would abort stay in flight until the function is reset. With 63 commands held
  (``delete_near_cap``) the deletion completes in 6,691 cycles. The specification does not make
  an admin command wait for a free tracker slot of its function. A fix that kept the last free
  slot of a function for its admin SQ made the deletion pass, but it also cut every function to
  63 I/O commands in flight, so ``flr_containment``, ``flr_containment_full`` and
  ``throughput_read_128k`` (64 commands per function) failed, and it was taken out. A slot for
  admin commands outside the function's 64 is the likely fix.
* ``top:top:bme_enabling``: ``fn_bme`` cleared 1, 9 and 17 cycles after CC.EN = 1 was taken on RX
  leaves the function ready, with CSTS reading 0000_0001h 20,000 cycles later and no EV_FATAL.
  A fall 49 cycles after the write is caught. The specification makes clearing ``fn_bme`` while
  the function is enabled a fatal error, and the reference model expects CSTS.CFS in every case,
  so the lifecycle loses a fall of ``fn_bme`` inside its enable sequence.
* ``top:top:wrr_classes``: with CC.AMS = 001b and WRR weights 32, 16 and 8, the high, medium and
  low classes each got about a third of 3,000 commands. The cause was found by reading the
  design, not by a probe. The test gives each class two SQs, and with the function short of
  tracker credits each grant carries one or two SQEs, so an SQ at its limit of four reads in
  flight left its list and every class ran at the same per-SQ fetch rate. The WRR counts were
  also kept in grants rather than commands.
  The arbiter now counts the limit in SQEs (32) and charges the WRR classes in commands. A run
  with both changes (before the registered pick) still failed: high 1,024 commands against a
  share of 1,705.1, medium 987 against 852.6, low 973 against 426.3. So the fetch limit was not
  the cause, and the cause of the equal class shares has not been found.
* ``top:top:fairness_link``: the link-bound regime moves a 4 KiB read every 103 cycles at the
  link's payload rate, so the fill and two 16,384-command windows sliding by 1,024 take about
  1.83 million cycles. In the last run of ``make test`` it reached its 1,500-second wall-clock
  limit after 869 CPU-seconds, before its first window closed, so the figure is not measured.
  At the simulation rate of that run it needs about 2,000 CPU-seconds.
* ``top:top:coal_vector``: the reference model rejects an MSI-X message of function 3 on
  vector 1 at cycle 14,452 because no CQE is pending on that vector, so the vector's interrupt
  was sent twice for one batch of CQEs or before its CQE. The test passes on builds without the
  arbiter's SQE fetch limit and express grant cap and fails on the three builds with them, so
  the changed order of commands likely exposes it. The cause (the completion engine's
  per-vector coalescing or the model) has not been found.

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
  (``fairness``, 2.88% at worst) and not measured in the back-end-bound regime
  (``fairness_link``, see Failing tests).
* The arbiter-bound ``fairness`` run moves 0.250 commands per cycle, half the scheduler's grant
  rate, so something downstream of the arbiter sets its pace and the regime does not load the
  scheduler alone. Before the express grant cap it was 13.87% off for function 0 in the first
  window, from one eight-command wake-up grant repaid inside the window.
* FLR containment is met with all 62 other VFs running the 4 KiB read load
  (``flr_containment_full``: FLR done 5,983 cycles after ABORT_ACK, every other function within
  2.17% over 300,000-cycle windows) and with 8 loaded functions (``flr_containment``). A
  function gets only about 16 commands in a 100,000-cycle window at full load, so the full-size
  test uses 300,000-cycle windows to resolve 5% per function. The many-resets case of review row
  R14 (``flr_crowd``) misses the target (see Failing tests).
* 400 MHz on ASAP7: not shown for the full-size design, which has no whole-chip cell count, area
  or timing. The one full-size ``make synth`` of this round was started before the DMA TLP queue
  moved to RAM and stopped at the flow's memory check on that queue after 67 minutes of wall
  clock on a heavily loaded machine, and it was not repeated. With the queue in RAM, the
  reduced-size synthesis passes the check (largest inferred memory 3,776 bits, the fetch issue
  and info RAMs). The unit figures, all before placement at the slow corner:

  - ``bnv_track`` -182 ps (total -12.6 ns) with ``make synth-unit``, all in the wait lists'
    function pick, which still takes the function that the entry pipeline's second stage reads
    from RAM.
  - ``bnv_regs`` -4,883 ps at full size without buffering, of which 4,210 ps is one OR3 driving
    1,272 loads, the decode of the function index into the 64-entry CC, AQA, ASQ and ACQ flop
    arrays. It needs a buffered or registered index.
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
  - ``bnv_fetch`` -479 ps, ``bnv_pcie_tx`` +562 ps, ``bnv_fw_regs`` +605 ps and ``bnv_pcie_rx``
    +1,439 ps from earlier probes without buffering.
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
  - ``bnv_cpl``, ``bnv_cpl_msix``, ``bnv_atc`` and ``bnv_life`` have not been timed. The flow's
    mapping of ``bnv_cpl`` was stopped after 105 minutes, still in ``bnv_cpl_msix``, and of
    ``bnv_atc`` after 40 minutes.
* ``make pnr`` of the reduced-size configuration has not produced a layout. A run started on the
  design with the DMA TLP queue in RAM passed the flow's memory check, but on the shared
  development machine its synthesis was still in ABC technology mapping after about 3 hours
  (more than 45 CPU-minutes of ABC on ``bnv_dma_h2c`` alone), and it was stopped there. An
  earlier run of the same configuration was ended by the kernel when the machine ran out of
  memory. So there is no routing, DRC or slack figure at either corner.

Checks
------

* ``formal:arb_share/arb_share.sby:cover_two_1_3``: the covers for the upper share bound being
  reached and for a negative difference are unreached at depth 26 since the arbiter's fetch
  limit moved to SQEs and its wake-up grants were capped at one quantum, so the task fails and
  the tightness of the proved bound is open. The three prove tasks pass by k-induction.
* ``coverage:cover_points``: ``make coverage`` on the data of the last run of ``make test`` hit
  91 of the test plan's 100 cover points, with 97.6% of lines and 95.8% of branches. A failing
  test leaves no data. The misses are resets in less common function states: abrupt shutdown
  while shutting down or fatal, CC.EN cleared while enabling, resetting or shutting down, FLR
  and VF disable while disabled, VF disable while fatal, and bus master cleared while enabling.
  The last is reached only by the failing ``bme_enabling``. Which of the others the tests that
  failed in that run (``random_err`` on three seeds, ``cc_clear_xfer`` and the two walks with a
  transfer open) would reach has not been checked. Command Abort
  Requested is counted on XFER_DONE with the other XFER_DONE statuses, because the block never
  writes it into a CQE (an aborted command completes with Command Aborted due to SQ Deletion, or
  with no CQE when its function is reset).
* The CQ ring harness checks the full-CQ rule, with the host draining in order, only to depth
  15. There a 2-entry CQ takes one CQE and a 4-entry CQ fills but does not wrap, so a full CQ
  right after a wrap is not checked formally. The wrap itself, two wraps of a 2-entry CQ, is
  checked to depth 16 with the host limit lifted. Each step past 15 costs about twice the one
  before, and abc pdr was still undecided when stopped after about seven minutes, even on one
  2-entry CQ without translation or deletes, so the ring rules have no unbounded proof. An induction would need
  lemmas that tie the CQ pointer RAM, the function rings and the transmit queue to the harness's
  view of each tag.
* The share bound's lower side, -(w_i x w_j + 8 x w_i + 7 x w_j), is not shown tight. For
  weights 1 and 3 it is -32, and a cover search to depth 24 found nothing below -5, so the cover
  task only asks that the difference goes below zero. The upper side, 34 for the same weights,
  was reached exactly at step 25 before the arbiter's last changes, and is not reached now (see
  ``cover_two_1_3`` above). The bound is proved for weights 1 and 3, 1, 3 and 8, and 8, 8
  and 1, at QSCALE 1 only.
* The doorbell harness is bounded to depth 12. Its pdr proofs did not finish within their time
  limit and were taken out of the task list.
* The mutation table has two waived rows, M04 and M25. M04 survives every arbiter test,
  including three from random initial state (``idle_latency``, ``random`` and ``reset_mid`` with
  ``seed_cold_start``). Stage C's valid flag, set by the mutant for the first cycle after reset,
  reaches only logic that is idle in that cycle (the arbiter's run flag is still low and every
  list is empty), so no test can see it. An induction miter of two arbiters (two functions, two
  pool pairs) from one state, relating every flop and memory, passed its base case, but its
  induction step did not finish within 15 minutes with bitwuzla or yices, and abc pdr was
  undecided, so the row stays waived.
  M25 is equivalent by reasoning (a context's error flag is read only while the context is busy,
  and allocation clears it), and no miter proof has been written for the DMA engine. M18 is
  proved by eqy and M27 by an induction miter, both under ``dv/mutants/eqy``, which the mutation
  runner runs. M31 left the table because its line is gone.
* Mutant M22 (the read mover's rotating tag search in ``bnv_dma_h2c``) has lost its line,
  because the search was rewritten as two shallow find-first searches in the same order.
* The last run of ``.ci/run`` on a clean clone (six jobs on the 8-core development machine,
  shared with other work) stopped after ``make test`` because three tests failed that were not
  listed: ``bme_cutoff`` on two seeds, from a reference model that still allowed only four fetch
  reads per SQ (corrected since), and ``coal_vector`` (now listed). So that run measured no
  coverage, formal or mutants. Its top-level build took 817 seconds (765 CPU-seconds), the
  top-level tests 5,527 CPU-seconds with the longest at its 1,500-second limit
  (``fairness_link``), and the unit benches 1,746 CPU-seconds to build and 62 to run. The runner
  estimates 52 minutes on two cores for the top-level list and 17 for the unit list. With
  elaboration, formal (about 660 CPU-seconds in one earlier run) and mutants, a two-core run is
  estimated at about one and a half hours, inside the two-hour limit but not well inside it, and
  the run on this machine takes about an hour against the half-hour aim.
* Line and cover-point instrumentation costs about a third of the top-level simulation time. A
  build without it ran ``read_4k`` in 9.5 CPU-seconds against 16.7, while its own build took
  about 650 CPU-seconds. The long target tests still run on the instrumented build, so their
  coverage counts.

Weaknesses
----------

* A function reset waits for SQ fetch slots of the function (``bnv_fetch``) that are quarantined
  after a read timeout or a bad completion, because they still count in the function's busy
  flag. Such a reset can take up to ``QUARANTINE_TIMEOUT`` cycles (1,000,000 at reset) instead of
  finishing within the specification's 20,000 cycles of ABORT_ACK. Quarantined data reads and
  PRP list reads were the same and no longer count. This was found by reading the code, and no
  test reaches it yet.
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
* The fetch engine takes 7 cycles from grant to MRd (5 before its timing stages), and idle
  doorbell-to-dispatch latency went from 30 to 32 controller cycles.
