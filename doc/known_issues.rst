Known issues
============

Every test that fails today, every target that is missed or not yet measured, and every feature
or weakness still open is listed here, each with its reason. A failing test is named as
``mode:bench:test``, and ``make test`` reports it as a known failure instead of failing the run.

Failing tests
-------------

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
  translation cache and completion engine have not been timed.

Checks not yet in CI
--------------------

* ``make coverage`` measures 90.4% of RTL lines and 86.8% of branches on the top-level list,
  below the 90% branch target, and the testbench has no covergroups yet. It is not run by CI.
* ``make formal`` has no unbounded proof. Each bounded check states its depth, and the ring
  check at depth 18 does not reach a CQ wrap. It is not run by CI, because its proofs take their
  full time-out.
* ``.ci/run`` took 15 minutes in a clean clone on the 8-core development machine, above
  the ten-minute aim. The top-level testbench build alone takes about 8 minutes.


* The mutation table has three waived rows (M04, M25, M27), one more than the limit of two.
  All three change the reset value of a flag that is rewritten before it is ever read, so no
  test can kill them, and eqy cannot prove them because it partitions the design at the changed
  flop. M18 is proved equivalent by eqy. Either an unbounded miter proof or a redraw is still
  owed for one of the three.

Weaknesses
----------


* The command tracker allows 16 outstanding CQ slot requests for Asynchronous Event Requests in
  all, so one function with 16 event requests waiting on a full admin CQ delays another
  function's event completion.
* Each function may hold 8 of the completion engine's 16 CQE slots, so two functions whose CQ
  page translations miss at the same time can hold up a third.
* The translation cache's 32 MSHRs are shared with a cap of 8 per function, so four functions
  missing at once make a fifth function's misses wait (its hits are unaffected). Parked misses of
  a function being reset are still sent to the ATS agent.
* A CQE whose function has no completion-engine room waits for the tracker's next sweep pass,
  up to 4,096 cycles.
* Interrupt coalescing counts per function, not per vector.
* A CQE already in the completion engine's output register when bus mastering drops is still
  sent.
* Top-level tests do not yet inject errors (AXI error responses, completion time-outs, failed
  or denied translations, PRP offset violations, invalid doorbells, normal and abrupt
  shutdown). These are covered only by unit tests. Bus master cleared is driven by
  ``bme_cutoff``.
* Review row R16 (128 KiB writes at a 128-byte read request size) has no test yet.
