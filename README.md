# Barbet-NVMe

Barbet-NVMe is an NVMe host-interface controller for a PCIe Gen5 x4 data-center SSD, written in
SystemVerilog. It presents one physical and 63 virtual functions to the host, serves them from
1,024 pooled I/O queue pairs and 4,096 command slots, translates DMA addresses through a
per-function ATS cache, and arbitrates between functions by weight, so that a guest that floods,
misprograms or resets its function cannot move another guest's latency or touch its data. It
covers everything between the hard PCIe core and the firmware-owned back end, on one clock with
a target of 400 MHz on ASAP7.

```
            RX TLPs (512 b)                                         TX TLPs (512 b)
 PCIe core ────────► pcie_rx ──► regs ──► arb ──► fetch ──► track ◄──► back end (cmd / rsp)
 sideband ─────────► life ◄──► qctx        ▲        │         │
                                            │        ▼         ▼
 ATS agent ◄───────► atc ◄─────────────── fetch, prp, dma, cpl ──► pcie_tx ──► PCIe core
 APB firmware ─────► fw_regs                        dma ◄──► AXI4 data buffer (512 b)
```

## Features

- 64 NVMe controllers (1 PF, 63 VFs), each with its own BAR0 registers, admin queue pair,
  doorbells, MSI-X table of 32 vectors and PBA.
- 1,024 I/O queue pairs assigned to functions by firmware, queues of 2 to 65,536 entries, n:1
  SQ-to-CQ binding, Create and Delete I/O SQ and CQ executed in hardware.
- Doorbells for all 2,176 queues at one write per cycle, checked and reported to firmware.
- Two-level arbitration: deficit round robin across functions with IOPS and bandwidth buckets,
  and round robin or weighted round robin with urgent class inside a function.
- SQ fetch in batches of up to eight SQEs, command tracker with 4,096 entries, PRP lists with
  prefetch, DMA split at MPS and MRRS, translation cache of 1,024 entries with invalidation.
- Per-function reset (FLR, VF disable, CC.EN cleared, shutdown) confined to its function.

## Layout of the repository

| Path | Content |
| --- | --- |
| `rtl/` | RTL, file list `rtl/bnv.f`, bound assertion checkers in `rtl/sva/` |
| `dv/` | Unit testbenches (`dv/unit/`), top-level testbench (`dv/tb/`), reference model (`dv/model/`), test lists and mutation tables |
| `doc/` | Interface specification, architecture, design review, known issues |
| `model/` | Murphi models of the translation protocol |
| `syn/` | Elaboration check, OpenROAD flow configuration, macro simulation models |
| `sw/` | C register header for host drivers and firmware |

## Running

The test command is `make lint elab test coverage formal mutants`, which `.ci/run` calls once it
has installed what is missing. Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy
and bitwuzla must be on the path. Debian packages none of the last four, so `.ci/run` stops with
a message on a machine without them. `JOBS` sets the parallel jobs (all cores by default), and
every Verilator build compiles with two.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | Reference model self-test, then the unit and top-level test lists side by side |
| `make coverage` | Line, branch and cover-point report of the top-level list, judged against 90% |
| `make formal` | Every SymbiYosys task under `formal/`, each within its own time limit |
| `make mutants` | Each row of `dv/mutants/mutants.tsv` on a copy of the tree, run by the test runner or by its equivalence proof |
| `make test-long` | The full-length target tests and extra `random_err` seeds of `dv/tests/list_long.txt` on the top-level build (outside CI) |
| `make model` | Murphi model checks with rumur (outside CI) |
| `make synth` | OpenROAD flow synthesis of the full-size design (outside CI) |
| `make synth-unit UNIT=<module>` | The same flow on one module at its default parameters, timed at the slow corner (outside CI) |
| `make pnr` | OpenROAD flow layout of the reduced-size configuration (outside CI) |
| `make pnr-unit UNIT=<module>` | OpenROAD flow layout of one module at its default parameters, on a die sized by `UNIT_UTIL` (percent, 8 by default) so that its perimeter holds every pin (outside CI) |

The top-level testbench is built once, with line and cover-point instrumentation, and every
passing top-level test leaves its coverage data in `build/top/cov`. Line and branch counters are
placed in the RTL only (`dv/tb/coverage.vlt`), because the testbench, the reference model and the
bound checkers are not part of the coverage figures. `make coverage` merges that data when
nothing it depends on has changed since the last full `make test-top`, and otherwise runs the
top-level list first, so either target also runs alone. A test that fails leaves no data. The
top-level build compiles its per-cycle code at `-O2` and its one-time setup code, which holds the
coverage tables, at `-O0`. A unit bench compiles its model as a single file, and every unit bench
and mutant copies one build of Verilator's runtime library, made once per set of compile flags
in `build/unit/runtime`.

The runner starts the tests with the longest limits first and prints each test's wall and CPU
time, the CPU time of the build and the tests, and an estimate for a two-core machine (half the
CPU sum, but never less than the build followed by the longest test). `.ci/run` prints the wall
and CPU time of each make target with the same kind of estimate, and at the end the estimate of
the whole run on two cores. There a target counts as half its CPU time, but never less than its
longest chain that cannot be split: all of `lint`, `elab` and `coverage`, the top-level build
followed by the longest top-level test, and the longest formal task.

`fairness_link`, `flr_containment_full`, `latency_loaded` and `latency_loaded_backend` run at
full length in `make test-long`. Each has a twin of the same name in the top-level list of CI that
runs the same mechanism at full size over a shorter run (`+measure_cycles` or `+flr_window` on its
line) and checks a rule that still fails if the mechanism breaks: the pairwise share bound of the
interface specification, the 20,000-cycle FLR bound with the loaded functions' summed throughput
within 5%, and the 400-cycle p99. `make test-long` reuses the top-level binary when it is newer
than every source, keeps its logs and results in `build/top/long`, and leaves the coverage data of
the CI list alone. It also runs 24 more seeds of `random_err`.

A failing test, a missed coverage figure, a missed cover point or a formal task that fails, times
out or stays undecided does not fail the run when `doc/known_issues.rst` has a bullet that begins
with its name in double backquotes (``mode:bench:test`` for a test, with ``long:top`` for the long
list, ``coverage:lines``, ``coverage:branches`` or ``coverage:cover_points`` for coverage, and
``formal:harness/file:task`` for a formal task). The runners then print it as a known failure or
known miss. A tool error, a missing status or missing coverage data fails the run whether it is
listed or not.

### Formal tasks

A task passes only as PROVED or as a bounded PASS at the depth below. A time-out, an undecided
proof or a tool error fails `make formal`, unless the task is listed in the known issues as above.

| Harness and task | Property | Size | Result |
| --- | --- | --- | --- |
| `formal/arb_ring/arb_sq_ring.sby` `prove_sq2`, `prove_sq4` | A tail past the ring or the fetch head is rejected and any other tail is taken, a grant never passes the tail or the wrap, full and empty are different states | `bnv_arb_sq` alone, one SQ of 2 or 4 entries | Proved by induction |
| `formal/cpl_ring/cpl_slot.sby` `prove_cq2`, `prove_cq4` | The tail steps by one per live CQE and wraps after the last slot, the phase flips exactly there, a stale CQE moves nothing, and against a host ring no CQE lands in an occupied slot | `bnv_cpl`, one I/O CQ of 2 or 4 entries | Proved by induction |
| `formal/arb_ring/arb_ring.sby` `bmc` | Arbiter ring and CQ slot rules in the whole arbiter | One SQ on one CQ, 2 to 5 and 2 to 4 entries | Depth 20 |
| `formal/arb_share` `prove_two_1_3` | Share bound of the function scheduler with the admission window, express grants and the cap (interface specification, Arbitration) | Two functions, weights 1 and 3, window of 10 | Proved by induction |
| `formal/arb_share` `prove_three_1_3_8`, `prove_three_8_8_1` | Same, with a third function whose entries come and go so that it takes express grants | Three functions | Proved by induction |
| `formal/cpl_ring/cpl_ring.sby` `bmc_cq2`, `bmc_cq4` | No CQE in a full CQ, phase flips exactly at wrap, with translation and deletes | Three I/O CQs of 2 or of 4 entries, host drains in order | Depth 15 |
| `formal/cpl_ring/cpl_ring.sby` `bmc_full_cq2` | Same | One I/O CQ of 2 entries, two tags, no translation or interrupts, host drains in order | Depth 28 (the third CQE can leave at step 25) |
| `formal/cpl_ring/cpl_ring.sby` `bmc_wrap_cq2` | Tail steps by one and wraps, phase flips exactly at wrap | Three I/O CQs of 2 entries, no host limit | Depth 16, two wraps |
| `formal/regs_db` `bmc_safety` | Doorbell events once and in order | Reduced register target | Depth 12 |
| `formal/regs_db` `bmc_progress` | While a watched event waits, every cycle past a latency of 2 (a harness parameter) is an arbiter stall or another event leaving ahead of it | Reduced register target | Depth 12 |

The ring proofs cut around the logic that holds the ring state and close the induction with
lemmas that tie the RAM pointers to a reference that keeps the entry count apart from the
pointers. Copies of the RTL with a `<=` for a `<` in the passes-head test, no entry limit on the
grant, an off-by-one wrap, no phase flip, a stale CQE that moves the tail, or the forwarding
removed each fail the induction step. The progress rule does not loosen as the depth grows, so
it can fail at the proved depth. A copy of the doorbell target with one extra flop before its
FIFO fails `bmc_progress` at step 11.

Every harness also has a `cover` task that must reach every cover statement, so its bound cannot
pass by over-constraint. Two share cover tasks that no longer do are listed in the known issues. The
share harness has a window of 10, frees commands in any order and has a third function
whose entries come and go, so that it takes express grants. Its served, window-full and express
covers are reached, and its reach covers are not (see the known issues). The CQ ring covers reach a full 4-entry CQ with the host
draining, two wraps of a 2-entry CQ with the tracker running ahead of the host, and, in the one-CQ
harness, the third CQE landing in slot 0 with phase 0 after the host has drained the first two. Tail
and phase do not depend on the host head, so the wrap task lifts the host limit to reach the second
wrap within its depth, and it takes tags in turn. The one-CQ harness creates its CQ at reset and
leaves out translation, interrupts and deletes, which do not move the slot of a CQE, so that its
depth reaches past the wrap. The share proof holds the lemmas that close the induction.

Each formal property also runs as a concurrent assertion in a bound checker that the top-level
testbench compiles (`rtl/sva/*_fv_sva.sv` and the unit checkers), as below. Simulation checks a
window form of the share bound, 2 x (w_i x w_j + 8 x (w_i + w_j)) over any window with a fixed
backlogged set.

| Harness | Formal property | Concurrent assertion |
| --- | --- | --- |
| `arb_ring` | Grant count, ring limit and posted entries | `bnv_arb_sva`: `a_grant_count`, `a_grant_ring`, `a_grant_posted` |
| `arb_ring` | CQ slots never over-reserved, SQEs in fetch within the limit | `bnv_arb_sva`: `a_cq_slots`, `a_fetch_limit` |
| `arb_share` | Share bound | `bnv_arb_fn_fv_sva`: `a_share_bound` |
| `arb_share` | Pop budget and function in range | `bnv_arb_sva`: `a_pop_budget`, `bnv_arb_fn_fv_sva`: `a_pop_func` |
| `cpl_ring` | Only a live CQE is written, once, at its slot with its phase | `bnv_cpl_fv_sva`: `a_cqe_live_once`, `a_cqe_slot`, `a_cqe_phase` |
| `cpl_ring` | A tag returns once, after its CQE or as stale | `bnv_cpl_fv_sva`: `a_free_once`, `a_free_after_cqe` |
| `cpl_ring` | One CQ page translation in flight per function | `bnv_cpl_fv_sva`: `a_page_request_once` |
| `regs_db` | Events once and in order per queue | `bnv_regs_db_fv_sva`: `a_db_expected` |
| `regs_db` | Progress within 32 cycles (the simulation form of the progress rule) | `bnv_regs_db_fv_sva`: `a_db_in_time`, for every event that leaves |
| `arb_sq_ring` | Its assumptions: operations name an existing SQ, a grant budget is 1 to 8 | `bnv_arb_sq_fv_sva`: `a_op_sqid`, `a_grant_budget` |
| `cpl_slot` | Its assumptions: completions and CQ init events name an existing CQ and function | `bnv_cpl_fv_sva`: `a_cqe_ids`, `a_init_cq_id` |
| `cpl_slot` | A live completion has a free slot in its CQ, counted from the host head doorbells the arbiter accepts | `bnv_top_ring_fv_sva`: `a_cqe_room` |

The induction lemmas of the share proof and the harnesses' checks on their own inputs (no bad
doorbell, no fatal error, tags in range) have no twin.

In the clean-clone `.ci/run` of this design every proof and bounded task passed, and so did
every cover task except the two share covers listed in the known issues (1,637 CPU-seconds in
all, the longest `arb_ring` cover at 397 and `bmc_full_cq2` at 307). The runner prints each task's wall and CPU seconds. The one-CQ harness was also
simulated over 20,000 random seeds of 200 cycles, and a copy of the completion engine that wraps
one entry late failed its slot assertion at once.

### Mutants

A row of the mutation table is killed when `dv/run_tests.sh` fails on the mutated copy for the
row's bench, so the mutant builds with the test runner's own Verilator flags. A row whose note
says it is equivalent runs the named proof under `dv/mutants/eqy` instead, with the design as gold
and the mutated copy as gate, and fails if the proof does not pass. An `.eqy` proof is a
combinational check. An `.sby` proof is a miter of the unit and its mutated copy (whose modules
take a `_gate` suffix), both started from one state with reset asserted, with the same inputs
afterwards, resets included. It asserts equal outputs in every cycle and a relation between the
two copies' state that closes the induction, so the changed flop is never cut. At most two rows
may be waived, and a third waiver fails `make mutants`.

The table holds 30 rows and one is waived (M20, see the known issues). M18 is proved equivalent by a combinational check,
and M25 and M27 by miters. M25's miter cuts out the data movers and the XFER queue, with stub flops that give both copies
the same outputs and assertions that the inputs each copy feeds them are equal. M33 changes only
the order in which DMA contexts get their PRP chunks, which the specification leaves free, so it
is killed by the round-robin checker of the DMA bench (`bnv_dma_fv_sva`), not by a rule of the
specification.

## Measured results

Each figure below was printed by the named test, at full size unless the test is a unit test,
in one `make test` of this design before its last arbiter and tracker changes, unless the row
says otherwise. Every test that fails is in the known issues.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| 4 KiB random reads, 64 functions at queue depth 64, 400-cycle host round trip | 3.0 M/s (133 cycles each) | 3.83 M/s (104.4 cycles each), 99.6% of the link payload rate | `make test` (`throughput_read_4k`) |
| 4 KiB writes under the same load | none | 2.44 M/s (163.9 cycles each) | `make test` (`throughput_write_4k`) |
| 128 KiB random reads under the same load, data rate over 65,536 cycles with the window of 512 commands in the back end | 90% of the link payload rate | 39.38 B/cycle, 100.0% of the link payload rate | `make test` (`throughput_read_128k`) |
| 128 KiB writes, 64 functions at queue depth 4, same window | none | 24.41 B/cycle, 62.0% of the link payload rate | `make test` (`throughput_write_128k`) |
| Doorbell to back-end dispatch, idle, controller cycles | 80 | 34 | `make test` (`latency_idle`) |
| Same, raw, with the host model's SQE read included | none | 435 to 467 | `make test` (`latency_idle`) |
| Doorbell to back-end dispatch at queue depth 1 beside 63 functions running 4 KiB reads, link-bound with the window full (511.0 of 512 in flight), p99 of 438 commands, controller cycles | 400 | 39 (p50 37, worst 44) | `make test` (`latency_loaded`, twin) |
| Same, raw | none | p99 441, p50 439 | `make test` (`latency_loaded`, twin) |
| Same at queue depth 1 with the back end taking one COMMAND every 160 cycles | 400 | missed, thousands of cycles (see the known issues) | `make test` (`latency_loaded_backend`) |
| FLR done after ABORT_ACK, 62 other VFs running 4 KiB reads at queue depth 64 | 20,000 cycles | 7,428 cycles | `make test` (`flr_containment_full`, twin) |
| Other functions' completions together in a 60,000-cycle FLR window against one without | within 5% | within 0.17% | `make test` (`flr_containment_full`, twin) |
| Each other function's completions in a 300,000-cycle FLR window against one without | within 5% | passed | `make test-long` (`flr_containment_full`) |
| FLR done after ABORT_ACK, 8 functions running 4 KiB reads | 20,000 cycles | 5,910 cycles | `make test` (`flr_containment`) |
| Other functions' completions in a 100,000-cycle FLR window against one without | within 5% | within 1.68% | `make test` (`flr_containment`) |
| FLR done after ABORT_ACK with read completions still arriving | 20,000 cycles | 6,665 cycles | `make test` (`flr_reads`) |
| FLR done after ABORT_ACK of one of several FLRs, a VF disable and a CC.EN reset at once | 20,000 cycles | 8,611 cycles | `make test` (`flr_crowd`) |
| FLR done after ABORT_ACK with an SQE fetch read timed out and quarantined | 20,000 cycles | 6,888 cycles | `make test` (`flr_fetch_timeout`) |
| Same, with a bad fetch completion | 20,000 cycles | 6,266 cycles | `make test` (`flr_fetch_badcpl`) |
| Delete I/O SQ of a function holding 64 commands in the back end | none | 5,558 cycles | `make test` (`delete_at_cap`) |
| Shares of 64 functions, weights 1 to 8, no data, every 16,384-command window sliding by 1,024, at reset settings | within 5% | within 3.71%, on the current design | `make test` (`fairness`) |
| Same, with the back end taking one COMMAND every 8 cycles | within 5% | within 1.95%, on the current design | `make test` (`fairness_backend`) |
| Same, 4 KiB reads at the link's payload rate, one SQ per function, pairwise share bound of the specification over 800,000 cycles | the bound | worst pair at 92% of the bound | `make test` (`fairness_link`, twin) |
| Same, every 16,384-command window | within 5% | 61.72% off at worst before the last arbiter change, not run since | `make test-long` (`fairness_link`) |
| Throughput of 59 functions beside five guests whose commands the back end holds | within 5% of a run without them | 0.10% | `make test` (`share_slow_guests`) |
| Delete I/O SQ of every function with admin commands and all Asynchronous Event Requests held and the pool and window full | completes | all 64 in 264,208 cycles per phase, on the current design | `make test` (`admin_lane_full`) |
| Round robin over 4 backlogged SQs of one function, shares over 2,400 commands | within 5% | within 1.33% | `make test` (`rr_sqs`) |
| Weighted round robin, classes of weight 32, 16 and 8 kept backlogged, shares over 3,000 commands | within 5% | within 1.09% | `make test` (`wrr_classes`) |
| Bandwidth bucket of 16 bytes per cycle | 16 B/cycle | 15.67 B/cycle | `make test` (`rate_limit`) |
| Arbiter shares, weights 1 to 8, every 16,384-command window | within 5% | within 5% in all 4 windows | `make test` (`arb:share`) |
| Arbiter grant rate under full load | 1 every 2 cycles | 0.50 per cycle | `make test` (`arb:grant_rate`) |
| Queue-depth-1 doorbell to grant beside 7 saturated functions | none | 28 cycles (above the bench's own limit of 24, see the known issues) | `make test` (`arb:qd1_load`) |
| DMA controller-to-host, beats per cycle at the TX port | none | 0.992, 0.985 with a PRP1 offset | `make test` (`dma:dma_rate_c2h`) |
| DMA host-to-controller, beats per cycle at the AXI port | none | 0.956 | `make test` (`dma:dma_rate_h2c`) |
| RTL lines and branches covered by the top-level list | 90% each | 97.3% and 96.2%, in the clean-clone `.ci/run` | `make coverage` |
| Test plan cover points hit | all | 100 of 100, in the clean-clone `.ci/run` | `make coverage` |

### Timing

The full-size `make synth` has not finished on the shared development machine, so the design has
no whole-chip cell count, area or timing yet (see the known issues). The slacks below come from
`make synth-unit`, which runs the same flow configuration on one module at its default
parameters and times it at the slow corner with the top-level constraints on the module's own
ports (30% of the period for each input and output). Large fanouts are buffered before
placement, and there are no wire parasitics yet, so these are early figures. A module not listed
has not been timed at its current RTL.

| Unit | Worst slack | Cells | Area (square microns) | Flop bits | Macros | Largest part | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `bnv_track` | +229 ps, before the sweep's priority change (not timed at its current RTL) | 125,547 | 68,405 | about 15,700 | 190 register files | Entry RAM, 45,500 square microns of macros | `make synth-unit UNIT=bnv_track` |
| `bnv_dma_h2c` | +243 ps (-199 ps before its read tag table moved into RAM) | 71,707 | 28,081 | 8,407 | 70 register files | Completion buffer and read tag copies in macros | `make synth-unit UNIT=bnv_dma_h2c` |
| `bnv_regs` (with `bnv_regs_db`) | +751 ps | 91,627 | 17,081 | 15,130 | 18 | Register arrays and the per-function select, 68,181 cells | `make synth-unit UNIT=bnv_regs` |
| `bnv_regs_db` | +567 ps | 8,140 | 5,905 | 843 | 18 | Two size-and-valid RAMs | `make synth-unit UNIT=bnv_regs_db` |
| `bnv_qctx` | +727 ps | 29,896 | 13,349 | 2,757 | 36 | SQ and CQ RAMs | `make synth-unit UNIT=bnv_qctx` |
| `bnv_pcie_rx` | +1,352 ps | 4,770 | 793 | 1,351 | 0 | Beat registers | `make synth-unit UNIT=bnv_pcie_rx` |
| `bnv_prp` | +170 ps, before this release's last changes elsewhere (its RTL is unchanged) | | | | | | `make synth-unit UNIT=bnv_prp` |
| `bnv_dma_queue` | +622 ps, before the flush of a function in reset (not timed at its current RTL) | | | | | | `make synth-unit UNIT=bnv_dma_queue` |

The units not in the table have not been timed at their current RTL, and are listed in the known
issues. A word-level count (Yosys `read_slang`, `proc`, `memory -nomap`, `stat`, not a make
target) gives `bnv_fetch` 7,141 flop bits and 59 macros, and the translation cache 18
macros.

Only the combinational crossings of the register target, queue context store, lifecycle, TLP
transmit and completion engine have been traced (with a Yosys cone check per unit). Each unit's
budget assumes that its inputs arrive at 750 ps.

| Crossing | Arrival or size |
| --- | --- |
| `regs_tx_data` after its flop | 808 ps, 58 ps past the 750 ps that the TLP transmit unit assumes |
| `track_qctx_cmd_ready` from `track_qctx_cmd_valid`, `life_qctx_req_valid` and `life_qctx_req_pend` | 973 ps, the 750 ps input included |
| `life_qctx_req_ready` from `life_qctx_req_valid` | 854 ps |
| `life_qctx_req_pend` | a 64-input OR of 195 cells, into the queue context ready above |
| Every client ready of the TLP transmit unit | from `pcie_tx_ready` and every client valid |
| `cpl_fetch_sqhd_valid` and `cpl_fetch_sqhd_qid` | from `track_cpl_cqe`, into a RAM read address of the fetch engine |
| `cpl_track_free_valid` and `cpl_track_free_tag` | from `cpl_tx_ready`, `cpl_atc_req_ready`, `life_fn_state` and `life_fn_gen` |

The longest chain runs from the top-level `pcie_tx_ready` port through the TX arbiter, then
`cpl_tx_ready`, the CQE tag free in the completion engine and the tracker's source pick. The
arbiter, fetch engine, tracker, DMA engine, translation cache and firmware registers have not been
traced.

A path from an input straight to an output gets only 40% of the period in a unit run, because
both ends carry the 30% budget.

## Known issues

`doc/known_issues.rst` lists every failing test, missed or unmeasured target, check not yet in
CI and open weakness, each with its reason.
