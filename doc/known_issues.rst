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
* ``top:top:fairness``: function 0 at weight 1 got 907 commands in a 16,384-command window
  against a share of 455, and functions 3 to 7 all level off near 2,310 whatever their weight.
  A trial with a 40-cycle host round trip and shared tracker slots in proportion to the
  weights gave every function the same count (about 2,050), so a per-function limit other than
  the arbiter's weights sets the rate. The likeliest is the limit of four fetches in flight per
  SQ, since the test gives each function one SQ. The cause is not confirmed. The arbiter's own share test holds
  every window within 0.5%.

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
* A DMA write whose last MWr is cut at TX after the DMA has already sent XFER_DONE for it
  reports success, because XFER_DONE follows the TX arbiter's take of the last MWr and the cut
  comes later. The function is fatal by then, so its CQE is held and discarded at reset and the
  host never sees the status.
* Top-level tests do not yet inject errors (AXI error responses, completion time-outs, failed
  or denied translations, PRP offset violations, invalid doorbells, bus master cleared, normal
  and abrupt shutdown). These are covered only by unit tests.
* Review rows R14 (one sweep pass for many reset scopes, measured against the FLR budget) and
  R16 (128 KiB writes at a 128-byte read request size) have no test yet.
