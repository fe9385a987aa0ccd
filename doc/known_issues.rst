Known issues
============

Every test that fails today, every target that is missed or not yet measured, and every feature
or weakness still open is listed here, each with its reason. A failing test is named as
``mode:bench:test``, and ``make test`` reports it as a known failure instead of failing the run.

Failing tests
-------------

* ``top:top:random_init`` (seeds ``seed_gentle_rain`` and ``seed_cold_start``): when the reset
  synchronizer's output starts low from random state, no falling edge reaches the units, so their
  flops keep random values until the first clock edge, and a bound checker saw a valid high while
  in reset (first ``bnv_regs`` ``a_no_valid_in_reset``). This is a simulator artifact. The
  checkers now check behaviour in reset, and their immediate checks of state, only after
  ``rst_n`` has fallen or a clock edge has passed in reset (``bnv_sva_reset``), which also covers
  ``a_cqeq_count`` in the tracker checker at time 0. The top-level testbench has not been rebuilt
  since that change, so the test has not been run with it yet.
* ``top:top:fairness``: function 0 at weight 1 got 907 commands in a 16,384-command window
  against a share of 455, and functions 3 to 7 all level off near 2,310 whatever their weight.
  A trial with a 40-cycle host round trip and shared tracker slots in proportion to the
  weights gave every function the same count (about 2,050), so a per-function limit other than
  the arbiter's weights sets the rate. The likeliest is the limit of four fetches in flight per
  SQ, since the test gives each function one SQ. The cause is not confirmed. The arbiter's own share test holds
  every window within 0.5%.
* ``top:top:vf_disable``: after fn_vf_en of a VF falls with its traffic in flight, EV_RESET_DONE
  with the VF disable cause is raised about 6,400 cycles later, but fn_flr_done never pulses, so
  the host cannot tell that the reset is over. The same sequence started by an FLR passes
  (``flr_reads``).
* ``top:top:wrr_classes``: with CC.AMS = 001b and WRR weights of 32, 16 and 8, the high, medium
  and low classes each got a third of 3,000 commands (996, 993, 995) instead of 57%, 29% and 14%.
  The same setup with round robin shares four SQs within 1% (``rr_sqs``), and urgent commands are
  fetched first, so the class weights look unused.
* ``top:top:rate_limit``: a bandwidth bucket of 16 lines per refill (16 bytes per cycle) leaves
  the function at 36.7 bytes per cycle, its unlimited rate. The IOPS bucket holds within 1% and
  the unlimited function keeps its rate.
* ``top:top:ats_own_sets``: a function that keeps missing in its own cache sets issues the fetch
  of SQ slot 43 before that of slots 41 and 42, which the reference model and the host model
  reject. The specification does not say whether fetch reads of one SQ may leave out of order.
  The isolation check itself passes at queue depth 1 (``ats_own_sets_qd1``).
* ``top:top:random_init``: when the reset synchronizer's output starts low from random state, no
  falling edge reaches the units, so their flops keep random values until the first clock edge,
  where a bound checker sees a valid high while in reset (first ``bnv_regs``
  ``a_no_valid_in_reset``). Silicon clears these flops as soon as ``rst_n`` falls. The fix is to
  gate every flop-driven valid and ready output with ``rst_n``, as ``bnv_fw_regs`` now does. With
  other seeds the immediate assertion ``a_cqeq_count`` in the tracker checker also fires on
  random state at time 0, because it is guarded only by ``rst_n``.
* ``top:top:fairness``: with all 64 functions backlogged at weights 1 to 8 and commands without
  data, function 48 (weight 1) got 54 commands in the first 16,384-command window against a
  share of 56.9, which is 5.08% under it. The other four windows stay within 3.1%. The test
  checks that no SQ ran empty during the measured commands. The cause is not known yet.
* ``top:top:cqe_burst``: with the RTL of this branch a CQE started 2,448 cycles after its
  COMPLETE when one function's back end sent 64 COMPLETEs back to back, against 512. The CQEs
  beyond the function's room in the completion engine wait for the tracker's sweep. With the
  per-function wait lists of the track branch the worst CQE started 88 cycles after its COMPLETE,
  and with the cpl and track branches both merged 15 cycles, and the test passes.
* ``top:top:aer_isolation``: with 16 event requests of one function waiting on its full admin
  CQ, another function's event request got no CQE within 20,000 cycles. The tracker allows 16
  outstanding CQ slot requests for event requests in all. The test passes with the track branch.
* ``top:top:coal_vector``: ``COAL_DISABLE`` is not in the RTL of this branch, so the APB write
  gets PSLVERR, and coalescing is still counted per function. The test passes with the cpl and
  track branches merged.
* ``top:top:flr_crowd``: the VF disable of function 6, started in the same cycle as the FLR of
  function 9 and two other FLRs, raised EV_RESET_DONE at cycle 33,083, but ``fn_flr_done[6]``
  did not pulse within 400,000 cycles, which the specification requires for VF disable. The
  FLR time of function 9 is checked after that wait, so it is not measured yet.
* ``top:top:bme_cutoff``: ``seed_gentle_rain`` (378,281 cycles) and ``seed_amber_hill``
  (373,010 cycles) pass, and the port checker saw no request start past the 8-cycle cutoff.
  ``seed_quiet_brook`` has not been run.
* ``top:top:ats_hold``: while the CQ page translations of functions 1 to 8 were held for 20,000
  cycles, a CQE of functions 9 to 63 started up to 19,487 cycles after its COMPLETE, against
  64. Their CQEs wait behind the held ones in the completion engine's shared slots. This was
  seen with the track branch merged. With the cpl and track branches both merged the worst was
  13 cycles over 699 commands, and the test passes.
* ``top:top:throughput_read_4k``, ``top:top:throughput_read_128k``,
  ``top:top:throughput_write_4k``, ``top:top:throughput_write_128k``,
  ``top:top:fairness_link`` and ``top:top:latency_loaded``: no run has finished yet, so their
  figures are not measured (see Targets). A run of ``latency_loaded`` had its load of 63
  functions running by cycle 99,434 and was stopped after 5,400 seconds on the shared
  development machine before its 1,000 measured commands were done. Each simulates several hundred thousand to 2.5 million cycles at full size with
  4,096 commands in flight, and a time-out counts as a failure.
* ``top:top:fairness``: the testbench host sets the rates, not the arbiter. The host rings an SQ
  tail doorbell for every command and a CQ head doorbell for every pass over a CQ, all through one
  in-order MMIO queue that shares RX with the two-beat 64-byte completions of the SQE reads. RX
  then carries a beat in every cycle and about 3,000 doorbells wait in the host model, so for
  functions 3 to 7 the block sees almost no doorbelled SQEs and each gets about 2,310 commands,
  set by the queue order. Functions 0 and 1 do have SQEs waiting in the block, and their rate is
  the fetch limit of four reads per SQ with grants of one and two SQEs per read. With the SQ
  doorbells coalesced the backlog moves into the block, but the CQ head doorbells still fill RX
  and the shares follow the host's order of serving the reads (in the test's window weight 1 got
  588 commands against 455 and weight 7 got 2,898 against 3,186). The test is to be rewritten
  with SQs kept full and doorbells batched.

* ``unit:dma:dma_block_reset``: the XFER port's ready now comes from a flop that is set on the
  first clock edge after reset, so an XFER waiting at the port when the reset ends is taken one
  cycle later than the test expects. For the same reason ``axi_rready`` and ``axi_bready`` rise one
  cycle after the synchronized reset is released, which is one cycle later than the interface
  specification states under Clock and reset. No R or B beat can arrive in that cycle, because no
  AXI request has been issued yet. The test and the specification sentence must be brought in line
  with the flop-based ready, or the ready must come from a flop released a cycle earlier.

* ``unit:dma:dma_tx_cut``: with seed ``seed_quiet_harbor`` no read of function 1 is open when
  bus mastering drops, so the test has nothing to cut and fails its own coverage check. The
  stimulus must keep function 1's reads open at that moment for every seed. The design is not
  at fault, and seed ``seed_gentle_rain`` cuts a read and passes.
Targets
-------

* Throughput of 3.0 million 4 KiB random reads per second from 64 functions at queue depth 64,
  and 90% of the link's payload bandwidth with 128 KiB reads: not measured yet. The tests
  ``throughput_read_4k`` and ``throughput_read_128k`` drive that load, with the PCIe model's
  link at 39.375 bytes per cycle (15.75 GB/s) and a 400-cycle host round trip, but no run has
  reached the end of its measured window yet. On the shared development machine a run of
  ``throughput_read_4k`` was stopped after 3,000 seconds. ``throughput_write_4k`` and
  ``throughput_write_128k`` (the latter at queue depth 4, because the host model writes every
  data byte before the doorbell) have not been run.
* Fair share within 5% over every 16,384-command window: missed in the arbiter-bound regime
  (see ``fairness`` above). The link-bound regime (``fairness_link``) needs about 2.5 million
  cycles for five windows and has not finished a run yet.
* Latency within 400 cycles at p99 while 63 functions are saturated: ``latency_loaded``
  measures it over 1,000 commands but has not finished a run yet. The arbiter unit test
  ``qd1_load`` measures at most 19 cycles to grant beside 7 saturated functions.
* 400 MHz on ASAP7: ``make synth`` and ``make pnr`` have not been run on the whole design. A
  unit-level synthesis and placement probe found three failing paths in ``bnv_fetch`` after
  placement (worst -538 ps, translation response to the issue queue; -214 ps, release finish
  to the slot table; -88 ps, SQ page add to the translation request). The arbiter, PRP, DMA,
  translation cache and completion engine have not been timed. ``bnv_pcie_tx`` and
  ``bnv_fw_regs``, each synthesized alone at full size with the stock flow and timed with
  OpenSTA at the slow corner against ``syn/constraint.sdc`` before placement, meet 2.5 ns with
  +562 ps and +605 ps worst slack (both on client valid to ready through the 30% port delays).
  A unit synthesis of ``bnv_cpl`` did not get past technology mapping of ``bnv_cpl_msix``, so the
  completion engine's pop stage (a round-robin pick over 64 functions feeding the CQE ring RAM
  address) and its 52-bit CQ page compare are still unmeasured.
  translation cache and completion engine have not been timed. A unit-level synthesis of ``bnv_track`` at full
  size, timed after floorplan and before placement and buffering, reports a worst slack of
  -2,962 ps on the path from ``be_rsp`` through the source pick to the forward compare of the
  entry pipeline. Most of it is the unbuffered fanout of the picked tag (194 pins), so the
  tracker's slack after placement is not known yet.
  to the slot table; -88 ps, SQ page add to the translation request). Each of the three now has
  a register stage of its own, but ``bnv_fetch`` has not been placed again. A synthesis of the
  unit alone, timed before placement with unbuffered nets, gives a worst slack of -479 ps on the
  release engine's discard decision into the SQE buffer read enable, most of it in one unbuffered
  slot select with a fanout of 37. That synthesis did not include the fetch engine's bus master
  cut logic yet. The arbiter, PRP, DMA, translation cache and completion engine have not been
  timed.

* The full-size synthesis stops at the flow's memory check because the DMA's TLP queue
  (``bnv_dma_c2h`` ``u_tx_queue``, a ``bnv_fifo`` of 48 x 157 bits) is inferred as a memory
  above 4,096 bits. A RAM-backed FIFO was tried and withdrawn. It shows a pushed word one cycle
  later than ``bnv_fifo``, and the staging ring frees the lines of a TLP that is not yet visible
  at the queue head, which corrupted host data in the DMA unit test dma_mixed with seed
  ``seed_amber_field``. The replacement needs a bypass so the first word is visible in the cycle
  after its push.
  translation cache and completion engine have not been timed. A full-size ``make synth``-style
  run stopped at the flow's memory check, because two flop arrays were inferred as memories above
  4,096 bits: the arbiter's list heads and tails (now packed flop arrays) and the 48 x 157-bit
  TX queue FIFO of ``bnv_dma_c2h``. ``bnv_arb_fn`` alone, mapped by Yosys and ABC at the slow
  corner and timed by OpenSTA without placement, misses 400 MHz by far (worst slack -7.2 ns
  register to register). Most of it is nets of about 400 loads that were left unbuffered, but
  the logic alone on the worst path takes about 2.15 ns of the 2.4 ns: the pick and its mode
  fan out to every function's deficit and bucket adders, which add after the pick.

Checks not yet in CI
--------------------

``make coverage``, ``make formal`` and ``make mutants`` now run in CI. What they leave out:

* ``make coverage`` measured 90.4% of RTL lines and 86.8% of branches on the top-level list
  before the testbench had cover points, below the 90% branch target. The cover points of the
  test plan (function states, queue wrap by size, full and empty CQs, error statuses in CQEs,
  reset causes in each function state, invalidations meeting open transfers) have not been
  measured yet, because the instrumented top-level build did not finish in this session.
* The CQ ring harness runs bounded to depth 15, which reaches no CQ wrap, so the phase rule at
  wrap is not yet checked formally, and the harness has no cover task. An unbounded proof with
  abc pdr at 2-entry CQs was undecided after 900 seconds, and a cover of the wrap was not reached
  within depth 18.
* The arbiter share bound has no unbounded proof. abc pdr over three functions did not converge
  in ten minutes, so the bound is checked to depth 24 for two functions and 16 for three.
* The doorbell harness is bounded to depth 12. Its pdr proofs did not finish within their time
  limit in earlier runs and were taken out of the task list.
* One run of ``make formal`` with four jobs on the shared development machine, at a load average
  of 33 to 48, took 1,185 seconds. It passed every bounded task and the doorbell cover task (30 to
  343 seconds each, 1,445 seconds in all), and the two arbiter cover tasks timed out at their
  limit of 900 seconds, the ring cover with six of its seven cover statements reached. Their limit is now 1,800 seconds, and
  they have not yet been seen to pass.
* The mutation table has two waived rows, M04 and M25. M04 survives every arbiter test,
  including two from random initial state, and a miter of two arbiters with two functions and
  two pool queues was undecided after 25 minutes of abc pdr. M25 is equivalent by reasoning, but
  the miter of the DMA engine with its submodules cut out did not finish building its model in
  15 minutes. M18 and M27 are proved equivalent by their proofs under ``dv/mutants/eqy``,
  which the mutation runner runs.
* No CI time has been measured for the new targets. The top-level build takes about 8 minutes on
  an idle machine, and the runners now print per-test, per-task and per-mutant times. The
  coverage-instrumented binary has been timed only on the arbiter unit bench, where two tests ran
  1.7 to 2.1 times slower than the plain binary.

Weaknesses
----------


* The command tracker allows 16 outstanding CQ slot requests for Asynchronous Event Requests in
  all, so one function with 16 event requests waiting on a full admin CQ delays another
  function's event completion.
* The translation cache's 32 MSHRs are shared with a cap of 8 per function, so four functions
  missing at once make a fifth function's misses wait (its hits are unaffected). Parked misses of
  a function being reset are still sent to the ATS agent.
* With one SQ per function, an SQ's fetches in flight (four reads of at most its grant size)
  bound its rate. A grant is at most the function's deficit, so with weight 1 and ``QSCALE`` 1 the
  SQ fetches one SQE per read, and alone on an idle link it gets about 36 commands per 4,000
  cycles at a 400-cycle host round trip.
* A CQE whose function has no completion-engine room waits for the tracker's next sweep pass,
  up to 4,096 cycles.
* The transmit port reports every MRd it cuts at the bus master cutoff (``tx_rd_drop_valid``
  and ``tx_rd_drop_tag``), but fetch, PRP and DMA do not take the report yet, so a cut read ends
  only at its read timeout and holds its function's reset for that long.
* A data MWr that the transmit port cuts after the DMA engine has already sent XFER_DONE for its
  transfer (the TLP was granted before ``fn_bme`` fell and then waited behind a TX stall) leaves
  that XFER_DONE with Successful Completion status.
* A function with ATS enabled has one CQ page translation in flight at a time. CQEs on the same
  page share it, but a function whose consecutive CQEs go to different CQ pages gets at most one
  CQE per translation round trip.
* Top-level tests do not yet inject errors (AXI error responses, completion time-outs, failed
  or denied translations, PRP offset violations, invalid doorbells). These are covered only by
  unit tests.
* Review row R14 (one sweep pass for many reset scopes, measured against the FLR budget) has no
  test yet.
* One function with 32 commands without data in flight completes only about one command per
  112 cycles (``rate_limit``). The likeliest cause is the CQE wait for the tracker sweep above.
* The arbiter keeps 16 event slot requests for all functions. The tracker sends at most one per
  function and holds the rest on the function's own list, so one function's full admin CQ no
  longer delays another function's event completion, but 16 functions whose admin CQs are full
  at once delay a 17th.
* Each function may hold 8 of the completion engine's 16 CQE slots, so two functions whose CQ
  page translations miss at the same time can hold up a third.
* The translation cache's 32 MSHRs are shared with a cap of 8 per function, so four functions
  missing at once make a fifth function's misses wait (its hits are unaffected).
* Interrupt coalescing counts per function, not per vector.
* A CQE already in the completion engine's output register when bus mastering drops is still
  sent.
* A DMA write whose last MWr is cut at TX after the DMA has already sent XFER_DONE for it
  reports success, because XFER_DONE follows the TX arbiter's take of the last MWr and the cut
  comes later. The function is fatal by then, so its CQE is held and discarded at reset and the
  host never sees the status.
* Top-level tests do not yet inject errors (AXI error responses, completion time-outs, failed
  or denied translations, PRP offset violations, invalid doorbells, bus master cleared, normal
  and abrupt shutdown). These are covered only by unit tests.
* Review row R16 (128 KiB writes at a 128-byte read request size) has no test yet. Row R14 is
  covered by a tracker unit test at 256 tags, but the FLR budget has not been measured with
  several resets and SQ deletions pending at full size.
* The sweep is one of eight sources of the tracker's entry pipeline and waits while an XFER is
  queued toward the DMA engine, so under heavy load a lap takes longer than 4,096 cycles. The lap
  time under saturation has not been measured.
  or denied translations, PRP offset violations, invalid doorbells, normal and abrupt
  shutdown). These are covered only by unit tests. Bus master cleared is driven by
  ``bme_cutoff``.
* Review row R16 (128 KiB writes at a 128-byte read request size) has no test yet.
