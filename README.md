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

The test command is `make lint elab test mutants`, which `.ci/run` calls. Verilator 5.052, slang and
Yosys with `read_slang` must be on the path.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | Unit and top-level tests from their lists, in parallel |
| `make model` | Murphi model checks with rumur (outside CI) |
| `make mutants` | Mutation runs from `dv/mutants/mutants.tsv` (deliberate test bugs on copies) |
| `make synth` | OpenROAD flow synthesis of the full-size design (outside CI) |
| `make pnr` | OpenROAD flow layout of the reduced-size configuration (outside CI) |

## Measured results

Each figure below was printed by the named test in one run of the make target, at full size
unless the test is a unit test. The throughput, loaded-latency and full fair-share targets have
not been measured yet (see the known issues).

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Doorbell to back-end dispatch, idle, controller cycles | 80 | 32 | `make test-top` (`latency_idle`) |
| Same, raw, with the host model's SQE read included | none | 435 to 467 | `make test-top` (`latency_idle`) |
| FLR done after ABORT_ACK | 20,000 cycles | 6,982 cycles | `make test-top` (`flr_containment`) |
| Arbiter shares, weights 1 to 8, every 16,384-command window | within 5% | within 5% in all 4 windows | `make test-unit` (`arb:share`) |
| Arbiter grant rate under full load | 1 every 2 cycles | 0.50 per cycle | `make test-unit` (`arb:grant_rate`) |
| Queue-depth-1 doorbell to grant beside 7 saturated functions | none | 19 cycles | `make test-unit` (`arb:qd1_load`) |
| DMA controller-to-host, beats per cycle at the TX port | none | 0.993, 0.988 with a PRP1 offset | `make test-unit` (`dma:dma_rate_c2h`) |
| DMA host-to-controller, beats per cycle at the AXI port | none | 0.975 | `make test-unit` (`dma:dma_rate_h2c`) |

Timing at 400 MHz has been probed unit by unit only, and `make synth` and `make pnr` have not
been run on the whole design.

## Known issues

`doc/known_issues.rst` lists every failing test, missed or unmeasured target, check not yet in
CI and open weakness, each with its reason.
