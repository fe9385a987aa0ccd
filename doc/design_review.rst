Design review
=============

The plan was reviewed before design work by reviewers who had only the requirement and the plan.
Each finding below is a case they worked through step by step and showed to fail. The table keeps
the case, its severity, the change made to the plan, and the test or run that covers it. A row
whose test does not exist yet says "not yet".

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A 4-entry CQ shared by 8 SQs is full. A completion decides "full" in the same cycle as a
       head doorbell frees every entry, joins the wait list after the wake-up check, and the CQ
       hangs because no further doorbell comes.
     - serious
     - CQ slots are reserved at grant, so no CQE ever waits inside the block. CQ head events and
       the parking of SQs are decided in one arbiter stage with forwarding.
     - Arbiter unit test ``park_sweep`` (head doorbell swept over the cycle offsets around a grant), no-lost-wake-up assertion in the arbiter checker, CQ ring formal harness
   * - R2
     - The host rings tail = 20 once, the grant takes 8 and nothing lists the SQ again, so 12
       commands are never fetched. A doorbell that meets a fetch-done in the same cycle is lost.
     - serious
     - A grant appends the SQ again when entries remain. Doorbell, grant and fetch-done events
       of one SQ pass one read-modify-write stage.
     - Arbiter unit tests ``deep`` (tail of 20 rung once) and ``race`` (doorbell, grant and fetch-done at every offset)
   * - R3
     - Eight SQs on a CQ that the host stops draining hold tags until their function runs out of
       credits, and the function's other CQs stop.
     - serious
     - CQ slots are reserved at grant, and an SQ without a slot is parked on its CQ.
     - Arbiter unit test ``undrained_cq``, top-level test ``nto1``
   * - R4
     - A function at its cache quota misses on a set without its entries. The response is not
       filled, so the requester either misses forever or runs without an epoch count, and the
       next invalidation or FLR hangs.
     - serious
     - One delivery stage hands out translations from hits and from responses alike and counts
       the epoch there.
     - Translation cache unit tests ``quota`` and ``epoch``, pipeline model ``atc_pipe``
   * - R5
     - A host puts PRP2 as a list pointer at page offset 300h, and a rule that rejected any later
       offset failed a valid command.
     - serious
     - A list pointer may carry a qword-aligned offset. List blocks stop at the end of the list
       page, and the chain entry is the page's last qword.
     - PRP unit test ``prp_walk``, top-level test ``prp_chain``
   * - R6
     - A CQ deleted at tail 5 with phase 0 and created again writes its new CQEs at slot 5 with
       phase 0, and the host hangs. The admin queues do the same across CC.EN cleared and set.
     - minor
     - Create sends an initialise event to every owner of queue state and completes after all
       of them answer. A function reset clears the state of all its queues, the admin pair
       included.
     - Queue context unit test ``recreate``, lifecycle unit test ``cc_clear``, top-level tests
       ``cc_clear_reads`` and ``shutdown_abrupt`` (admin queues after CC.EN set again) and
       ``delete_parked`` (SQ created again)
   * - R7
     - FLR while completions wait on a full CQ. Dropped doorbells leave the waiters unserved and
       the FLR hangs, and freeing their tags splices wait lists across functions.
     - serious
     - No CQE waits on a full CQ. CQEs held while bus mastering is off sit in a per-function list
       that the reset discards.
     - Completion unit test ``fatal_hold``, top-level tests ``flr_containment``, ``flr_reads``
       and ``vf_disable`` (a CQ left full by the host during the reset)
   * - R8
     - An SQ is deleted during a 64 KiB transfer. The back end acknowledges the abort at once,
       the tag and buffer go to another function, and the old transfer copies that function's
       data into the first function's memory.
     - serious
     - Every XFER gets exactly one XFER_DONE and a buffer is reused only after it. Aborted
       transfers stop at the next TLP boundary. An entry is freed only after the acknowledgement
       and with no XFER outstanding.
     - Tracker unit test ``track_sq_abort`` with its no-free-with-XFER assertion, DMA unit test
       ``dma_abort``, top-level test ``delete_sq_inflight`` (32 to 64 KiB transfers)
   * - R9
     - Two invalidations for one function arrive back to back with reads in flight. The second
       waits on the ordered stream and every other function's translations wait behind it.
     - serious
     - Invalidations go into a 32-entry table at once, and each function has a ring of four
       epochs.
     - Translation cache unit test ``inval_b2b``, message model ``ats_msg``
   * - R10
     - A read tag times out and is reused, and the late completion is taken as the new read's
       data.
     - serious
     - Timed-out tags are quarantined until their completion arrives or a longer timer expires.
       Requester ID and byte count of each completion are checked.
     - Fetch unit test ``fetch_late_cpl``, DMA unit test ``dma_timeout``, PRP unit test ``prp_timeout``, top-level test ``err_data`` (late completion while two other functions keep the data tags busy)
   * - R11
     - With weights 1 to 8 and 4 KiB reads the tracker fills, each function keeps its reserved
       entries busy, and shares follow occupancy, so a weight-1 function gets more than twice its
       share.
     - serious
     - Weights apply at the arbiter, at the DMA's choice of transfer, and through shared caps
       set in proportion to the weights. An SQ may have up to 32 SQEs in fetch.
     - Arbiter unit test ``share`` and formal harness ``arb_share``, top-level tests ``fairness``
       (no data) and ``fairness_link`` (4 KiB reads, tracker full), 64 functions, every window
   * - R12
     - One guest writes its CQ head doorbell every cycle, and with head arrays in one-port memory
       the completion engine's reads for every other function starve.
     - serious
     - The register target keeps no tail or head array. Doorbells travel as events to the one
       owner of each copy, and arrays that need a read and a write per cycle are 1R1W.
     - Register unit test ``db_flood``, arbiter unit test ``db_flood``, top-level test
       ``iso_doorbell_flood`` (another function's latency under a doorbell flood)
   * - R13
     - With a 1.0 us host round trip the SQE fetch alone takes 400 cycles, so doorbell to
       dispatch cannot fit in 80 cycles.
     - serious
     - The latency figure counts the controller's own cycles, with the host model's time for the
       SQE read subtracted per read, and the raw figure is reported beside it.
     - Top-level tests ``latency_idle`` and ``latency_loaded``, which report both figures
   * - R14
     - The abort sweep took one 4,096-cycle pass per scope, so an FLR queued behind four other
       resets and 16 SQ deletions ends after more than 20,000 cycles.
     - serious
     - One sweep pass retires every pending scope.
     - Tracker unit test ``track_multi_abort`` (three function resets and one SQ deletion retire
       within three laps of the last acknowledgement), top-level test ``flr_crowd`` (FLR beside
       four resets and 16 SQ deletions)
   * - R15
     - A guest writes invalid doorbells every cycle, one event per write fills the firmware
       queue, and other functions' events are lost.
     - serious
     - The first invalid doorbell per function is recorded with a sticky flag that raises one
       event until cleared, and each function has a reserved share of the event queue.
     - Register unit test ``db_flood``, firmware register unit test ``evq_reserved``, top-level test ``evq_flood``
   * - R16
     - Completion space reserved in 512-byte blocks halves write bandwidth at a 128-byte read
       request size.
     - minor
     - Space is reserved in 64-byte lines of a 1R1W buffer.
     - Top-level test ``write_128k_mrrs128``, which reports the bandwidth at both sizes

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The back end splits a 16 KiB read into two 8 KiB XFERs. Seeing only 8 KiB, the PRP engine
       takes PRP2 as a data pointer, and read data overwrites the host's PRP list.
     - serious
     - XFER carries the command's total data length, and the PRP walk decides the meaning of
       PRP2 and of a list page's last entry from it.
     - PRP unit test ``prp_walk`` (commands split into several XFERs)
   * - S2
     - The last MWr to a page is taken by the transmit pipeline, the core then stalls TX, the
       epoch count reaches zero and the invalidation completes while the write is still inside
       the block. The write then lands in a page the host has given to another guest.
     - serious
     - A write's epoch count is released when the core takes its last beat, and the core orders
       invalidation completions behind the TX TLPs it took earlier.
     - Message model ``ats_msg`` and its early-release variant, which finds the case; top-level
       tests ``ats_inval`` and ``ats_inval_stall``
   * - S3
     - Three SQs are parked on a full CQ. The host deletes the middle one and creates it again on
       another CQ, its next link is overwritten, and the third SQ is never served again.
     - serious
     - On an SQ deletion the CQ's whole parked list returns to the ready lists and the deleted
       SQ is dropped when popped. The deletion completes only when the SQ is on no list and has
       no fetch in flight.
     - Arbiter unit test ``delete_parked``, top-level test ``delete_parked``
   * - S4
     - An Asynchronous Event Request holds the only usable slot of a 2-entry admin CQ, so the
       next admin command is parked forever although the CQ is empty.
     - serious
     - The slot of an Asynchronous Event Request is returned when it is dispatched and reserved
       again when it completes, and the completion waits in a per-function structure until a
       slot is free.
     - Arbiter unit test ``aer_slot``, tracker unit tests ``track_aer`` and ``track_aer_flood``,
       top-level test ``aer_isolation``
   * - S5
     - A guest cycling through nine pages of one set evicts, on every miss, the SQ page
       translation of a queue-depth-1 guest on the same set, whose fetches then take a
       translation round trip and miss the 400-cycle latency bound.
     - serious
     - Each function owns a range of cache sets and fills only its own ways, so no guest can
       evict another's translations.
     - Translation cache unit test ``quota``
   * - S6
     - With 63 functions flooding commands without data, a queue-depth-1 function waits for a
       whole deficit round of about 819 cycles before its fetch, against a 400-cycle bound.
     - serious
     - A function that becomes active after being idle may take one grant ahead of the round, at
       most once per round, charged to its deficit.
     - Arbiter unit test ``qd1_load``, top-level test ``latency_loaded``

Isolation rework
----------------

These cases were found by working the isolation rules through the completion path after the
second review.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - Two functions whose CQ page translations miss each hold 8 of the completion engine's 16
       CQE slots for a host round trip, and every other function's CQEs wait behind them.
     - serious
     - Built CQEs wait on a ring of their own function. Each function has one CQ page translation
       in flight, with the function number as the request id, so a miss holds only its own ring.
     - Completion unit test ``xlat_isolate_many`` (408 cycles before the fix, 12 after)
   * - I2
     - With one translation in flight per function, a function's burst of CQEs on one page takes
       a translation round trip per CQE and cannot keep up with the back end.
     - serious
     - A good translation serves up to 32 CQEs of the same page. The last of them, or an empty TLP
       that the transmit port drops, carries the release, so an invalidation still waits for
       every CQE that used the page.
     - Completion unit tests ``xlat_isolate`` and ``random``, translation count assertions in the
       completion checker
   * - I3
     - A CQE already in the completion engine's output register, or any request granted before
       ``fn_bme`` falls, is sent long after the fall when the core stalls TX.
     - serious
     - The transmit port cuts a request whose function has had bus mastering low since the
       previous cycle when its header would be offered, releases its translation in order and
       reports a cut read by tag.
     - TLP unit test ``tx_cutoff``, completion unit test ``bme_cut``, cutoff assertion in the
       transmit checker
   * - I4
     - Coalescing per function lets one vector's CQEs release, or hold back, another vector's
       messages.
     - minor
     - Count and start tick per vector in RAM, a scan that visits one vector per cycle, a
       per-vector disable, and no coalescing for admin CQs.
     - Completion unit tests ``coal_vectors`` and ``coal_time``, top-level test ``coal_vector``

Admission window
----------------

The link-bound fair share was still far off after R11's fix, because with every function at its
command slot limit the slot limits, not the weights, decided who entered. The plan then put a
global admission window in front of the tracker, and one reviewer who had the requirement and the
whole plan worked cases through it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R17
     - 64 functions with weights 1 to 8 run 4 KiB reads limited by the link. Every function sits
       at its 32 reserved slots plus its shared cap, the arbiter never has to choose, and shares
       follow the weights only up to 4 (52.93% off).
     - serious
     - A global admission window of W I/O commands in flight, refilled by the deficit pick.
     - Arbiter unit test ``window_full`` (shares and the W + 7 bound at every grant), top-level
       tests ``fairness`` and ``fairness_link`` at the reset values but the weights, and
       ``fairness_backend`` (not written yet)
   * - R18
     - With the window full a place frees about every 120 cycles and a deficit round lasts about
       34,000 cycles. A queue-depth-1 function allowed one express grant per round waits a round
       for its second command, and behind a slow back end its command also waits behind the
       window's backlog at the back-end port.
     - serious
     - A function with no command in flight passes the full window with one command every time,
       and express commands go to the back end ahead of queued ones.
     - Arbiter unit test ``express``, tracker unit test ``track_express_stream``, fetch unit
       test ``fetch_express``, top-level tests ``latency_loaded``, ``latency_loaded_backend`` and
       ``latency_loaded_backend_hold``
   * - R19
     - A guest rings its doorbell each time its last command completes, takes an express grant
       each time, and its debt vanishes whenever its lists empty, so it gets twice its share.
     - serious
     - An express grant carries one command and is charged to the deficit. The debt is kept when
       the lists empty, clamped at one quantum, and repaid from later quanta.
     - Arbiter unit test ``express`` and the formal task ``arb_share`` (a guest that runs dry
       beside backlogged functions), top-level test ``share_drain_guest`` (not written yet)
   * - R20
     - Five guests whose commands the back end holds about 1 ms climb to their slot caps and fill
       a window of 300, so every other function runs at the rate those commands finish. An FLR'd
       function holds 64 places until the sweep frees its entries.
     - serious
     - A per-function cap at the weighted share of the window among active functions plus one
       quantum. A function's places return when its reset, a deletion or CFS begins.
     - Arbiter unit tests ``cap``, ``win_reset`` and ``win_delete``, top-level test
       ``flr_containment_full``, and ``share_slow_guests`` (not written yet)
   * - R21
     - With one SQ per function the SQ leaves its list at the fetch limit, the function's lists
       read empty and it loses its deficit, so weights 5 to 8 get the same commands per round.
     - serious
     - A positive deficit is cleared only when the function has no unfetched entries and no
       command in flight. A grant takes up to the smaller of the deficit and 8 commands.
     - Arbiter unit test ``window_full`` (one SQ per function), top-level test ``fairness_link``
   * - R22
     - Admin slots outside both the reserved entries and the shared pool do not fit in 4,096
       tags, admin commands wait for the deficit pick behind a full window for up to a round,
       and outstanding Asynchronous Event Requests can hold every admin slot.
     - serious
     - 8 admin slots per function taken from the 4,096 (the shared pool is the rest), at most 4
       Asynchronous Event Requests per function, and a round-robin admin lane outside the window
       and the deficit.
     - Arbiter unit tests ``admin_lane`` and ``admin_hold``, top-level test ``admin_lane_full``
       (not written yet)
