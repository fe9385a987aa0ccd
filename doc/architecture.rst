Barbet-NVMe architecture
========================

Barbet-NVMe sits between the hard PCIe core and the firmware-owned back end of an SSD controller.
To the host it looks like 64 NVMe controllers, one per PCIe function, but inside there is one set
of engines that serves all of them from shared pools. The hard part is not NVMe itself but
keeping guests apart. Each VF goes to a different guest, and a guest that floods its queues,
programs garbage PRPs or resets its function must not move another guest's latency or touch its
data. Almost every structure below is shaped by that rule. A shared resource is either split by
function or reserved before it is used, and nothing that can wait on one function's condition
sits in a shared queue.

This page walks through the design as a new team member would meet it. The exact port and
register behaviour is in the interface specification, and the faults found in review, with the
tests that cover them, are in the design review.

Block diagram
-------------

::

                 RX TLPs                                              TX TLPs
   PCIe core ───────────► bnv_pcie_rx ─── CplD by tag ──┐        ┌──► bnv_pcie_tx ───► PCIe core
                              │                         │        │         ▲  ▲  ▲
                        MMIO  ▼                         │        │         │  │  │
                          bnv_regs ── doorbell events ──┼─► bnv_arb        │  │  │
                           │   ▲                        │      │ grants    │  │  │
                CC events  ▼   │ CSTS                   │      ▼           │  │  │
                          bnv_life ◄── busy flags ──    ├─► bnv_fetch ─────┘  │  │
                           │                            │      │ SQEs         │  │
                           ▼                            │      ▼              │  │
                          bnv_qctx ◄── admin create ─── │  bnv_track ◄──► back end
                           │  init events to owners     │      │ XFER         │  │
                           ▼                            │      ▼              │  │
                      (regs, arb, fetch, cpl)           ├─► bnv_prp ◄──► bnv_dma ◄──► AXI buffer
                                                        │                     │
                                                        └─► bnv_dma ──────────┘
                            bnv_atc ◄──► ATS agent            bnv_cpl ── CQE, MSI-X ──► TX
                            bnv_fw_regs ◄──► APB firmware

Every unit runs on the one clock and leaves reset together. ``bnv_top`` instantiates the units
and connects them by name, and holds no logic of its own apart from the reset synchronizer.

Following one command
---------------------

A 4 KiB read for one function is the best way to see how the units fit together.

The host writes an SQE into its SQ in host memory and then the SQ tail doorbell. The doorbell
arrives as a two-beat MWr on RX. ``bnv_pcie_rx`` turns it into a register access, and
``bnv_regs`` decodes the function and queue, checks the value against its own copy of the
queue's size and existence, and sends a doorbell event to the arbiter. The register target keeps
no tail or head array. Doorbells travel as events to the one unit that owns each copy, which is
what lets the block take a doorbell every cycle from every function at once.

The controller registers (CC, AQA, ASQ and ACQ of all 64 functions) are flops in ``bnv_regs``.
We keep the decoded function one-hot, read the addressed function through an AND-OR tree, and
write one cycle after the decode from a registered one-hot enable, so no single net reaches every
function's registers. The write still pending in that cycle, or a lifecycle clear, is forwarded
to the next access, so a read or a CC event right after a write sees the new value. Only the
``regs_fn_cc`` copy that other units read moves one cycle later, and they use it only long after
the CC write (AMS, MPS and the queue entry sizes are fixed while CC.EN is set).

``bnv_arb`` owns the SQ tail copy and fetch head. Doorbell events, grant results and fetch
completions for an SQ all pass one read-modify-write stage with forwarding, so a wake-up can
never be lost between them. An SQ that has entries, is not already listed and has fewer than 32
SQEs in fetch is appended to its function's ready list for its priority class. The limit counts
SQEs rather than reads, so an SQ that only gets small grants (a low weight, or a function short
of tracker credits) can still keep up with its share. We keep each SQ's listed flag and its count
of granted SQEs in the pointer RAM beside the tail and head. Fetch done counts the SQEs fetched in
RAMs of its own, two cycles after it is taken, and the SQEs in fetch are the difference. The
pipeline forwards the done counted in the same cycle, so both paths see one order: the grant in
stage C, then the done, then the op in stage B. A done that takes an SQ below the limit sends it
back through the pipeline for a relist check. Only the SQ valid flags stay in flops, because they
must be clear from reset. The lists are
linked lists in RAM, so picking the next SQ is a pop. The function-level scheduler then picks an
eligible function by deficit round robin, the function's own NVMe arbitration pops an SQ, and a
grant of up to eight SQEs goes to the fetch engine. Before granting, the arbiter reserves
tracker credits for the commands and slots in the SQ's CQ, which is the trick that keeps a full
CQ from stalling anybody but its own SQs. Admin SQs have a lane of their own, served round robin
across functions, and each function has 8 tracker slots for admin commands outside its 32
reserved I/O slots, so a Delete I/O SQ is still fetched when the back end sits on every I/O
command of the function and on all of its Asynchronous Event Requests.

``bnv_fetch`` takes a slot and a read tag, translates the SQ's page through ``bnv_atc`` and
sends one MRd. Completions may come back split and in any order. Each slot reassembles its own
SQEs, and slots of one SQ are released to the tracker in issue order, so commands keep their SQ
order. The fetch engine owns SQHD.

The SQE of an express grant reaches the tracker on a stream of its own. Behind a slow back end
the tracker takes normal SQEs only as fast as the back end takes COMMANDs, so an express SQE
behind them would wait for several back-end turns. When an express slot is ready while a normal
slot is stuck half-way, the release engine parks the normal slot, hands over the express SQE and
then resumes the normal slot from the line where it stopped. The tracker takes at most one SQE
per cycle from the two streams and takes the express one first.

``bnv_track`` allocates a tag (the credit was already reserved), keeps the PRP pointers, CID and
queue numbers, and sends COMMAND to the back end. Admin Create and Delete commands go to
``bnv_qctx`` instead, which executes them in hardware.

The back end reads the media into its buffer and sends XFER. ``bnv_dma`` queues the transfer on
the function's list, takes a transfer context, asks ``bnv_prp`` for the page segments, translates
each 4 KiB granule, reads the buffer over AXI, realigns it to the host address and sends MWr
TLPs. When the transmit port has sent the header of the last one, it sends XFER_DONE. It waits
for the header and not just for the hand-over, because a TLP held behind a TX stall can still be
cut at the bus master cutoff, and its transfer must then end with Data Transfer Error. The back
end sends COMPLETE, the tracker holds it until no transfer of that command is outstanding, so
the data always precedes the CQE, and then ``bnv_cpl`` writes the CQE, flips the phase at wrap,
frees the tag and sends the MSI-X message after the CQE.

Ownership
---------

Every piece of queue state has exactly one writer, so no two units ever read, modify and write
the same word.

=========================== ===================
State                       Owner
=========================== ===================
CC, AQA, ASQ, ACQ           ``bnv_regs``
Size-and-valid copy         ``bnv_regs``
CSTS, generation, run state ``bnv_life``
Queue configuration         ``bnv_qctx``
SQ tail copy, fetch head    ``bnv_arb``
CQ slot counters            ``bnv_arb``
SQHD                        ``bnv_fetch``
Tracker entries             ``bnv_track``
PRP cursors                 ``bnv_prp``
Read tags for data          ``bnv_dma``
CQ tail and phase           ``bnv_cpl``
MSI-X table and PBA         ``bnv_cpl``
Translation cache, epochs   ``bnv_atc``
Firmware configuration      ``bnv_fw_regs``
=========================== ===================

When a queue is created, ``bnv_qctx`` sends an initialise event that carries the whole queue
configuration to every owner (register target, arbiter, fetch engine and completion engine),
and the Create command completes only after all four have answered. Each owner keeps the fields
it needs in its own RAM. This is why a re-created queue always starts at tail 0 and phase 1.

Generations
-----------

Each function has an 8-bit generation number in ``bnv_life``. Everything in flight, from a
fetch slot to a transfer context or a held CQE, carries the function and its generation from the
moment it was created. A function reset increments the generation, and each unit compares at its
next checkpoint and drops stale items rather than acting on them. This is what makes a reset
cheap for the other functions. There is no global flush, just a number that makes one
function's old work invisible.

Resets
------

FLR, VF disable, CC.EN cleared and abrupt shutdown share one sequence in ``bnv_life``. It stops
the function's grants and doorbells, bumps the generation, asks the tracker to send ABORT and wait
for ABORT_ACK, and then waits for every unit's busy flag for that function to drop. Each unit
raises its flag while it holds anything of the function (tracker entries, fetch slots, transfer
contexts, data and list read tags, MSHRs and epoch counts, held CQEs). A quarantined SQ fetch,
data or list read does not count, because it takes no data and drops its late completion, and
waiting for it could take ``QUARANTINE_TIMEOUT`` cycles. Its tag stays out of use until then, so
the late completion can never reach the function's new generation. A transfer context that was stopped in the middle
of a PRP list walk must still see its chunk closed, so the list prefetcher never reads a block for
an old generation and ends the walk with an error segment instead. Then the function's queues are
deleted one per init event, its translations are dropped by a cache generation bump, and for FLR
its registers and MSI-X state are cleared. A CC write reaches ``bnv_life`` four cycles after its
last beat on RX, so it can arrive after an FLR that came later on the port. The register target
therefore judges a control register write by the FLR flag of three cycles before its decode stage,
and ``bnv_life`` adds a CC.EN clear or an abrupt shutdown that arrives this way to the running FLR
as a cause. The budget is 20,000 cycles from ABORT_ACK. The reset waits for the rest of one
tracker sweep lap and one more whole lap. A lap is 4,096 cycles when the
sweep has the entry pipeline to itself and at most 8,192 under load, because a visit that loses a
cycle to another source wins the next one. Two laps, about 1,100 queue deletions and a host round
trip still fit. The DMA engine answers the queued XFERs of a function in reset ahead of the other
functions' turns and without a transfer context, so the drain never waits for contexts that other
functions hold with long transfers.

A normal shutdown uses a shorter drain. The function leaves ``FN_RUN``, which stops new grants,
and ``EV_SHUTDOWN`` is raised once the arbiter, the fetch engine and the tracker hold nothing of
it. The arbiter sees the run state through its registered pick candidates and then its registered
pick, so a grant can still be popped up to ``ARB_STOP_CYCLES`` (2) cycles after the state changes,
and it shows in the arbiter's busy flag one cycle after the pop. Both drains therefore ignore the
busy flags until the function has been out of ``FN_RUN`` for ``ARB_STOP_CYCLES`` cycles. For
example, with the CC.SHN write taking effect in cycle N, a grant popped in cycle N+1 is counted
from N+2, which is the first cycle the drain samples. If the arbiter's pick gains a stage,
``ARB_STOP_CYCLES`` in ``bnv_pkg`` must grow with it. The arbiter checker asserts that every grant
pop has its function in ``FN_RUN`` that many cycles earlier.

Clearing bus master enable on a running function is treated as a fatal error of that function.
Its CQEs and MSI-X messages wait in a per-function structure inside the completion engine, never
in a shared queue, until the host resets the function.

Arbitration
-----------

There are two levels. Inside a function we run whatever CC.AMS selected, round robin or
weighted round robin with the urgent class. Across functions we run deficit round robin counted
in commands, with each function's quantum set from its weight. IOPS and bandwidth token buckets
cap a function's rate. The weights only decide the shares where commands wait, and for 4 KiB
reads the link, not the arbiter, is the bottleneck. We therefore keep the backlog in front of the
arbiter with a global admission window. The arbiter counts the I/O commands granted and not yet
freed against the firmware limit ``ADMIT_WINDOW`` (512 at reset), and while the window is full
every freed place goes to the deficit pick. A grant may still carry up to 8 commands, so the
window overruns by at most 7. Without the window, per-function tracker limits decided who got
in, and the shares went flat above weight 4 in the link-bound test.

Two rules keep the window from undoing isolation. A function with nothing in flight may pass a
full window with one express command, charged to its deficit, and the tracker sends it to the
back end ahead of queued commands, so a queue-depth-1 guest never waits for the window. And no
function may hold more than its weighted share of the window among the active functions plus one
quantum, so a guest whose commands the back end holds for a long time cannot fill it. A
function's places return at once when its reset, a Delete I/O SQ or CSTS.CFS begins, while its
tracker entries stay held until the sweep frees them.

An express grant is never larger than one command, and its debt is kept down to one quantum and
repaid from later quanta. A full eight-command grant to a weight-1 function would be eight
rounds of its share at once, and paying it back would leave the function out of the next seven
rounds, which shows as a 14% shortfall in a 16,384-command window of 64 functions.

Translation
-----------

When a function has ATS enabled, every DMA address goes through ``bnv_atc``. The cache has 128
sets of 8 ways. Each function owns a range of sets, two by default, and fills only its own
ways, so a guest that cycles through many pages can only evict its own translations. Misses
merge by page into 32 MSHRs, and the ATS agent answers on one ordered stream that also carries
invalidation requests.

Invalidation is the delicate part, and it was model-checked before the logic was written.
Every translation handed to a client is counted in its function's current epoch, and the client
releases the count when the last TLP that used it has left. For writes that means when the core
takes the last beat on the TX port, not when the transmit pipeline takes it. An invalidation
moves its function to the next of four epochs and completes when the closed epochs have drained.
Invalidations are taken off the stream at once into a 32-entry table, so one function's slow
drain never holds up another function's translation responses.

An invalidation closes the MSHRs of its range as it arrives, and only those whose request the
agent has already taken. A closed MSHR still answers its waiters, but it takes no more merges and
does not fill. Requests sent later are left open, because the ordered stream answers them with
the new mapping. For example, an invalidation may wait in the table for a free epoch while a miss
on its page sends a request. When the invalidation is applied, new misses on that page still
join the request that is already out.

The completion engine needs care of its own, because a built CQE has already taken its CQ slot
and cannot be given back. Each function keeps its built CQEs on a ring of eight entries and asks
for one CQ page translation at a time, with its function number as the request id. A good
translation then serves the following CQEs of the same page, up to 32, and the last of them
carries the release through the transmit port, or an empty TLP does when the function goes idle,
so the count still comes back only after every CQE that used it has left. A function whose
translation misses or whose bus mastering is off waits on its own ring and holds nothing that
another function needs.

Data movement
-------------

``bnv_prp`` keeps a cursor per tag, so a command that the back end splits into several XFERs
continues its PRP walk where it stopped. The XFER carries the command's total length, because only
the total says whether PRP2 is a data pointer or a list pointer. List pages are prefetched in blocks
of up to 512 bytes. Each list read takes a free tag from the PRP engine's 32, not a tag of its
context, so a tag quarantined after a timeout or a bad completion keeps only itself out of use and
the context takes its next walk at once. A list read that is still open when its walk ends is handed
to its tag in the same way, and the context is idle as soon as no beat of the read is in the
completion pipeline. The tag keeps the read's function and translation epoch. It drops the
completion when it arrives, is quarantined once ``READ_TIMEOUT`` has passed since the read's issue,
and releases the translation to the cache after either event. For example, when function 0's
transfer is stopped between chunks with a list read open and the host never answers it, function
63's next walk on that context reads its list at once instead of waiting ``READ_TIMEOUT`` for
function 0's read.

A walk can fail while the prefetcher is translating or sending the next block of its list. We
drop such a block once its walk has ended or its context has taken a new walk. A walk that fails
at intake starts no prefetch. A read is loaded into the header register only while its walk has
a chunk open, and a read prepared between chunks waits for the next one. From then on the walker
does not pick the context until the read has left the block. No list read therefore leaves after
its transfer's XFER_DONE. ``bnv_pcie_tx`` reports each PRP read with ``tx_prp_hdr_valid`` as its
header leaves the port, or in the cycle after it cuts the read at the bus master cutoff, and we
keep the contexts of the reads inside it (two at most) in order. Because the DMA engine sends
XFER_DONE only with the context's chunk closed, this covers a walk that fails, a transfer that the
DMA engine stops or fails, and a read handed to its tag, which has always been sent by then. For
example, when ``pcie_tx_ready`` is low for 2,000 cycles just as a walk reaches a misaligned entry
while the read of its next block waits in the output register of ``bnv_pcie_tx``, the Invalid PRP
Offset segment and the XFER_DONE behind it wait for that read to leave. With TX free, a context
waits two cycles longer per list read than it would for the header register alone, the time the
read takes through the hold and output registers.

A transfer can also end outside the PRP engine, for example on an AXI error or an abort. The DMA
engine drives a live bit per context from its own context flags (``dma_prp_ctx_live``), and we
read a list only for a context whose bit is set. There is one exception. A stopped transfer cannot
send its XFER_DONE while its chunk is open, so a walk with an open chunk and an empty ring may
still read the block it needs to close that chunk. It closes the chunk with ordinary segments,
which the stopped context drops. The walk reports no error of its own for the stop. A walk kept
for the next chunk is given up as soon as the bit drops, so the next XFER of a command restarts
from the cursor. A chunk request that left the DMA engine just before the stop can still continue
such a walk. Its block that was chosen but not sent when the bit dropped is then given back to the
ring instead of failing the walk, and the walk reads it again to close the chunk.

We keep the last two free transfer contexts for express XFERs, so that a function at queue depth 1
never waits for another function's transfer to end. The allocation counts the free contexts from the
busy flags, less the pop that is being placed. A function with no context, nothing parked and
exactly one XFER queued (``fn_single`` from the queue) may start whenever a context is free, and any
other function only while more than two are free and it is below its ``XCTX_LIMIT``. The queue picks
an express XFER the way it picks a flush, from a candidate registered a cycle ahead and checked
again, and the turn does not move for it. For a backlogged function the pick also needs the debt to
be at most one quantum, and the pop is charged like a turn pop. The allowance lets such a function
absorb a short burst without waiting for a share round. For example, with functions 0 to 3 at queue
depth 64 holding 14 contexts, a 4 KiB XFER of function 4 finds two contexts free and is popped a
few cycles after it reaches the queue, and its MWr then pass the bulk ring's.

Charging alone does not hold a function to its share when its back end sends XFERs one at a time.
The others sit at their context limit, so rounds end almost every time one of their transfers ends,
and the cap of two quanta costs them nothing. A function waiting alone (``waiting_alone`` is
backlogged and has one XFER queued, nothing open and no positive deficit) would be paid at each of
those rounds and would start a transfer as soon as its last one finished. We therefore pay it only
at the end of a share round, which is clocked by the data moved. The engine's line counts for the
arbiter are summed from one share round to the next, and the share round ends once they reach the
quanta of the functions that are active or in debt. A serial function is idle between its XFERs, and
counting only active functions would shorten its share rounds by that fraction. With four weight-1
functions and 4 KiB transfers, one of them serial, the serial one gets 4 KiB in every 16 KiB. A
scalar accumulator adds one function's weight per cycle and registers the sum after each sweep, so
there is no adder tree over the 64 functions. A stalled neighbour moves no data, so a cycle in which
no context offers a segment, no MWr is offered and no read completion is taken counts as moved at
the link rate (10 sixteenths of a line). A slow link keeps MWr waiting at TX, and those cycles count
only what leaves. A time floor would not tell the two apart. The share round also ends at once when
nothing else is active.

The queue alone cannot tell a queue-depth-1 function from a serial one, because both show one XFER
at a time. The tracker can, because it holds each command from the SQE fetch until its entry is
freed. ``bnv_track`` keeps a count of I/O entries per function (``fn_io_count_q``) and
``fn_light_q``, which marks a function light while it holds at most one of them. Admin entries are
left out, because a guest keeps an Asynchronous Event Request outstanding all the time and would
otherwise never be light. Both are written at the one index whose count changes, so the flag needs
no compare per function. It leaves as ``track_dma_fn_light``, and ``bnv_dma``
registers it once more before the queue uses it. A light function goes express in any debt and is
never waiting alone, so a queue-depth-1 function beside 63 saturated ones is not held to one
transfer per share round. It is still charged for its pops, but only while its debt is at most one
quantum (``pop_s1_free_q`` marks the rest). Nothing else pays off that debt while the function keeps
going express, and without the limit it would grow until the deficit wrapped. A serial function at
queue depth 64 has its other commands in the tracker whether they wait for a grant, at the back end
or for their transfers, so the share rounds hold it however soon the arbiter grants them.

``bnv_dma`` registers ``fn_one_xfer`` (the function holds exactly one context and has nothing
queued) per context as ``ctx_express_q``, which sends the transfer's first segments to the express
ring of the controller-to-host mover and makes its host reads express reads. A backlogged function
starts no XFER with more than one quantum of debt, by turn or as express, so that priority goes only
to its transfers that the deficit round robin has admitted, and a serial function's transfers
finish faster but do not start more often. The serial function needs the express ring to reach its
share at all, since on the bulk ring it is one context among up to 14 that are planned in turn. Its
4 KiB segment in the express ring would then sit ahead of a queue-depth-1 function's, so
``bnv_dma`` also passes the light flag per context (``ctx_light_q``) to ``bnv_dma_c2h``. The
planner adds a backlogged context's MWr to the express ring only while fewer than 16 lines are in
use there, and a light context bound for the express ring takes the planning turn from any context
except another light one. The queue-depth-1 function then waits behind at most about 1 KiB of the
serial function's MWr.

A resume from the park store needs the same room as an ordinary pop. The queue stops picking while
a resume waits, so that no pop takes the context that the resume counts on, but an express XFER is
still picked when only the reserve is free, because the resume cannot go then and the two never
meet on one context. Parking starts once no more than the reserve is free, and an express XFER
counts as a function waiting for a context only when none is free.

The DMA engine's translation requests take ids from a pool of 64 in ``bnv_dma_park``, not the
number of their context, so an answer finds its transfer whether the transfer holds a context
or has been parked. The park store is a RAM addressed by the id that the parked transfer waits
on, and it is limited to 48 entries so that the 16 contexts always find a free id. A context is
parked only when nothing of its transfer is in flight elsewhere, which makes parking look to the
PRP engine like the end of one XFER and the start of the next XFER of the same command on
another context: the live bit drops, the kept walk is given up, and the resumed transfer's next
chunk request reloads the tag's cursor. Stops reach a parked entry through a tag compare for
aborts and its function's reset, fatal and bus master state, so a stopped entry ends with the
status of its first stop as soon as its translation is answered, without waiting for a context.

``bnv_dma`` is the largest unit. Controller-to-host data is read from the AXI buffer and
realigned to the host address. Host-to-controller data is read from the host with MRd split at
the function's MRRS, and each read reserves its tag and its completion-buffer space (in 256-byte
blocks) before it is sent, so completions are always accepted at line rate and RX never stops. A
read tag whose completion times out is quarantined until the completion shows up or a longer
timer expires, so late data can never land in a new read.

A function at queue depth 1 must not wait behind another function's host reads, which would
otherwise fill the completion buffer and the tags and leave it about one issue turn in sixteen.
``bnv_dma_h2c`` takes the express flag of each context from ``bnv_dma``, the same flag that picks
the express ring of ``bnv_dma_c2h``, and treats the reads in the first 4 KiB of such a transfer as
express reads. They are planned and written to the buffer ahead of bulk reads, and bulk reads leave
4 KiB of the buffer and eight tags to them, so they are issued at once.

That alone is not enough, because the host answers the reads it holds in any order. With 64-byte
completions each line takes two RX beats, so 24 KiB of bulk reads that fall due together keep RX
busy for about 800 cycles, and an express read among them can be answered last. A hard cap on the
bulk reads beside an express function would protect it too, but would hold the other functions
far below the link rate. We pace them instead, below the rate at which the host answers, so no queue of them
builds up at the host, and we stop them briefly when an express transfer starts, because the bulk
reads issued in that window would fall due together with its completions. The pacing starts with
each express read of a short transfer and lasts long enough to cover the gap between the commands
of a queue-depth-1 function. A longer lone transfer does not start it, since the rest of its own
data would then be paced. Stage 2 of the planner writes the read's header and tag fields whenever
it is ready and lets only the valid bits wait for the context's offer, because the offer comes
late from ``bnv_dma`` and the take fans out to every tag.

The buffer is split into 128 blocks of 256 bytes, and the free ones sit in a list in flops. At
issue a read pops the blocks that cover its lines from the head of the list in one go, and its
block list is written with its other fields into the tag RAMs. Completion beats and the AXI writer
turn a line of the read into a buffer row through that list, and the rotation into dword banks
works as for a plain ring. When the read has been written out or has failed, a small walker picks
it by its tag flags, reads its block list from its own RAM copy and pushes the blocks back one per
cycle. Each read thus frees its space on its own, and a lost completion keeps only its own blocks
until ``READ_TIMEOUT``, where a ring returned in issue order would hold the space of every later
read. With 512-byte blocks a host that answers in about 400 cycles kept writes at an MRRS of 128
bytes to 80% of their rate at 512 bytes, because only 64 such reads fit, so we took 256 bytes.
Reads smaller than a block, and reads that are not line-aligned in the buffer, leave part of a
block unused.

Memories
--------

Large arrays sit behind ``bnv_ram_1r1w`` (one read and one write port) and ``bnv_ram_1p`` (one
port). Both have a registered read and return the old word when an address is read and written
in the same cycle, so every pipeline that reads and later writes its own array forwards its
in-flight writes. ``bnv_ram_1p`` reads only in a cycle with ``en`` set and ``wr_en`` clear, and
``rd_data`` holds its value otherwise. In synthesis, arrays over 4,096 bits map to the ASAP7
register-file and fakeram macros.
