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

Targets
-------

* Throughput of 3.0 million 4 KiB random reads per second from 64 functions at queue depth 64,
  and 90% of the link's payload bandwidth with 128 KiB reads: not measured yet. No top-level
  test drives that load.
* Fair share within 5% over every 16,384-command window: missed in the arbiter-bound regime
  (see ``fairness`` above), and the link-bound regime is not measured.
* Latency within 400 cycles at p99 while 63 functions are saturated: not measured at the top
  level. The arbiter unit test ``qd1_load`` measures at most 19 cycles to grant beside 7
  saturated functions.
* FLR containment: the FLR time is measured (``flr_containment``), but the other functions'
  throughput during the FLR is not compared yet.
* 400 MHz on ASAP7: ``make synth`` and ``make pnr`` have not been run on the whole design. A
  unit-level synthesis and placement probe found three failing paths in ``bnv_fetch`` after
  placement (worst -538 ps, translation response to the issue queue; -214 ps, release finish
  to the slot table; -88 ps, SQ page add to the translation request). The arbiter, PRP, DMA,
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
* With one SQ per function, an SQ's fetches in flight (four reads of at most its grant size)
  bound its rate. A grant is at most the function's deficit, so with weight 1 and ``QSCALE`` 1 the
  SQ fetches one SQE per read, and alone on an idle link it gets about 36 commands per 4,000
  cycles at a 400-cycle host round trip.
* A CQE whose function has no completion-engine room waits for the tracker's next sweep pass,
  up to 4,096 cycles.
* Interrupt coalescing counts per function, not per vector.
* A CQE already in the completion engine's output register when bus mastering drops is still
  sent.
* Top-level tests do not yet inject errors (AXI error responses, completion time-outs, failed
  or denied translations, PRP offset violations, invalid doorbells, bus master cleared, normal
  and abrupt shutdown). These are covered only by unit tests.
* Review rows R14 (one sweep pass for many reset scopes, measured against the FLR budget) and
  R16 (128 KiB writes at a 128-byte read request size) have no test yet.
