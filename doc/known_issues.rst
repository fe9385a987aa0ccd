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

* ``unit:arb:idle_latency``: the arbiter bench's idle doorbell-to-grant latency is 8 cycles
  against the bench's limit of 6 (both seeds). The registered scheduler pick, built so that the
  pick meets 400 MHz at 64 functions, adds one cycle for the registered candidates and one for the
  pick register. The limit was set for the arbiter before that change and is not a figure of the
  requirement, whose idle target of 80 cycles from doorbell to back-end dispatch is met at the top
  level (``latency_idle``, 34 cycles). The limit has not been changed.
* ``unit:arb:qd1_load``: the same two cycles take the queue-depth-1 grant latency beside seven
  saturated functions to 28 cycles against the bench's limit of 24.
* ``top:top:backpressure``: seed_gentle_rain stops on its cycle watchdog of 130,000. Run with a
  watchdog of 400,000 it passes after 138,617 cycles, and seed_amber_hill passes within its own.
  The test passed before the translation cache's fill port. Its function 1 translates through
  the cache with the ATS request port stalled 40% of the time. With the fill port alone, before
  the waiter delivery was decided from flops, both seeds stop on their watchdogs, so the fill
  port or one of the registers added with it (response, invalidation pick, epoch releases) slows
  this traffic. The cause has not been analysed, and the watchdog has not been changed.
* ``top:top:latency_loaded_backend``: with the back end taking one COMMAND every 160 cycles
  beside 63 loaded functions, the queue-depth-1 function's doorbell-to-dispatch latency is above
  the 400-cycle p99 target: p99 1,019 controller cycles over 5 commands (p50 994) in the CI twin,
  which also counts too few commands for a p99. Its grants are express. The fetch engine sends
  express SQEs to the tracker's express lane on a stream of their own, and the SQE-to-COMMAND
  time is p50 223, p99 224. The doorbell-to-SQE-read time is p50 775, p99 796, because a normal
  grant that waits for a fetch slot holds the express grant behind it. On a branch whose arbiter
  also kept two fetch slots for express and admin grants, the doorbell-to-SQE-read time was p50 28,
  p99 297 cycles and the whole p99 538. That arbiter change has not landed, because ``bnv_arb``
  cannot yet be timed. The rest is the wait at the back-end port. The
  testbench's back-end model holds ``be_cmd_ready`` low for 159 of every 160 cycles while a
  COMMAND is offered, so the express COMMAND waits for the one already offered and then for its
  own turn, up to 320 cycles, which the port rule allows. The interface specification has the back
  end deassert ready only briefly, so the test is harder than the specification requires.
  ``latency_loaded_backend_hold`` runs the same load with a back end that takes every COMMAND at
  once and meets the target. The queue-depth-1 function gets only one command per 33,333 cycles
  in this test, against one per 769 in that one, and the cause of that and of the one slow SQE
  read (297 cycles) has not been analysed.
* ``long:top:latency_loaded_backend``: the full-length run of the test above, p99 1,019
  controller cycles over 57 commands (p50 628), with the doorbell-to-SQE-read time at p99 798 and
  the SQE-to-COMMAND time at p99 310 (1,659 over 58 commands before the express SQE stream).
* ``top:top:share_drain_guest``: every backlogged function stays within 2% of its share, but the
  guest (function 0, weight 1), which rings one command each time its in-flight count reaches
  zero, dispatched 191 commands against a share of 56.9. The interface specification gives such a
  guest an express grant every time and keeps its debt down to one quantum while it has nothing
  waiting. A rule that grants express only while the debt is below one quantum was built and
  measured on a branch: the guest then took 56 commands against its share of 56.9, but function 5
  (weight 6) was 5.46% over its share in window 0 on seed_gentle_rain, and ``latency_loaded`` went
  from a p99 of 39 cycles to 6,375, because its queue-depth-1 function (weight 1) asks for about 8
  times its share and then waits one deficit round per command. The requirement's fair share is
  for backlogged functions and its latency target is for a queue-depth-1 function, so for a
  weight-1 function at queue depth 1 the test's guest check and the requirement's latency target
  cannot both hold. The rule was not kept, and the test has not been changed.
* ``top:top:ats_miss_flood``: beside a function whose reads always miss in the translation cache
  (64 in flight, answers after 2,000 cycles), a queue-depth-1 function whose translations are all
  cached keeps its doorbell-to-dispatch p99 within 4 cycles of its run alone (34 and 38), but its
  COMMAND-to-CQE p99 grows from 169 to 251 cycles, above the test's allowance of 80 (the time of
  one more 4 KiB transfer on TX). On the design before this release it grew to 224 and the test
  passed. With only the DMA queue's new order of transfer starts added to that design it grows to
  249, so that change adds most of the 27 cycles. A function with deficit now keeps the DMA
  turn while it can take a transfer context, which most likely makes the other function's
  transfer wait more often for one of the flooding function's. With the translation cache's fills
  on a port of their own the p99 is 254, so fills taking lookup slots are not the cause of the
  rest. With its waiter delivery also decided from flops, which leaves a client's missed
  translations out of every cycle in which that client has a lookup in the compare stage, the
  test passes with a p99 of 223. Why that change helps has not been analysed, so the test stays
  listed. It is a breach of latency isolation between functions.
* ``long:top:random_err``: seed_sandy_cove of ``make test-long`` fails at cycle 20,044. The
  reference model sees a PRP list read of function 41 (MRd of 56 bytes at 0x3900044000) that lies
  outside every list page of that function's commands. The seed passed on the design before this
  release, whose timing gave it other stimulus. The same kind of failure showed on the CI seed
  seed_lone_heron with a translation cache version that is not in this release: a 72-byte list
  read of function 33 right after the CQE of its command, which had ended with Invalid PRP Offset
  (4013h). The PRP engine's list fetcher most likely does not cancel a context's next read when its
  command ends in error. This has not been analysed further. The other 23 seeds of ``make
  test-long`` and the 6 CI seeds pass.
* ``top:top:window_off_pool``: with ``ADMIT_WINDOW`` 0 and function 9's ``SHARED_CAP`` at
  FFFh, function 9 fills four SQs of 512 entries with 1,768 flush commands that the back end
  holds. The specification says it then holds exactly 1,568 commands (its 32 reserved slots and
  the shared pool of NUM_TAG - 40 x NUM_FUNC). The fetch engine's bound assertion
  ``a_busy_count_range`` for index 9 fails at cycle 17,897 (17,945 on the second seed) while the
  function fills, so the count is never reached. The window at its reset value would hold the
  function to at most 519, so this is the first test that takes one function past that. The cause
  has not been analysed. Its cycle watchdog of 200,000 is an estimate, because the test has not
  yet run to its end.

Targets
-------

* Fair share within 5% over every 16,384-command window is met in all three regimes (see the
  README), in the link-bound regime only by ``make test-long``. The CI twin of ``fairness_link``
  checks the pairwise share bound over 800,000 cycles and is weak: with the DMA queue's old
  order of transfer starts the full-length test was 19.14% off while the twin stayed within its
  bound (95% of it).
* Latency within 400 cycles at p99 while 63 functions are saturated is met in the link-bound
  regime with the window full (``latency_loaded``) and missed in the back-end-bound regime (see
  ``top:top:latency_loaded_backend``). With a back end that takes COMMANDs at once, as the
  interface specification has it, the back-end-bound regime meets the target
  (``latency_loaded_backend_hold``, see the README).
* Throughput with 128 KiB reads (90% of the link's payload bandwidth) is met (100.0%), but the
  figure is taken while 512 commands, the window, are part-way through their data, and the window
  holds no SQE fetch, CQE or interrupt of these commands. These add a few beats per 128 KiB.
* 128 KiB writes run at queue depth 4, not 64, because the host model builds every write's data
  ahead and 4,096 commands of 128 KiB would need 512 MiB of it. There is no target for writes.
* FLR containment is met with all 62 other VFs running the 4 KiB read load and with 8 loaded
  functions. The CI twin of ``flr_containment_full`` checks the 20,000-cycle bound and the loaded
  functions' summed throughput only, because a 60,000-cycle window holds about 10 commands per
  function, and the per-function 5% check runs in ``make test-long`` (within 4.44% on the current
  design, FLR done 4,993 cycles after ABORT_ACK).
* 400 MHz on ASAP7 is not met for the whole chip, and ``bnv_arb`` and ``bnv_atc`` are still
  outside it. ``make synth-link`` over the other eleven units gives 1,237,894 cells and 358,707
  square microns with 736 register-file macros, and a worst slack of -3,334 ps at the slow corner
  (TNS -5,058 ns), with those two units as black boxes. The worst path runs from a flop of the
  DMA engine's PRP source pick (``prp_rr_q``) through about 1.7 ns of the DMA engine's logic to
  one gate that drives 98 loads inside the PRP engine unbuffered (3.1 ns), and on into a PRP
  engine input register. Each unit buffers its own nets, and the linked netlist is not buffered
  again, so a net that fans out inside the unit it enters is timed with no buffer tree at all.
  The DMA engine and completion engine netlists in that link are from the RTL before their
  outputs gained flops and before the DMA queue's new order of transfer starts, and the fetch
  engine and tracker netlists are of this release. This was the second attempt at the whole-chip
  figure. The first linked nine units (754,052 cells, +170 ps).
* ``bnv_arb_fn`` and ``bnv_arb`` have no unit timing figure, because no full-size mapping of the
  scheduler has finished on the shared development machine. A restructured scheduler was built
  and is not in this release: per-function state in a module of its own, an express bypass of the
  registered pick for a function woken from idle, the 64-term weight sum as an adder tree over two
  register stages, and the round-robin search as a tree. It passes the arbiter bench, with
  ``idle_latency`` at 6 cycles, ``qd1_load`` at 24 and ``grant_rate`` at one grant every 2 cycles,
  the share proofs and 12 of the arbiter's top-level tests. Its per-function state module alone
  times at +275 ps (6,613 cells, 762 square microns), but the flow maps each of the 64 copies on
  its own, about 2 minutes each on the loaded machine, and the run of the whole scheduler was
  stopped after 15 minutes. The two fetch slots kept for express and admin grants wait for the same
  timing run.
* The translation cache misses 400 MHz. ``make synth-unit UNIT=bnv_atc`` on the RTL with the fill
  port, before its waiter delivery was decided from flops, gives -375 ps at the slow corner (TNS
  -242 ns, 1,122 failing endpoints), 217,267 cells, 32,467 square microns, 21,085 flop bits and 18
  macros. Every failing path runs from p1's compare (the way RAMs or ``p1_req_q`` through the MSHR
  match) through ``p1_deliver`` into the waiter delivery pick, and ends at the response registers,
  the MSHR waiter counts or the per-function MSHR counts. The next worst endpoints, the epoch
  counters, have +380 ps. The waiter delivery now leaves out the client whose lookup is in p1
  without waiting for the compare, which takes ``p1_deliver`` off all of those paths, and its
  unit run had not finished when this release was cut.
* ``make synth-unit UNIT=bnv_arb_sq`` fails by 272 ps at the slow corner (116,691 cells, 23,576
  square microns, 36 macros). The failing path runs from the fetch-done SQ number
  (``done_sqid``) through the 1,088-way read of that SQ's count of SQEs in fetch to the
  ``relist_valid`` output, and a unit run gives an input-to-output path 950 ps. Its logic is the
  same as before the per-SQ flags were written by index. Every flop-to-flop path meets timing
  with +98 ps. The planned fix registers the fetch done in ``bnv_arb_sq`` before the count is
  read, which needs the relist FIFO in ``bnv_arb`` to keep room for one more entry. It has not
  been built or timed.
* With the express SQE stream ``bnv_track`` times at +68 ps (was +133 ps), still worst from the
  entry RAM read row to the list pointer, and ``bnv_fetch`` at +432 ps (was +495 ps), worst from
  the finished-slot register through the release pick to the picked function's one-hot copy.
  The tracker's margin is small.
* ``bnv_dma`` misses 400 MHz in its own unit run. ``make synth-unit UNIT=bnv_dma`` on the RTL
  before its outputs gained flops gives -617 ps at the slow corner (TNS -97.2 ns, 280,385 cells,
  97,674 square microns, 229 register-file macros), and all of the 200 worst endpoints are bits of
  a context's byte position. The path runs from the ``fn_bme`` input at its 750 ps budget through
  the context's offer, the host-to-controller mover's take and its length into the position add.
  The outputs that now leave flops are not on that path, and the unit has not been timed again
  since they were added. The run does not show what fails behind those 200 endpoints. A change
  that samples bus mastering per context, which takes the input off the path, was built but not
  timed and is not in this release.
  ``bnv_dma_c2h`` has not been timed on its own ports, and none of its paths is among the 200.
* ``bnv_cpl`` has no whole-unit figure on its current RTL. ``make synth-unit UNIT=bnv_cpl`` on
  the RTL before its tag free gained a flop gives -3 ps at the slow corner (185,484 cells, 51,204
  square microns, 99 macros), on the path from the ``life_fn_gen`` input to the
  ``cpl_track_free_tag`` output that the flop now ends, and +173 ps on its worst register path.
  The current RTL was timed only with ``bnv_cpl_msix`` as a black box (+345 ps, 80,357 cells),
  because the full run takes over two hours on the loaded machine.
* The chains of combinational crossings between units (README, crossings between units) have
  budgets but no check. A unit run gives every input 750 ps, so a chain through two or three
  units can fail in the chip while each unit passes its own run. The completion engine's tag
  free and the DMA engine's epoch release and byte count now leave flops, which removes the
  longest chains (from ``pcie_tx_ready`` or a translation ready through the tag free to
  ``be_rsp_ready``). Every chain that remains ends at a flop, with 1,700 ps from a chip input or
  2,450 ps from a flop.
* The route list of the chip timing, which names the units on the worst paths between units,
  took more than 25 minutes over nine linked units and was stopped. It searches through every
  input pin of every unit, and needs a cheaper form before it can run over the whole chip.
* Layout: there is no routed layout of this design, so no routing DRC figure and no slack after
  routing. The layouts run so far are of single units with ``make pnr-unit``. ``bnv_qctx``
  (29,896 cells, 36 macros, 17,333 pins) stopped at pin placement at the default ``UNIT_UTIL`` of
  8, and at ``UNIT_UTIL=7`` it spent 4,768 seconds in global placement and 1,597 seconds in the
  resizer and had not reached routing when it was stopped. ``bnv_pcie_tx`` at ``UNIT_UTIL=8`` (die
  of 19,907 square microns, 10.5% utilization after global route, 19,621 instances) placed in
  about 80 minutes on two cores, then failed in clock tree synthesis: hold repair inserted 3,926
  buffers and stopped at the flow's buffer limit with -186 ps left on paths from the unit's input
  ports into the 512-bit hold register. Those inputs carry a minimum input delay of 20 ps against
  a clock that reaches the flops about 220 ps late, so every input-to-flop path needs about 200 ps
  of delay added. The second run of the same unit skipped that repair and the repair after global
  route (``SKIP_CTS_REPAIR_TIMING=1 SKIP_INCREMENTAL_REPAIR=1`` on the make line) to reach routing.
  After global route it has +421 ps of setup slack with no negative setup slack, and 856 hold
  violations (TNS -132.6 ns) at the slow corner. Detailed routing was in its first repair pass,
  with 5,364 violations at 20% of it and 10.9 GB of memory, when this release was cut, so there is
  no DRC count, no fast-corner figure and no slack after routing. The reduced-size ``make pnr`` of
  the whole block is far past the flow's 40,000-cell guide and has not been run on this design.

Checks
------

* ``.ci/run``'s own two-core estimate is above its limit of 75 minutes, about 88 minutes for this
  design. In the clean-clone run of this release on the shared 8-core machine, ``make lint`` took
  48 CPU-seconds, ``make elab`` 167, ``make test`` 7,710 (top-level build 944, top-level list
  5,876 over 135 lines, unit builds 782 and unit tests 90), ``make formal`` 914 and ``make
  mutants`` 1,525. The estimate was about 97 minutes before this release. The per-cycle loops
  over all 1,088 SQs in ``bnv_arb_sq`` and ``bnv_arb_db`` and the per-SQ assertions of
  ``bnv_arb_sva`` are gone, which took ``fairness`` from 1,678 to 1,906 cycles per CPU-second and
  ``throughput_read_4k`` from 1,493 to 1,870, with both binaries run side by side. This release
  also adds 28 top-level lines (the rule tests on two seeds each, ``ats_miss_flood`` and the twin
  of ``latency_loaded_backend_hold``). The top-level list alone is about 57 minutes on two cores.
  The largest costs left are in ``bnv_arb_fn`` (about 14% of a test's time), ``bnv_regs``,
  ``bnv_dma_h2c`` and the translation cache (README, Running). No test of the list takes more
  than ten CPU-minutes, the size at which a test may move to ``make test-long`` with a shorter
  twin left in CI, so such moves cannot bring the list down. Shorter twins of tests already under
  ten minutes would need a plusarg in the tests that do not have one (``throughput_write_4k``,
  ``admin_lane_full``, ``share_slow_guests``, ``bme_cutoff``).
* ``formal:arb_share/arb_share.sby:cover_two_1_3``: the share harness now holds the window, the
  express rule and the cap, and its reach cover (a difference of 13 with weights 1 and 3, taken
  from the harness before those rules) is not reached within depth 30. The served, window-full and
  express covers are reached. The target has not been lowered.
* ``formal:arb_share/arb_share.sby:cover_two_3_1``: for the same reason the reach cover of the
  swapped weights (a difference of -10) is not reached within depth 30.
* The share bound is proved for weights 1 and 3, 1, 3 and 8, and 8, 8 and 1, at QSCALE 1 only, with
  a window of 10. The proof assumes that no function is held back by the cap.
* ``regs_db bmc_safety`` (depth 12) reaches its covers for a watched event at index 2 and for 7
  pending events only at steps 14 and 16, so at its depth those cases are not checked. Depth 16 did
  not finish in 6 minutes. ``arb_ring bmc`` (depth 20) does not reach the grant at the wrap within
  24 steps.
* The full-CQ rule and the phase check run as concurrent assertions only through
  ``bnv_top_ring_fv_sva`` (room in the CQ counted from accepted head doorbells). The host model of
  the testbench checks the phase it finds at every slot.
* M33 is killed by the round-robin checker of the DMA bench, whose rule (contexts get their PRP
  chunks in turn) the specification does not state.
* The tracker and fetch unit benches run the new RAM wrappers against the project's own macro
  models only, and the RAM bench does not check that read data holds while no read is issued.

Weaknesses
----------

* An SQ is granted again only while fewer than 32 of its SQEs are in fetch, so one SQ gets at
  most about 32 commands per host round trip. With weight 1 and ``QSCALE`` 1 each grant carries
  one or two SQEs, so such a function spends a fetch slot and a read header on every command or
  two. A larger ``QSCALE`` gives larger reads.
* The per-function cap uses a registered sum of the weights of the active functions, and a
  function counts as active while it is listed or has commands in flight, which stands in for
  "has unfetched entries". A parked SQ with nothing in flight therefore loses a positive deficit.
  A function becomes idle for the express rule up to NUM_FUNC cycles late, because the arbiter
  returns places one function per cycle.
* A function whose commands finish fast takes an express grant every time it runs dry, and its
  debt is kept down to one quantum whenever its lists are empty, so a guest that rings one command
  each time its last one completes gets more than its weighted share. The specification accepts
  this because the queue-depth-1 latency target needs it.
* The tracker's express lane holds two COMMANDs, so a third express SQE waits on the fetch
  engine's express stream until the first leaves. Normal SQEs are not held by it.
* An express SQE whose SQ still has SQEs on the fetch engine's normal stream follows them on that
  stream, so the SQ stays in order, and then waits as they do. The arbiter gives no express grant
  to a function with a command in flight, so the top-level tests do not reach this case, and only
  the fetch bench's random express flags do. Normal SQEs wait while an express SQE is held on its
  stream, which costs a few cycles per express command.
* The back-end model of ``latency_loaded_backend_hold`` starts the oldest waiting command of the
  function with the fewest waiting commands, one every 160 cycles. This order is the model's own,
  because the interface specification leaves the back end's order free. With plain arrival order
  the queue-depth-1 function's commands would each wait behind the whole window (about 82,000
  cycles), so the test could not measure 1,000 of them.
* The translation cache's 32 MSHRs are shared with a cap of 8 per function, so four functions
  missing at once make a fifth function's misses wait (its hits are unaffected). Fills have a
  port of their own, but a parked miss that is replayed and an invalidation each take a lookup
  slot, so another function's hit takes one cycle longer when one of them goes ahead of it. In
  the atc bench's ``isolate`` test such hits take up to 3 cycles against the idle 2 once the
  missing function's translations return.
* A function with ATS enabled has one CQ page translation in flight at a time. CQEs on the same
  page share it, but a function whose consecutive CQEs go to different CQ pages gets at most one
  CQE per translation round trip.
* Under load a tracker sweep lap can take up to 8,192 cycles plus the cycles lost to frees and
  full output queues, against 4,096 when the sweep has the entry pipeline to itself. A function
  reset needs up to two laps, so in the worst case 3,616 cycles of the 20,000-cycle budget are
  left for the queue clear, the host round trip and those lost cycles. The budget is asserted in
  every top-level test (``bnv_top_reset_sva``), but no test drives the sweep to its worst case.
* An XFER of a deleted SQ that is queued in the DMA engine still waits for its function's turn and
  a free transfer context before it is answered, because only a function in reset is flushed ahead
  of the turns. A deletion beside functions that hold every context with long transfers therefore
  takes longer than one that is alone. It is not charged to the function's deficit.
* Hardware admin commands wait while function resets or enables use the queue context store, so a
  stream of resets of other functions delays a Create or Delete by one queue clear per reset. The
  length of such a delay has not been measured.
* The fetch engine takes 7 cycles from grant to MRd, and the registered scheduler pick adds two
  cycles, so idle doorbell-to-dispatch latency went from 32 to 34 controller cycles.
* A host read cut at the bus master cutoff reports its error at most 160 cycles after the cut,
  exactly the bound of the specification. The host-to-controller DMA takes at most one MRd every
  other cycle and one context every third cycle (42.7 bytes per cycle at MRRS 128). Its per-function
  busy flag now falls when a read's data is written or the read fails, not when its tag returns to
  the pool, so a function's reset no longer waits on another function's slow read.
* Arrays still in flops that scale with the design: the fetch engine's per-slot state (64 slots,
  about 5,000 bits of state, flags, function, generation, SQ, count, offset, epoch, predecessor
  and time stamp), which the grant, translation, completion, sweep and release paths each read by
  slot index, the DMA queue's abort marks (4,096 bits, which an abort sets and an XFER_DONE clears
  in the same cycle, so one RAM write port is not enough), the controller-to-host mover's
  per-context burst queues (16 x 16 x 14 bits), the translation cache's MSHR array (32 x 123
  bits), invalidation table (32 x 73), waiter table (256 entries), epoch counters (3,328 bits), its
  valid bits and pseudo-LRU trees (1,024 and 896 bits, which the fill port and the compare stage
  read and write by set in one cycle, so a copy in RAM would need a second read port), the MSI-X
  unit's five per-vector arrays (2,048 bits each, whose per-function summaries are read every
  cycle), and the queue context store's SQ and CQ valid bits (1,088 each). The valid bits would need a
  clear pass of 1,088 cycles after reset to move into the context words.
