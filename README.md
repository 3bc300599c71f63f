# Horntail-DCOH

Horntail-DCOH is a coherent device cache for accelerator-attached memory,
written in SystemVerilog. Accelerator clusters reach host memory and the
device's HBM through it over AXI4, and the host sees it as a caching agent on
a credit-based coherence port. Every tag and data word carries Hsiao SECDED,
and every line carries a poison bit on every data path.

```
      AXI4 accelerator ports (4 x 512 bits large, 2 x 256 small)
         |        |        |        |
     +---v--+ +---v--+ +---v--+ +---v--+
     |ingress| |ingress| |ingress| |ingress|   split, reorder buffer, write line buffer
     +---+--+ +---+--+ +---+--+ +---+--+
         +--------+---+----+--------+
                      | port crossbar
     +------+------+--+---+------+------+
     | bank | bank | ...  | bank | bank |      tag pipeline, wait buffer, trackers,
     +--+---+--+---+------+--+---+--+---+      line buffers, data array
        |      |             |      |
  +-----v------v-------------v------v-----+    +-------------+
  | host link | victim buffer | bias lookup|--->| registers   |<-- APB4
  +-----+-----+-------+-------+-----+------+    +-------------+
        |             |             |
  host coherence   device memory interface (AXI4 master)
  port (6 channels)        |
                          HBM
```

## Builds

| parameter | large | small |
|---|---|---|
| capacity, sets, ways, banks | 1 MiB, 1024, 16, 8 | 128 KiB, 256, 8, 2 |
| host trackers | 256 | 64 |
| accelerator ports, data width | 4, 512 bits | 2, 256 bits |
| dirty victims, clean-evict notices | 16, 16 | 4, 4 |
| receive pool (H2D data credits) | 32 | 16 |
| bias cache entries | 1024 | 256 |

The build is chosen by the top-level parameter `BUILD` (0 large, 1 small).
`rtl/hdc_large.f` and `rtl/hdc_small.f` are the file lists of the two builds.

## What works

- AXI4 slave ports with INCR, WRAP and FIXED bursts, narrow and unaligned
  transfers, same-ID order, read-after-write, allocate hints, per-granule
  poison in and SLVERR with RUSER out.
- Banks with the five-stage tag pipeline, tag SECDED with in-line correction
  and fatal containment, wait buffer with reservations, 32 trackers per bank,
  eight line buffers and the data array with (72,64) Hsiao per granule.
- Read and write misses to host memory (RdShared, RdOwn, RdCurr) and to
  device memory in either bias (HBM fill, RdOwnNoData), GO and data in either
  order, merged reads, dirty and clean evictions through the victim buffer.
- Host link interface with per-channel credits and the receive pool, device
  memory interface with poison mapping, and the bias cache.
- APB4 registers (`sw/hdc_regs.h`), the fatal interrupt and the containment
  output.

## Measured results

| figure | target | measured | make target (test) |
|---|---|---|---|
| idle read hit, AR handshake to first R beat | 12 cycles | 11 cycles, both builds | make test (top_idle_read_hit_latency_large, _small) |
| host data channel share, large build, four ports streaming missing reads, host latency 400 ns | at least 85% | 100% | make test (top_host_bandwidth_large) |
| the same with data sent before GO | reported | 94.9% | make test (top_host_bandwidth_data_first_large) |
| the same with two ports reading the same lines | reported | 53.3% | make test (top_host_bandwidth_two_share_large) |
| the same with four ports reading the same lines | reported | 26.8% | make test (top_host_bandwidth_four_share_large) |

The shared-line figures count messages on the host data channel, which the
merged reads need less of. The snoop response targets are not measured, since
the snoop engine is not built. No synthesis or timing run has been made yet.

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint/waivers.vlt` |
| `make test` | every unit and top-level test (`dv/*/rules.mk`), summary line at the end |
| `make elab` | the synthesis tool reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `make model` | the Murphi protocol models (outside CI) |
| `make test-NAME` | one test |

CI runs `.ci/run`, which calls `make lint test elab mutants`. The tools and
their versions are listed in `tools/README.rst`.

## Documents

- `doc/interface.rst`: the specification of the ports, registers and protocol
  rules.
- `doc/microarchitecture.rst`: design notes.
- `doc/design_review.rst`: the reviews of the plan and their fixes.
- `doc/verification.rst`: the test plan.
- `doc/protocol_models.rst`: the protocol models and what they found.

## Known issues

Units not built yet, with what that leaves at the ports:

- Snoop engine: no snoop credits are given, so the host must not snoop. The
  snoop response targets are not measured.
- Host memory engine: the host memory port gives no ready.
- Bias flip sequencer and flip command queue: bias flips cannot be requested.
- Error log: `irq_correctable_o` and `irq_uncorrectable_o` stay low, and the
  error events of the units are not recorded.
- Maintenance (flush and invalidate) and the patrol scrubber.

Every test of `make test` passes. A test that fails is listed with its reason
in `dv/known_failures.txt`, runs in `make test` and does not fail it; the list
is empty.

Weaknesses found and not yet mended:

- No synthesis or timing target yet. An exploratory synthesis run by hand,
  with no make target and nothing committed, showed the bank's tag pipeline
  stage 1 (arbitrate to tag RAM address) and stage 5 (tag row write data) at
  the clock period with no margin for layout, so the stage budgets are not
  yet shown to hold.
- The containment check of `top_tag_uncorrectable` allows 40 cycles from the
  read's issue, looser than the specification's 4 cycles from the access that
  found the error, because that access is not visible at the ports.
- Device-memory fills take a line buffer when the HBM read is issued, which
  caps them at eight in flight per bank.
- The device memory interface returns read data from one queue, so a bank that
  is not ready delays responses to the other clients.
- An error event can be lost when two sources of one unit report in the same
  cycle.
- One mutant of the bank (row 16 of `dv/mutants/mutants.tsv`) survives and is
  waived with its reason, and three of the ingress are proved equivalent
  (`dv/ingress/mutants_equiv.sh`).
- The host write-back of a dirty host-bias line is written into the HBM image
  directly by the testbench's host model, standing in for the host memory
  port until its engine is built.
- Line and branch coverage and formal proofs are not yet run.
