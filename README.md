# Horntail-DCOH

Horntail-DCOH is a coherent device cache for accelerator-attached memory,
written in SystemVerilog. Accelerator clusters reach host memory and the
device's HBM through it over AXI4, the host sees it as a caching agent on
a credit-based coherence port, and the host reads and writes device memory
through it over the host memory port. Every tag and data word carries Hsiao
SECDED, and every line carries a poison bit on every data path.

```
      AXI4 accelerator ports (4 x 512 bits large, 2 x 256 small)
         |        |        |        |
     +---v---+ +--v----+ +-v-----+ +v------+
     |ingress| |ingress| |ingress| |ingress|  split, reorder buffer, write line
     +---+---+ +---+---+ +---+---+ +---+---+  buffer, hold of a flipping page
         +---------+----+----+---------+
                        | port crossbar
     +------+------+----+-+------+------+
     | bank | bank |  ... | bank | bank |     tag pipeline, wait buffer, trackers,
     +--+---+--+---+------+--+---+--+---+     line buffers, data array
        |      |             |      |
  +-----v------v-------------v------v-------------------+
  | snoop engine | host memory engine | maintenance and |
  |              |  (self-snoops)     | patrol scrubber |
  +--------------+--------------------+-----------------+
  | host link | victim buffer | bias unit with flip     |   +-------------+
  |           |               | queue and sequencer     |-->| registers,  |<-- APB4
  +-----+-----+-------+-------+-----------+-------------+   | error log   |
        |             |                   |                 +-------------+
  host coherence   device memory interface (AXI4 master)    host memory port
  port (6 channels)        |
                          HBM
```

## Builds

| parameter | large | small |
|---|---|---|
| capacity, sets, ways, banks | 1 MiB, 1024, 16, 8 | 128 KiB, 256, 8, 2 |
| host trackers | 256 | 64 |
| host-memory trackers | 64 | 16 |
| accelerator ports, data width | 4, 512 bits | 2, 256 bits |
| dirty victims, clean-evict notices | 16, 16 | 4, 4 |
| snoop credits, receive pool (H2D data credits) | 32, 32 | 16, 16 |
| bias cache entries | 1024 | 256 |

The build is chosen by the top-level parameter `BUILD` (0 large, 1 small).
`rtl/hdc_large.f` and `rtl/hdc_small.f` are the file lists of the two builds.

## Features

- AXI4 slave ports with INCR, WRAP and FIXED bursts, narrow and unaligned
  transfers, same-ID order, read-after-write, allocate hints, per-granule
  poison in and SLVERR with RUSER out. The crossbar keeps one queue per bank
  for each port, so a bank that cannot take a request holds back only that
  port's requests to it.
- Banks with the five-stage tag pipeline, tag SECDED with in-line correction
  and fatal containment, wait buffer with reservations, 32 trackers per bank,
  eight line buffers and the data array with (72,64) Hsiao per granule.
- Read and write misses to host memory (RdShared, RdOwn, RdCurr) and to
  device memory in either bias (HBM fill, RdOwnNoData), GO and data in either
  order, merged reads, dirty and clean evictions through the victim buffer.
  A device-memory read fill takes its line buffer only when its data
  arrives, so a bank can have 30 device-memory reads in flight.
- Host snoops (SnpData, SnpInv, SnpCur) through the snoop engine, with the
  conflict rules of the specification: snoops wait in the engine for an
  install or a write lock, and dirty victims are served from the victim
  buffer. Freed trackers send their release pulses round robin, those of
  trackers that held snoops first, each within twice the tracker count of
  cycles, and a woken snoop goes ahead of new snoops of its bank. A snoop
  that a replay of its set sends back enters its bank again only once its
  set has drained, and new operations of the set wait for it.
- The host memory port: reads and full or byte-masked writes of device
  memory, self-snoops of device-bias lines with a line lock until HBM has
  the write or, for a read of a line that is not M, until the read's HBM
  data has arrived, per-line order, completions with poison, keep and error
  flags.
  A self-snoop never waits for a bank resource that waits for the host: it
  passes the parked device requests of its line once the oldest of them
  waits for a free tracker, a way, a victim entry or a line buffer, and the
  requests it passes see it. A request that waits on a tracker stops
  waiting when that tracker lets its line go, whatever the tracker is
  taken for next.
- Bias flips from an eight-entry command queue, run in the five steps of the
  specification (hold, drain, flush, ownership, switch).
- Maintenance flush and invalidate of a range or the whole cache, and a
  patrol scrubber over tag rows and the data of valid ways.
- An error log with per-class counters, first and last records, and the
  correctable, uncorrectable and completion interrupts.
- APB4 registers, described for software in `sw/hdc_regs.h`.

## Measured results

| figure | target | measured | make target (test) |
|---|---|---|---|
| idle read hit, AR handshake to first R beat | 12 cycles | 12 cycles, both builds | make test (top_idle_read_hit_latency_small), make regress (_large) |
| host data channel share, large build, four ports streaming missing reads, host latency 400 ns | at least 85% | 99.5% | make test (top_host_bandwidth_large) |
| snoop response with no conflicting tracker, idle | 16 cycles | 12 cycles, both builds | make test (top_snoop_latency_idle_small), make regress (_large) |
| snoop response, 99th percentile, all ports saturated, large build | 48 cycles | 20 cycles (median 12, worst 24) | make test (top_snoop_latency_loaded_large) |
| snoop woken by an install, answer after the install, small build | 64 cycles | 44 cycles over 39 woken snoops; 31 over 43 in a set kept busy (76 after the line's data at the ports) | make test (top_snoops_behind_delayed_responses_small, top_snoop_wake_busy_set_small) |
| flip time, large build, idle page, to device and to host bias | reported | 836 and 132 cycles | make test (top_flip_time_large) |
| flip time, large build, page with 64 dirty lines, to device and to host bias | reported | 1,014 and 388 cycles | make test (top_flip_time_large) |
| device-memory read bandwidth, four ports streaming device-bias misses, HBM latency 100 cycles | reported | large 54.6 bytes a cycle (85% of the HBM read channel's 64), 101 reads in flight; small 24.9 bytes a cycle, 60 in flight | make test (top_devmem_read_bandwidth_large, _small) |
| one port piling device-memory misses on one bank, large build: hits of another port to that bank, and reads of the same port to other banks, lines per 1,000 cycles | reported | 42.7 (1,000 without the misses) and 424 (500 without) | make test (top_admission_device_misses_other_port_large, _same_port_large) |
| worst setup slack at 1876 ps, slow corner, tool's estimate before layout, with 10% of the period held back | 0 ps | small -35 ps; large -78 ps (Known issues) | make synth |
| worst setup slack of the netlist, wires by fan-out, before layout | 0 ps | small -116.5 ps (221 failing endpoints); large -192.2 ps (4,477) | make synth |
| cells and area, macros included, before layout | reported | small 679,492 cells, 188,005 um2; large 2,120,922 cells, 779,720 um2 | make synth |
| layouts of the small build, unit by unit: worst setup and hold slack at WC and BC on extracted wires, router DRC violations, unrouted nets | at least 0 ps, 0, 0 | all 15 layouts meet; least setup slack 9.9 ps (WC, `hdc_bank_1`), least hold slack 4.2 ps (BC, `hdc_bank_0`); 0 DRC violations, 0 unrouted nets | make pnr, make pnr-unit |
| routed netlist of each layout proved equal to its RTL | every layout | 15 of 15 | make pnr (make equiv-unit) |
| the small block's netlist: one top-level test against the reference model, and reset from unknown state | pass | both pass (`random_light_mixed` seed 32, 16,881 cycles, the same as the RTL) | make pnr (make gate-level) |
| proofs of stage 5, the trackers, the release pulses and the snoop engine at 4 trackers and 2 sets, of one bank's lock drop and of the wait buffer's replay order, and the bounded replay check of one bank | every run proved | 6 of 6 proofs closed by induction, the replay proof's cover reached; the replay check held to depth 12 | make formal |
| protocol models, states explored | no error, every cover | message model 1,874,713 states (97 s), bank model 1,533,779 states (106 s) | make model |
| line and branch coverage of `rtl/`, and the test plan's cover points | 90%, 90%, every point | lines 98.7%, branches 98.3%, 33 of 34 points (`cp_pull_before_data` not hit; `cp_snoop_dropped_lock` excluded as proved unreachable), over every unit test and every small top-level test of CI's tier | make coverage |
| mutant rows killed or proved equivalent | every row, at most two waived | 84 rows: 76 killed, 7 proved, 1 waived | make mutants |

The synthesis figures are the synthesis tool's estimate before layout, with
10% of the period held back for layout, and the layout, proof and gate-level
figures come from one run of `make synth` and then `make pnr` on a clean
checkout of the final RTL (`syn/README.rst`, Layout). The
latency, bandwidth, proof, coverage and mutant figures are from the
`.ci/run` described under Running, on the final RTL, and the large build's
idle figures from the run of `make regress` on the same RTL (test plan,
What has been run).

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint/waivers.vlt` |
| `make test` | CI's tier (`TESTS_CI`, 409 tests): every unit test in both builds, every directed top-level test in the small build, one seed of each of the six random mixes in each build, and the large-build tests named in `dv/tiers.mk`, each with the reason it needs the large build. The unit tests and the small top-level tests run on the coverage builds, the large top-level tests, the snoop engine's bench and two small random mixes in the simulator. Summary line at the end |
| `make regress` | every unit and top-level test of both builds with every seed (`TESTS`, 568 tests), in the simulator, outside CI |
| `make elab` | the synthesis tool reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make formal` | the proofs of stage 5, the trackers, the release pulses and the snoop engine at 4 trackers and 2 sets, the lock-drop proof of one bank, the bounded replay check of one bank, and the proof of the wait buffer's replay order with its cover (`dv/formal`) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree; a row with an equivalence proof runs its proof first, and its tests only when the proof fails |
| `make coverage` | line, branch and cover-point coverage over the unit tests and the small top-level tests of CI's tier on Verilator builds (their results from `make test` when the sources are unchanged), report in `build/coverage` |
| `make synth` | both builds through synthesis at the slow corner, reports in `build/synth/<build>/report.md` (outside CI) |
| `make synth-unit UNIT=<module> BUILD_NAME=<build>` | one unit of one build through the same synthesis script and constraints (outside CI) |
| `make place-unit UNIT=<module> BUILD_NAME=<build>` | one unit through synthesis and the layout flow up to placement and its timing repair, report in `build/pnr/unit/<build>/<module>/report.md` (outside CI) |
| `make gate-level` | the small block's netlist runs the light mixed random test at seed 32 against the reference model, compared with the same test on the RTL, and a testbench resets it from unknown state and checks every control output (Synthesis constraints, Gate-level checks); `make synth-small` runs first when the netlist is older than the RTL; report in `build/gate/report.md` (outside CI) |
| `make pnr-unit UNIT=<name>` | one layout of the small build (a module, or one bank or ingress port by its index, such as `hdc_bank_1`) through synthesis, the layout flow to its last stage and the check of the finished layout, which fails on any missed target. Report in `build/pnr/small/<name>/report.md` (outside CI) |
| `make pnr` | every layout of the small build, the proof of each routed unit against its RTL and the gate-level checks of the whole block, with a summary in `build/pnr/small/report.md`. It fails on any miss and on any check that did not run. `PNR_JOBS` layouts (3) run at once, on `PNR_THREADS` threads (3) each. The large build goes through `make synth` only (outside CI) |
| `make model` | the Murphi protocol models (outside CI) |
| `make test-NAME` | one test, in the simulator |

CI runs `.ci/run`, which calls `make lint elab formal` in one make, then
`make test`, `make mutants` and `make coverage`, with one job a core, and
prints the wall and CPU time of each target. On a clean clone of the final
tree with an empty HOME on an 8-core machine it passed in 1,712 s with
8,447 s of CPU: lint, elab and formal 156 s, the 409 tests 1,275 s (5,996 s
of CPU), the 84 mutant rows 245 s (76 killed, 7 proved, 1 waived) and
coverage 36 s. A second copy of the run shared the machine for its first
20 minutes, which stretched the test time. That is about 70 minutes of CPU
on two cores; no two-core run was made.
The tools and their versions are listed in `tools/README.rst`.

## Documents

- `doc/interface.rst`: the specification of the ports, registers and protocol
  rules.
- `doc/registers.rst`: the register map.
- `doc/microarchitecture.rst`: design notes.
- `doc/design_review.rst`: the reviews of the plan and their fixes.
- `doc/verification.rst`: the test plan.
- `doc/protocol_models.rst`: the protocol models and what they found.

## Known issues

Every test of `make test` passes except those listed in
`dv/known_failures.txt`, which run, are reported, and do not fail
`make test`. The list is empty, and `make formal` has no known failure.

Targets missed and features not complete:

- Synthesis estimate. Neither build meets 1876 ps at the slow corner in
  synthesis, which holds back 10% of the period for layout. On the final
  RTL `make synth-small` gives a layout estimate of -35 ps and a netlist
  slack of -116.5 ps with 221 failing endpoints. Its worst paths are a
  bank's stage-5 record into its data array's read row (-116.5 ps), the
  wait buffer's tail from the data stages (-88.6 ps), the second ingress
  port's write gather (-68.5 ps) and the tag pipeline's free index into its
  RAM address (-61.0 ps). `make synth-large` gives a layout estimate of
  -78 ps and a netlist slack of -192.2 ps with 4,477 failing endpoints,
  led by the reorder buffer's bypass slot of the fourth port (-192.2 ps),
  the snoop engine's answer register (-180.0 ps) and the urgent release
  pulses (-171.7 ps). The units of the small build, laid out one by one
  with the layout's own margin, meet every target (`make pnr`). The large
  build and the small block as one layout were not laid out.
- Layout margins. The thinnest setup margin is 9.9 ps at the slow corner in
  `hdc_bank_1`, on the path from its snoop input through the arbiter into
  stage 1, and the two banks, alike but for their index, differ by 33 ps of
  setup slack, so a small change to the bank can tip its layout.
- CI time on two cores. The final `.ci/run` took 818 s and 5,756 s of CPU
  on 8 cores, about 48 minutes of CPU on two, but no run on two cores has
  been made.
- Read hits to a bank still wait behind that bank's misses. With one port
  piling device-memory misses on one bank, another port's hits to the same
  bank run at the bank's fill rate (42.7 lines per 1,000 cycles against
  1,000, `top_admission_device_misses_other_port_large`). A bound on parked
  misses with a retry answer to the port was designed and reviewed, and
  left out, because its review found that a retried operation can be
  overtaken by a younger operation of its port to the same line
  (`doc/design_review.rst`, review of the wait-buffer insert and port
  admission, row 1).
- The crossbar's per-bank queues let a port's reads to other banks pass a
  congested bank. A read whose line has an older write still in flight
  still waits at the head of the port's read split, so a write held by a
  congested bank still holds that port's later reads to other banks.
- Coverage. `make coverage` collects over every unit test of both builds
  and every small top-level test of CI's tier, not over the large top level,
  whose tests run in the simulator. `cp_pull_before_data` is not hit (the
  host's WritePull comes the cycle after the DirtyEvict, and three
  stimuli in `top_dirty_evictions_pulled_at_once_small` did not reach it),
  and `cp_snoop_dropped_lock` is excluded as proved unreachable. The line
  and branch goals are met and fail the run if missed. The cover-point goal
  is printed and does not fail it yet.
- Mutants. Row 36 is waived on a written argument, the one waiver in use
  of the two allowed. Rows 103 to 113 were drawn over the order list and
  the reorder buffer, and rows 103, 104 and 108 landed in assertions, so
  their kills say nothing of the tests. No rows have been drawn yet over
  `hdc_tag_order.sv`, `hdc_wait_order.sv`, `hdc_wait_wake.sv`, the tracker
  slice's urgent release pulses, the snoop engine's woken priority or the
  self-snoop read lock.
- The 64-cycle bound of HP-T-08 on a snoop that waits for an install or a
  write is asserted from the install in every top-level test of both
  builds (`hp_t_08_wake_bound_a` with `urgent_lag_a`). A snoop sent back
  by a replay of its set enters its bank's pipeline again only once the
  set has drained, so it is sent back at most once for it. The largest
  count in the final CI run is 44 cycles
  (`top_snoops_behind_delayed_responses_small`, 39 snoops woken), and 31
  over 43 snoops woken in a set kept busy (`top_snoop_wake_busy_set_small`).
  At the ports the install is not seen, so that test checks the bound
  through the assertion and reports 76 cycles from the line's data.
  It is not proved, and many snoops woken on one bank at once could exceed
  it, because a bank has two staging places for snoop data.
  `top_snoop_latency_loaded_large` wakes no snoop.
- A younger entry freeing at stage 5 in the cycle a reader replays is
  proved unreachable by induction over the whole wait buffer under a model
  of the tag, stage-5 and data stages (`replay-wait` in `make formal`,
  whose cover `replay-reach` reaches a replay beside a stage-5 free). The
  proof assumes the tag stages' predecessor rule (a new operation that goes
  on at stage 5 has no live entry of its line), which the check of one
  whole bank holds only to depth 12 (`replay-bmc`), so that rule is not
  proved.

Weaknesses found and not yet mended:

- A host read of a device-bias line that is not M in the bank now holds a
  lock on the line until its HBM data arrives (BI-E-08), so port requests
  of that line wait for the HBM read. No test measures the cost.
- CI runs the small top level, and every unit bench but the snoop engine's,
  on their Verilator coverage builds, which start in two states from
  random values. The four-state simulator runs the large top level, the
  snoop engine's bench and two small-build random mixes in CI, with the
  protocol properties bound in the small build, and every test in
  `make regress`.
- The top-level reference model follows every order of a device-bias
  line's open host and port writes that the specification leaves free. A
  port read is checked against the values of every order still possible
  and does not narrow them.
- The bank pipeline's Murphi model follows the self-snoop pass and the
  parked self-snoop's offer, but decides the pass on the state of the
  stage-5 cycle rather than the RTL's stage-3 lookup with its bypass,
  performs a self-snoop read in one step, leaves out the wait-buffer
  links, and never runs a self-snoop together with a snoop or a data error
  (`doc/protocol_models.rst`, `make model`).
- The host memory unit test `land` catches a stale registered bank decode
  of a self-snoop when the copy lags about 10 cycles, not 3, because
  self-snoop asks come later than that.
- The victim write-back test at the top level cannot show at the ports
  that the error log's input queue was full when the write-back error was
  logged. The victim unit test holds the queue full by force and checks the
  logged address.
- The return path's output queues of the device memory interface (four
  lines per reader) hold corrected lines without a code while a bank holds
  its ready low, and the RAM that keeps the HBM address of each open read
  has no code, so a flip there changes only the address of a logged event.
- The snoop engine's unit test accepts either poison value on the data of a
  snoop whose life spans a change of containment, because the engine takes
  containment when the line enters its output queue. The host link poisons
  D2H data at its output register, and the top-level tests check that.
- `rtl/top/hdc_top.sv` has about 1,100 lines, `rtl/bank/hdc_tag_pipe.sv`
  733 and `rtl/bank/hdc_wait_buf.sv` about 635 lines of logic, past the
  600-line split guide.
- The crossbar grew to about 197,000 cells in the large build (crossbar
  synthesized alone) with its per-bank queues and response hold registers.
