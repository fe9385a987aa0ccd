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
| `make model` | Murphi model checks with rumur (outside CI) |
| `make synth` | OpenROAD flow synthesis of the full-size design (outside CI) |
| `make synth-unit UNIT=<module>` | The same flow on one module at its default parameters, timed at the slow corner (outside CI) |
| `make pnr` | OpenROAD flow layout of the reduced-size configuration (outside CI) |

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

A failing test, a missed coverage figure or a missed cover point does not fail the run when
`doc/known_issues.rst` lists it (``mode:bench:test`` for a test, ``coverage:lines``,
``coverage:branches`` or ``coverage:cover_points`` for coverage). The runners then print it as a
known failure or known miss.

### Formal tasks

A task passes only as PROVED or as a bounded PASS at the depth below. A time-out, an undecided
proof or a tool error fails `make formal`. A task that fails and is listed in the known issues
(``formal:harness/file:task``) is reported as a known failure.

| Harness and task | Property | Size | Result |
| --- | --- | --- | --- |
| `formal/arb_ring` `bmc` | Arbiter ring and CQ slot rules | One SQ on one CQ, 2 to 5 and 2 to 4 entries | Depth 20 |
| `formal/arb_share` `prove_two_1_3` | Share bound of the function scheduler (interface specification, Arbitration) | Two functions, weights 1 and 3 | Proved by induction |
| `formal/arb_share` `prove_three_1_3_8`, `prove_three_8_8_1` | Same | Three functions | Proved by induction |
| `formal/cpl_ring` `bmc_cq2`, `bmc_cq4` | No CQE in a full CQ, phase flips exactly at wrap | Three I/O CQs of 2 or of 4 entries, host drains in order | Depth 15 |
| `formal/cpl_ring` `bmc_full_cq2` | Same | One I/O CQ of 2 entries, two tags, no translation or interrupts, host drains in order | Depth 28 (the third CQE can leave at step 25) |
| `formal/cpl_ring` `bmc_wrap_cq2` | Tail steps by one and wraps, phase flips exactly at wrap | Three I/O CQs of 2 entries, no host limit | Depth 16, two wraps |
| `formal/regs_db` `bmc_safety`, `bmc_progress` | Doorbell events once and in order, and their progress | Reduced register target | Depth 12 |

Every harness also has a `cover` task that must reach every cover statement, so its bound cannot
pass by over-constraint. The share covers aim at the ends that the scheduler can actually reach,
which lie well inside the proved bound because an express grant is at most one quantum. With weights
1 and 3 the difference peaks at 13 against a bound of 34 (`cover_two_1_3`), and it stays at or above
zero because function 0 is served first in every round. With the weights swapped it reaches -10
against a bound of -32 (`cover_two_3_1`). Both ends follow from the credit ranges (see the comment
in the harness). A simulation of the harness over 20,000 random seeds of 120 cycles each never went
past them, and a cover search for a negative difference with weights 1 and 3 found none up to step
29. The CQ ring covers reach a full 4-entry CQ with the host
draining, two wraps of a 2-entry CQ with the tracker running ahead of the host, and, in the one-CQ
harness, the third CQE landing in slot 0 with phase 0 after the host has drained the first two. Tail
and phase do not depend on the host head, so the wrap task lifts the host limit to reach the second
wrap within its depth, and it takes tags in turn. The one-CQ harness creates its CQ at reset and
leaves out translation, interrupts and deletes, which do not move the slot of a CQE, so that its
depth reaches past the wrap. The share proof holds the lemmas that close the induction (each
function's deficit plus reserved budget stays within -8 and its weight plus 7).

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
| `cpl_ring` | No CQE in a full CQ, the host sees its phase at the head | None. The host model of the testbench checks both. |
| `regs_db` | Events once and in order per queue | `bnv_regs_db_fv_sva`: `a_db_expected` |
| `regs_db` | Progress within 32 cycles | `bnv_regs_db_fv_sva`: `a_db_in_time`, for every event that leaves |

The induction lemmas of the share proof and the harnesses' checks on their own inputs (no bad
doorbell, no fatal error, tags in range) have no twin.

In the clean-clone `.ci/run` of this design all 17 tasks passed, as listed in the table, in 299
seconds of wall clock and 941 CPU-seconds. The longest were `bmc_full_cq2` (256 CPU-seconds) and
the `arb_ring` cover task (225). The runner prints each task's wall and CPU seconds. The one-CQ
harness was also simulated over 20,000 random seeds of 200 cycles, and a copy of the completion
engine that wraps one entry late failed its slot assertion at once.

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

In the clean-clone `.ci/run` of this design `make mutants` took 960 seconds of wall clock and 3,197
CPU-seconds. It killed 26 rows, proved M18 and M27 equivalent and skipped the two waived rows, M25
and M33, whose reasons are in the table and the known issues.

## Measured results

Each figure below was printed by the named test, at full size unless the test is a unit test,
in one run of `.ci/run` on a clean clone of this design. The link-bound fair share comes from a
run of ``fairness_link`` alone, because in `make test` the test ran into its wall-clock limit.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| 4 KiB random reads, 64 functions at queue depth 64, 400-cycle host round trip | 3.0 M/s (133 cycles each) | 3.83 M/s (104.4 cycles each), 99.6% of the link payload rate | `make test` (`throughput_read_4k`) |
| 4 KiB writes under the same load | none | 2.38 M/s (168.1 cycles each) | `make test` (`throughput_write_4k`) |
| 128 KiB random reads under the same load, data rate over 65,536 cycles with all 4,096 commands in the back end | 90% of the link payload rate | 39.38 B/cycle, 100.0% of the link payload rate | `make test` (`throughput_read_128k`) |
| 128 KiB writes, 64 functions at queue depth 4, same window | none | 24.53 B/cycle, 62.3% of the link payload rate | `make test` (`throughput_write_128k`) |
| Doorbell to back-end dispatch, idle, controller cycles | 80 | 32 | `make test` (`latency_idle`) |
| Same, raw, with the host model's SQE read included | none | 435 to 467 | `make test` (`latency_idle`) |
| Doorbell to back-end dispatch at queue depth 1 beside 63 functions running 4 KiB reads, p99 of 1,000 commands, controller cycles | 400 | 39 (p50 37, worst 62) | `make test` (`latency_loaded`) |
| Same, raw | none | p99 441, p50 439 | `make test` (`latency_loaded`) |
| FLR done after ABORT_ACK, 62 other VFs running 4 KiB reads at queue depth 64 | 20,000 cycles | 5,983 cycles | `make test` (`flr_containment_full`) |
| Other functions' completions in a 300,000-cycle FLR window against one without | within 5% | within 4.26% (function 53, 47 and 45 commands) | `make test` (`flr_containment_full`) |
| FLR done after ABORT_ACK, 8 functions running 4 KiB reads | 20,000 cycles | 6,928 cycles | `make test` (`flr_containment`) |
| Other functions' completions in a 100,000-cycle FLR window against one without | within 5% | within 2.54% | `make test` (`flr_containment`) |
| FLR done after ABORT_ACK with read completions still arriving | 20,000 cycles | 6,479 cycles | `make test` (`flr_reads`) |
| FLR done after ABORT_ACK of one of several FLRs, a VF disable and a CC.EN reset at once | 20,000 cycles | 8,646 cycles | `make test` (`flr_crowd`) |
| FLR done after ABORT_ACK with an SQE fetch read timed out and quarantined | 20,000 cycles | 6,816 cycles | `make test` (`flr_fetch_timeout`) |
| Same, with a bad fetch completion | 20,000 cycles | 6,435 cycles | `make test` (`flr_fetch_badcpl`) |
| Delete I/O SQ of a function holding 64 commands in the back end | none | 5,658 cycles | `make test` (`delete_at_cap`) |
| Shares of 64 functions, weights 1 to 8, no data, every 16,384-command window | within 5% | within 2.88% in all 5 windows | `make test` (`fairness`) |
| Shares of 64 functions, weights 1 to 8, 4 KiB reads at the link's payload rate, every 16,384-command window | within 5% | 52.93% off at worst (weight 1 over its share), 38.87% in the second window | `make test` (`fairness_link`) |
| Round robin over 4 backlogged SQs of one function, shares over 2,400 commands | within 5% | within 1.17% | `make test` (`rr_sqs`) |
| Weighted round robin, classes of weight 32, 16 and 8 kept backlogged, shares over 3,000 commands | within 5% | within 0.37% | `make test` (`wrr_classes`) |
| Bandwidth bucket of 16 bytes per cycle | 16 B/cycle | 15.97 B/cycle | `make test` (`rate_limit`) |
| 128 KiB writes, bytes per cycle at MRRS 128 and at MRRS 512 | none | 17.35 and 18.57 | `make test` (`write_128k_mrrs128`) |
| Arbiter shares, weights 1 to 8, every 16,384-command window | within 5% | within 5% in all 4 windows | `make test` (`arb:share`) |
| Arbiter grant rate under full load | 1 every 2 cycles | 0.50 per cycle | `make test` (`arb:grant_rate`) |
| Queue-depth-1 doorbell to grant beside 7 saturated functions | none | 19 cycles | `make test` (`arb:qd1_load`) |
| DMA controller-to-host, beats per cycle at the TX port | none | 0.992, 0.985 with a PRP1 offset | `make test` (`dma:dma_rate_c2h`) |
| DMA host-to-controller, beats per cycle at the AXI port | none | 0.963 | `make test` (`dma:dma_rate_h2c`) |
| RTL lines and branches covered by the top-level list | 90% each | 98.2% and 96.6% | `make coverage` |
| Test plan cover points hit | all | 100 of 100 | `make coverage` |

### Timing

The full-size `make synth` has not finished on the shared development machine, so the design has
no whole-chip cell count, area or timing yet (see the known issues). The slacks below come from
`make synth-unit`, which runs the same flow configuration on one module at its default
parameters and times it at the slow corner with the top-level constraints on the module's own
ports (30% of the period for each input and output). Large fanouts are buffered before
placement, and there are no wire parasitics yet, so these are early figures. A module not listed
has not been timed at its current RTL.

| Unit | Worst slack | Worst path | Make target |
| --- | --- | --- | --- |
| `bnv_dma_h2c` | -199 ps (TNS -7.3 ns) | `p1_addr_q` through the MRRS length and line check to `take_valid` | `make synth-unit UNIT=bnv_dma_h2c` |
| `bnv_dma_c2h` | -147 ps (TNS -0.1 ns) | Input `dma_tx_wr_ready` straight through to the output `take_valid`; register paths +224 ps | `make synth-unit UNIT=bnv_dma_c2h` |
| `bnv_track` | +294 ps, before the express lane and the masked and lane RAMs (not timed since) | Input `cpl_track_room` to the link RAM read address | `make synth-unit UNIT=bnv_track` |
| `bnv_prp` | +170 ps (-609 ps before the registered list-read header) | Input `fn_bme` to the registered list-read header | `make synth-unit UNIT=bnv_prp` |
| `bnv_dma_queue` | +622 ps | Input `track_dma_abort_tag` to the output `pop_aborted` | `make synth-unit UNIT=bnv_dma_queue` |
| `bnv_regs` | +691 ps | Pool range input through the doorbell's pool index to the size RAM read enable | `make synth-unit UNIT=bnv_regs` |
| `bnv_fetch` | +612 ps, before the express flag per slot (not timed since) | Read timeout input through the sweep's timeout compare to the slot time stamps | `make synth-unit UNIT=bnv_fetch` |
| `bnv_qctx` | +727 ps | `life_qctx_req_valid` through to the output `track_qctx_cmd_ready` | `make synth-unit UNIT=bnv_qctx` |
| `bnv_cpl_msix` | +330 ps | `fn_msix_mask` through the pending-bit service's vector pick and the table read address to the entry valid flop | `make synth-unit UNIT=bnv_cpl_msix` |
| `bnv_life` | +792 ps | A function's reset step through the reset finish pick to the function state | `make synth-unit UNIT=bnv_life`, before the bus master check during an enable |
| `bnv_pcie_rx` | +1,439 ps | Ready flop to `pcie_rx_ready` | Netlist of `make synth-unit UNIT=bnv_pcie_rx`, timed before the buffering step was added |

A path from an input straight to an output gets only 40% of the period in a unit run, because
both ends carry the 30% budget, so the `bnv_dma_c2h` figure is pessimistic for that path. The
known issues give the older figure of `bnv_arb_fn` (-942 ps at 16 functions), whose current RTL
has not been timed, and list the units not timed at all.

## Known issues

`doc/known_issues.rst` lists every failing test, missed or unmeasured target, check not yet in
CI and open weakness, each with its reason.
