Verification
============

Horntail-DCOH is verified in simulation at two levels. The hardest units have
testbenches of their own, and the whole block runs under one top-level C++
harness with a transaction-level reference model. Both the models and the
tests are written from the interface specification, and expected values come
from the models, never from the RTL. The host-port and bias protocol is
model-checked in Murphi before its RTL is written, and one-line RTL faults
(mutants) show that the tests catch what they claim to catch.

The library, ingress, bank and top-level testbenches are built with
assertions on, so the concurrent assertions in the RTL (handshake and FIFO
checks, wait-buffer and tracker overflow, and the like) stop a test that
breaks them. Random tests run on fixed seeds.

Running the tests
-----------------

``make test`` runs every test listed in ``TESTS`` in parallel and prints one
line per test. A single test runs as ``make test-NAME``. A test that fails and
is listed in ``dv/known_failures.txt``, with its reason, is reported and does
not fail ``make test``. Tests that run in both builds are written below as
``NAME-{large,small}`` or ``NAME_{large,small}``, and the make name carries the
build.

=====================  =================================================
Target                 What it runs
=====================  =================================================
``make test``          Unit and top-level tests, in CI
``make model``         The protocol models, outside CI
``make mutants``       The mutant table, each row against its own test
=====================  =================================================

Unit testbenches
----------------

We give a testbench of its own to the library, the port ingress with the
crossbar, the bank, and the four units of the host link area. The bank and the
ingress are driven from C++ and checked against their own reference models.
The link units are checked by SystemVerilog testbenches with scoreboards.
Every error test flips bits in the RAM models at run time through the RAM
hook, which every RAM wrapper registers with.

Library
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``lib_secded``
     - Encoders and decoders of the 36-, 38- and 64-bit word codes, the
       (72,64) line code and the line code with poison as the 65th data bit
       of granule 0, against a C++ code built by the same construction rule
     - Hsiao properties of each matrix, every single error corrected, every
       double error in a granule flagged, errors in two granules corrected,
       every single and double error of a 577-bit entry with poison
     - Errors inside the block, first review row 18, second review row 7
     - Passes
   * - ``lib_ram``, ``lib_ram_tiled``
     - RAM wrappers under random traffic, on the simulation models and on
       the synthesis arrays over behavioural macro models
     - Read data against a reference, bit flips landing and cancelling, the
       start state repeating for one seed and changing with the seed
     - RAM hook used by the error tests
     - Passes
   * - ``lib_flow``
     - FIFO, skid buffer, round-robin arbiter and reset synchronizer under
       random valid and ready
     - Order and contents, one item per cycle when both sides are ready,
       grant order, synchronized release
     - Library
     - Passes
   * - ``lib_regs``, ``lib_regs_small``
     - APB transfers to the register block, back to back and across a reset
     - Reset values with an access in the first cycle after reset, PSLVERR
       and no change for unmapped and read-only writes, byte strobes, window
       outputs at the ends of the page space, sticky FATAL
     - Registers, Reset and initialization step 2, HP-X-07 (sticky status)
     - Passes

Port ingress and crossbar
~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench holds the ingress of every port and the crossbar. C++ AXI
masters drive the ports, and each bank is replaced by a model with random
latency, request back-pressure and write-data pulls. An ingress model keeps
the versions of every line and checks each R beat, each B and each line that
reaches a bank.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``ingress_random_{large,small}``
     - Four phases of random FIXED, WRAP and INCR bursts up to 256 beats,
       narrow sizes, sparse strobes, WUSER poison on 2% of beats, the
       exclusive bit set, random stalls on R, B and the bank side, the last
       phase on four lines. Then reads under containment.
     - Every R beat against the versions the read may see (same-ID order,
       read-after-write hazards), RRESP and RUSER, B after every line is
       written, mask, data, poison and partial flag of every bank write, a
       bank response crossing within one turn per bank, and every R beat
       SLVERR under containment
     - Order at one port, Flow control, Poison in and out, HP-X-08, HP-X-11
     - Passes
   * - ``ingress_reset_{large,small}``
     - Three resets in mid-traffic, with new bursts waiting on the pins
       through reset
     - No ready while disabled or in reset, every waiting address accepted
       in the first enabled cycle, the bank image after each reset
     - Reset and initialization, HP-E-17 at the ports
     - Passes
   * - ``ingress_latency_{large,small}``
     - One full-line read on an idle port against banks that answer in 7
       cycles, then full-width streaming reads and writes on every port
     - AR to first R beat at most 12 cycles, 2 cycles in the ingress and 2
       in the crossbar, at least 0.9 beats per cycle per port
     - First review row 12 (ingress and crossbar share)
     - Passes
   * - ``ingress_ecc_{large,small}``
     - Bit flips in reorder-buffer rows held behind a frozen R channel (data
       bit, check bit, poison bit on clean and poisoned lines, two bits of one
       granule, poison with a bit of granule 0) and in write-line-buffer rows
       held behind frozen pulls (data bit, mask bit, poison bit, mask check
       bit, two mask bits, two data bits)
     - Single flips change nothing. Two bits of one code word give SLVERR on
       R or a poisoned bank write, and two mask bits a poisoned full-line
       write. One error event per line with its class, source and address.
     - Errors inside the block (other line RAMs, byte mask), first review row
       18, second review row 7
     - Passes

Bank
~~~~

One bank (bank 5 large, bank 1 small) runs in ``dv/bank/hdc_bank_tb.sv``.
The C++ environment drives its port requests and write data and stands in
for the host link (GO and data in either order, random latencies), the
receive pool, HBM, the bias lookup and the victim buffer. A bank model keeps
the order of operations on each line and the expected data and poison of
every response.

Every bank test checks, besides its own checks:

- the data and poison of every response, in the order of its line;
- that every host request is legal for the line's home and state, that none
  is sent while a request of the line is open or the line is in the victim
  buffer, and that no request is sent for a device-bias line (HP-E-04,
  HP-E-05);
- that HBM is read only for a pending operation, for a host-bias line only
  after GO-E, and never for a full-line write, and that the pool is read only
  after GO (HP-L-06);
- the kind of every victim allocation (HP-E-06) and the data of every victim;
- outputs low in reset, progress within a watchdog (20,000 cycles unless the
  test sets less), and at the end every line read back, the cache flushed and
  the memory images compared.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``bank-miss-hit-{large,small}``
     - Read misses of a host memory, a device-bias and a host-bias line, then
       hits from every port
     - One RdShared, one HBM read, or RdOwnNoData and one HBM read, and an
       idle hit in 7 cycles from accept to response
     - Read requests, HP-E-05, first review row 12 (bank share)
     - Passes
   * - ``bank-write-{large,small}``
     - Full and partial write misses of each home, hits in M from every
       port, writes to S and E lines
     - RdOwn or RdOwnNoData as the home requires, an HBM read only for a
       partial write, RdOwn for S, a silent upgrade for E
     - HP-E-05, HP-L-01, HP-T-04, first review row 2 (fill and write merged)
     - Passes
   * - ``bank-evict-{large,small}``
     - One set filled past its ways with M, E and S lines of each home
     - DirtyEvict for host-owned M, a clean-evict notice for host-owned E,
       S and device-bias E silent, device-bias M written to HBM
     - HP-E-06, HP-T-04, BI-L-02
     - Passes
   * - ``bank-noalloc-{large,small}``
     - No-allocate reads of each home, mixed with allocating reads and a
       write of the same line
     - RdCurr for host memory, no install, one RdShared after them
     - HP-T-02, order of no-allocate and allocating reads
     - Passes
   * - ``bank-two-writes-{large,small}``
     - Overlapping partial writes to one line from two ports 0 to 4 cycles
       apart, with reads and a third write, on M, S or E, device-bias M and
       host-bias M lines, then 64 operations on one line from every port
     - Data of every read and the final image
     - Writes, and a read and a write, to one line from two ports, first
       review row 1 (writes only)
     - Passes
   * - ``bank-stride-{large,small}``
     - Host and HBM latency 150 to 260 cycles, three times as many
       operations as trackers to one set, four times as many over
       consecutive sets, then every tracker busy and a tail of requests to
       waiting lines
     - No hang (5,000-cycle watchdog), the wait-buffer overflow assertions,
       every response
     - Shared resources, first review row 3 (port requests)
     - Passes
   * - ``bank-install-race-{large,small}``
     - A second request 8 to 47 cycles after a miss, with fixed latencies so
       that the install pass falls inside the sweep, in four variants
     - Every request answered within a 3,000-cycle watchdog, with its data
     - HP-T-03, first review row 4
     - Passes
   * - ``bank-merge-{large,small}``
     - 2 to 8 reads of one missing line from different ports, for each home
     - One fill request per line (RdOwnNoData and its HBM read for
       host-bias)
     - Reads of one missing line, first review row 11 (merge only)
     - Passes
   * - ``bank-poison-{large,small}``
     - Poisoned fills of each home, poisoned partial and full writes, a
       poisoned dirty line evicted and read again
     - Poison of every read, poison kept by a partial write and cleared by a
       full write without poison, poison of the victim in memory
     - HP-X-01, HP-X-02, HP-X-03, HP-X-06
     - Passes
   * - ``bank-data-ecc-{large,small}``
     - One and two flipped bits in the data row of host M, E and S,
       device-bias E and M, and host-bias E lines
     - A corrected read hit in 7 cycles and a correctable event. A dirty
       line is not fetched again and returns poisoned, a clean line is
       fetched again once, with CleanEvict for a host-owned E line.
     - Errors inside the block (data rows), HP-X-04, HP-X-05
     - Passes
   * - ``bank-ecc-granule-{large,small}``
     - Two flipped bits in granule 5 of each line kind, then a partial write
       to granule 0 or 7, reads, and a full-line write
     - A dirty line stays poisoned without a refetch, a clean line replays
       as a miss (CleanEvict for host-owned E), the full write clears poison
     - HP-X-04, HP-X-05, HP-X-06, first review row 6
     - Passes
   * - ``bank-ecc-full-wait-{large,small}``
     - 64 reads with responses stalled for 500 cycles, a third of them to six
       clean lines with two flipped bits in one granule each
     - Each clean line fetched again once, six uncorrectable events, every
       read answered, the wait-buffer assertions
     - Shared resources, first review row 17
     - Passes
   * - ``bank-tag-ecc-{large,small}``
     - One flipped bit in each way's tag word followed by five same-set
       requests in one cycle, then two flipped bits in every way of a set and
       300 random requests
     - A correctable event, the row rewritten, no fatal. For two bits,
       ``fatal_o`` raised and held, a tag error event, every request answered
       and poisoned after containment.
     - Tag rows of the error table, HP-X-07, HP-X-08, HP-X-09
     - Passes
   * - ``bank-reset-{large,small}``
     - Three resets in mid-traffic, with a request presented in the first
       cycle after each
     - Init done within 200 cycles, the request taken after it, traffic
       after reset
     - Reset and initialization
     - Passes
   * - ``bank-random-{large,small}-s{1,2,3}``
     - 6,000 random reads, no-allocate reads and writes on hot sets and
       spread lines of each home, 2% poisoned writes, 1% poisoned fills,
       random readiness and latency on every interface
     - The common checks above
     - All the above
     - Passes
   * - ``bank-selftest-{large,small}``
     - Five faults planted in the environment's own agents (corrupt host
       fill, corrupt HBM fill, corrupt write data, lost write-back, withheld
       response)
     - Each fault raises at least one error
     - The testbench
     - Passes

Host link area
~~~~~~~~~~~~~~

The host link interface, the victim buffer, the device memory interface and
the bias lookup each run alone in a SystemVerilog testbench, in phases of
random traffic with changing rates, stalls and a phase under containment.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``link_credits_{large,small}``
     - D2H requests from every bank and the victim buffer, EVICT data, D2H
       credit stalls, H2D responses and data, slow pool reads, flips in
       receive pool entries (one bit, two bits of a granule, the poison bit
       alone, with a bit of granule 0 and with a bit of another granule, on
       clean and poisoned lines)
     - No credit before enable, initial H2D credits one per cycle, no snoop
       credit, D2H messages only with a credit, per-source request order,
       responses routed to their owner, data credits plus held entries never
       above the pool, pool data and poison, D2H data poisoned under
       containment, error counts
     - Credits, HP-E-01, HP-E-02, HP-X-02, HP-X-08, first review rows 9 and
       18, second review row 7
     - Passes
   * - ``link_victim_{large,small}``
     - Dirty and notice allocations from every bank, host answers before and
       after the data arrives, HBM write-back of device-bias victims, flips in
       victim data (same kinds as above)
     - Grants per bank, message sequence per kind, EVICT data once per
       WritePull, full-strobe HBM writes, retirement only after the answer,
       the entry view, poison under containment, error counts
     - HP-E-06, HP-E-07, HP-T-06, HP-L-07, HP-X-02, HP-X-08, second review
       row 7
     - Passes
   * - ``link_dmi_{large,small}``
     - Random reads and writes from every client against an AXI4 slave model
       with latency up to 200 cycles, responses in any order, poisoned
       reads and write errors
     - One 64-byte beat per transaction, ID mapping and routing, read data
       and poison, write errors reported, every WUSER bit set under
       containment
     - Device memory, HP-X-03, HP-X-08
     - Passes
   * - ``link_bias_{large,small}``
     - Cold and repeated lookups, lookups of one word from every bank, more
       cold words than table reads allowed, flips in a cached entry, random
       traffic, poisoned table reads
     - One table read per word, the hit latency, four reads outstanding at
       most, a single flip corrected, a double flip dropped and read again,
       fatal raised, held and reported once
     - Bias cache, BI-X-01, BI-X-02
     - Passes

None of these testbenches sends a snoop, because the snoop engine is not
built.

Top level
---------

The top-level harness (``dv/top``) drives the block in each build:

=====================  ==========================================================
Agent                  What it does and checks
=====================  ==========================================================
AXI masters            Bursts on every port with random stalls on every channel.
                       Interleaving, RLAST and B order are checked.
Host link model        Home agent and link controller. Grants lines, sends GO and
                       data in either order under credit stalls, answers
                       evictions, and checks every D2H message against its own
                       record of the line (HP-E-01, HP-E-04, HP-E-05, HP-E-06,
                       HP-E-07, HP-L-04).
HBM model              Programmable latency, responses in any order, poisoned
                       and failed reads. Checks one-beat transactions and WUSER.
APB master             Register reads and writes.
Host memory driver     Host memory port accesses, not used until the host
                       memory engine exists.
RAM hook               Bit flips in the tag and data arrays at run time.
Reference model        Data and poison of every line as a list of versions, both
                       memory images and the bias of every page. Checks every R
                       beat (data, RRESP, RUSER), every B, every HBM access and,
                       after a drain, the final images.
=====================  ==========================================================

Every top-level test also checks that every output is low in reset, that
``irq_fatal_o`` equals ``containment_o``, that STATUS.INIT_DONE is seen
within 208 cycles of reset release by APB polling, and progress within a
watchdog. A drain at the end evicts every
touched set by conflicting reads, checks that the device owns no line and
compares both memory images. Tests that measure a target print a ``FIGURE``
line with the value and the target.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``top_read_miss_hit_{large,small}``
     - A read miss of host memory, then a hit from another port
     - One RdShared in all
     - Read requests
     - Passes
   * - ``top_idle_read_hit_latency_{large,small}``
     - Eight 8-byte reads of an installed line, one at a time, over every
       port
     - Worst AR to first R beat at most 12 cycles (FIGURE)
     - Performance targets, first review row 12
     - Passes
   * - ``top_write_miss_hit_{large,small}``
     - Full and partial write misses, then write hits on M lines and reads
     - Two RdOwn in all
     - HP-E-05, HP-L-01
     - Passes
   * - ``top_evictions_{large,small}``
     - A set filled with M and E lines, then conflicting reads
     - At least as many DirtyEvict and as many CleanEvict messages as ways,
       EVICT data only after WritePull
     - HP-E-06, HP-E-07, HP-T-05, HP-T-06
     - Known failure in both builds: lines still owned by the block after
       the drain
   * - ``top_no_allocate_read_{large,small}``
     - No-allocate reads, an allocating read, a no-allocate hit
     - Two RdCurr, then one RdShared
     - HP-T-02
     - Passes
   * - ``top_device_miss_device_bias_{large,small}``
     - Read, no-allocate read, full and partial write misses on four
       device-bias pages
     - No host request, at least three HBM reads, and two HBM writes when
       the drain evicts the two M lines
     - HP-E-05, Device memory window and bias
     - Passes
   * - ``top_device_miss_host_bias_{large,small}``
     - The same on host-bias pages
     - Four RdOwnNoData, at least three HBM reads, and two DirtyEvict and
       two CleanEvict in the drain
     - HP-E-05, HP-E-06, HP-L-06
     - Known failure in both builds: the final device-memory image differs
       after dirty host-bias lines leave by DirtyEvict
   * - ``top_poison_host_fill_{large,small}``
     - A host line poisoned in host memory and in its H2D data, read twice
     - SLVERR and every RUSER bit on each beat
     - HP-X-01
     - Passes
   * - ``top_poison_hbm_read_{large,small}``
     - A line poisoned in HBM and a line whose reads get SLVERR
     - Both lines return poisoned, twice
     - HP-X-03
     - Passes
   * - ``top_poison_write_rules_{large,small}``
     - A partial write with WUSER poison, a clean partial write, a clean
       full write, on host and device memory
     - Poison kept by the partial write and cleared by the full write
     - Poison in, HP-X-06
     - Passes
   * - ``top_first_access_after_init_{large,small}``
     - Reads on every port and a write, presented while in reset
     - No ready before STATUS.INIT_DONE, which is seen within 210 cycles of
       release by APB polling, then every access completes
     - Reset and initialization, HP-E-17
     - Passes
   * - ``top_reset_mid_traffic_seed5_{large,small}``
     - Two resets during random bursts, then more traffic
     - Everything after each reset against the model, HBM taken as it stands
     - Reset and initialization
     - Passes small. Known failure large: R beats of two IDs interleaved
       within a line after a reset
   * - ``top_random_light_seed{11,12}_{large,small}``
     - 1,500 random bursts over six crowded host sets and twelve device pages
       of both biases, 2% poisoned writes, GO and data in either order up to
       30 cycles apart, 4 to 31 D2H request credits
     - The common checks
     - Ordering and races between ports, Poison
     - Known failure, all four: wrong read data or no progress
   * - ``top_random_stall_seed{21,22}_{large,small}``
     - The same with 30% stalls on ports, credits, H2D sends and HBM
     - The common checks
     - As above, with back-pressure
     - Known failure, all four: wrong read data
   * - ``top_random_light_seed20_{large,small}``, ``top_random_stall_seed20_{large,small}``
     - As above. In the small build a WRAP burst visits one line twice and
       carries WUSER only on its last beat, which poisons both visits
     - The common checks
     - Writes (poison of a line by any beat of the burst in it), HP-X-02
     - Passes
   * - ``top_random_harsh_seed{1,3}_{large,small}``
     - 1,200 random bursts with 40 to 70% stalls on every accelerator
       channel, W ahead of AW on some ports, 60% D2H credit stalls with one
       to three request and one or two data credits, 40% H2D send stalls,
       host latency 300 to 550 cycles with data ahead of GO in 80% of
       requests up to 80 cycles apart, HBM latency 120 to 300 cycles with
       50% stalls, six lines poisoned in the memory images, 3% poisoned
       writes
     - The common checks, and ``containment_o`` low throughout. The drain
       runs with plain timing and the same credits.
     - Credits, Poison, HP-T-08
     - Passes
   * - ``top_one_d2h_credit_{large,small}``
     - The host keeps one D2H credit of each channel with the device from
       its first H2D credit on, then a read miss of host memory and four
       dirty lines of one set drained
     - RdShared sent with the one credit, EVICT data sent with one data
       credit, the common checks
     - Credits, HP-E-01, HP-E-28, HP-T-08
     - Passes
   * - ``top_tag_single_bit_replay_{large,small}``
     - One bit flipped in every tag row, then a read and a partial write to
       one set from every port
     - No containment, every access against the model
     - Single-bit tag error and a younger access to the same set
     - Passes
   * - ``top_tag_uncorrectable_{large,small}``
     - Two bits flipped in every tag row, then a read, then reads and writes
       on every port
     - ``containment_o`` within 40 cycles of the read and held, STATUS.FATAL
       and CONTAINMENT, every later transfer poisoned, every port answering
     - HP-X-07, HP-X-08, HP-X-09
     - Passes
   * - ``top_data_single_bit_{clean,dirty}_{large,small}``
     - One bit flipped in every data row, then reads of a clean or dirty line
     - Data unchanged
     - Errors inside the block
     - Passes
   * - ``top_data_uncorrectable_{clean,dirty}_{large,small}``
     - Two bits of one granule flipped in every data row, then reads
     - A clean line fetched again, a dirty line returned poisoned
     - HP-X-04, HP-X-05
     - Passes
   * - ``top_partial_write_uncorrectable_{clean,dirty}_{large,small}``
     - As above with a 4-byte write to the line before the reads
     - A clean line replays as a miss, a dirty line stays poisoned
     - HP-X-04, HP-X-05, first review row 6
     - Passes
   * - ``top_host_bandwidth_large``
     - Four ports stream 2,048 missing one-line reads each, host latency 213
       cycles (400 ns), GO-S with data up to 2 cycles after GO
     - H2D data share over the middle 80% of messages at least 85% (FIGURE)
     - Performance targets, first review row 9
     - Passes
   * - ``top_host_bandwidth_data_first_large``
     - The same with data up to 28 cycles ahead of GO
     - Share printed (FIGURE), no target
     - First review row 9
     - Passes
   * - ``top_host_bandwidth_two_share_large``, ``_four_share_large``
     - The same with two or four ports reading the same lines
     - Share printed (FIGURE), no target
     - First review row 11
     - Passes
   * - ``top_selftest``
     - The harness models without the design: AXI loopback, planted faults
       in messages, HBM and APB behaviour, reference model versions
     - Each planted fault is reported, legal traffic raises nothing
     - The harness
     - Passes

Protocol models
---------------

``make model`` runs the host-port message model, which passes with no failed
invariant, assertion, liveness property or missed cover. Its cover points
include a snoop parked behind a GO, a snoop served from a dirty victim, and a
host read and a host write in flight during a flip. The bank pipeline model is
written but is not yet part of ``make model``. The four counterexample cases
(``model-01`` to ``model-04`` in ``dv/tests/cases``) are not replayed by any
test yet, because they need the snoop engine, the flip sequencer and the host
memory engine.

Mutants
-------

The mutant table holds 7 of the 30 rows so far, all in units whose tests
passed first (SECDED, RAM wrappers, FIFO and skid buffer, registers).
``make mutants`` runs them, and each was killed by its test. The rows of the
ingress, the bank and the host link area are not yet drawn.

Planned tests
-------------

Most tests below wait for units that are not built yet: the snoop engine,
the host memory engine, the flip sequencer with its command queue, the error
log, maintenance and the patrol scrubber. A few need no new unit and are
marked as being written. Until the snoop engine exists no snoop
credit is returned and the host model never snoops, so no test yet sends a
snoop.

Corner cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 32 16 12

   * - Corner case
     - Covered now
     - Planned test
     - Rules
     - Waits for
   * - Snoop after GO, before data
     - Host-port model
     - ``top_snoop_after_go_write_miss``: case ``model-01``, a partial write
       miss gets GO-M, then SnpData, then data. The snoop must be answered
       after the install with the merged line. A read miss variant and a
       SnpCur variant follow.
     - HP-E-12, HP-E-14, HP-L-08, HP-T-07
     - Snoop engine
   * - Snoop hitting a dirty victim awaiting write-pull
     - Host-port model
     - ``top_snoop_dirty_victim``: the host holds the WritePull of a
       DirtyEvict and sends SnpData, SnpInv or SnpCur. RspIFwdM with the
       victim data and then WritePullDrop, or RspVFwdV and then WritePull,
       each once on a clean and a poisoned victim.
     - HP-T-05, HP-E-07, HP-E-08, HP-L-04, HP-X-02
     - Snoop engine
   * - Single-bit tag error with a younger same-set request
     - ``bank-tag-ecc-*``, ``top_tag_single_bit_replay_*``
     - ``top_tag_single_bit_logged``: the same case, with the correctable
       count read from the error log, and the same error found by a scrub
       pass
     - Errors inside the block, Registers (scrub)
     - Error log, scrubber
   * - Bias flip with host reads in flight
     - Host-port model
     - ``top_flip_to_device_host_reads`` (cases ``model-02`` and
       ``model-04``) and ``top_flip_to_host_host_reads``: host reads of the
       page before Hold, between Hold and Switch, and after. The model
       checks every keep flag and that the host holds no device-bias line.
     - BI-E-02, BI-E-04, BI-E-11, BI-E-12, BI-T-04, BI-T-08, BI-L-03
     - Flip sequencer and queue, host memory engine
   * - Clean versus dirty uncorrectable data error
     - ``bank-data-ecc-*``, ``bank-ecc-granule-*``,
       ``top_data_uncorrectable_*``, ``top_partial_write_uncorrectable_*``
     - ``top_snoop_data_error``: a snoop of an M line with an uncorrectable
       granule and of a clean line just invalidated, and the uncorrectable
       count in the error log
     - HP-X-04, HP-X-05, HP-X-10, HP-X-14
     - Snoop engine, error log

Review rows
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 16 30 24

   * - Planned test
     - Review row
     - Rules
     - Waits for
   * - ``bank_write_snoop_same_line``, ``top_write_snoop_m_line``
     - First 1
     - HP-E-13, HP-T-10
     - Snoop engine
   * - ``top_two_port_partial_writes``
     - First 1
     - Writes to one line from two ports
     - Being written
   * - ``top_snoop_after_go_write_miss``
     - First 2
     - HP-E-12, HP-E-14
     - Snoop engine
   * - ``bank_wait_buffer_full`` with self-snoops
     - First 3
     - Shared resources
     - Host memory engine
   * - ``top_host_access_after_evict``
     - First 5
     - HP-E-16, BI-E-07
     - Host memory engine
   * - ``top_partial_write_data_error`` with a snoop
     - First 6
     - HP-X-05, HP-X-14
     - Snoop engine
   * - ``top_flip_drain_input_queue``
     - First 7
     - BI-E-01, BI-T-06
     - Flip sequencer and queue
   * - ``top_stress_host_bias_ownership``
     - First 8 and 19
     - HP-T-08, BI-E-08, BI-E-10
     - Host memory engine
   * - Timing of the large build under ``make synth``
     - First 10
     - None
     - Synthesis target
   * - ``top_flip_to_device_host_reads``
     - First 13 and 14
     - BI-E-02, BI-E-04, BI-E-11
     - Flip sequencer and queue, host memory engine
   * - ``top_snoop_device_bias_line``
     - First 15
     - HP-E-09, BI-L-02
     - Snoop engine
   * - ``top_flip_host_write_in_flight``
     - First 16
     - BI-T-04, HP-E-16
     - Flip sequencer and queue, host memory engine
   * - ``top_line_ram_poison_upsets``
     - First 18, second 7
     - HP-X-06
     - Host memory engine, snoop engine
   * - ``top_flip_to_host_prior_victim``
     - Second 1
     - BI-T-02
     - Flip sequencer and queue
   * - ``top_flip_bias_entry_pinned``
     - Second 2
     - BI-T-05, BI-E-09, BI-X-05
     - Flip sequencer and queue
   * - ``bank_replay_younger_write_same_line``
     - Second 3
     - HP-X-10
     - Being written
   * - ``bank_snoop_parked_on_dropped_lock``
     - Second 4
     - HP-T-10
     - Snoop engine
   * - ``top_snoop_flip_tracker_go``
     - Second 5
     - HP-T-11, HP-E-12, HP-L-08
     - Snoop engine, flip sequencer
   * - ``top_flip_drain_split_burst``
     - Second 6
     - BI-E-01, BI-T-06
     - Flip sequencer and queue
   * - ``top_buffer_upsets_host_memory_snoop``
     - Second 8
     - HP-X-06
     - Host memory engine, snoop engine
   * - ``top_write_slow_wdata``
     - Second 9
     - Order at one port
     - Being written
   * - ``bank_self_snoop_stream``
     - Second 10
     - BI-E-10
     - Host memory engine
   * - ``top_flip_drain_r_stall``
     - Second 11
     - BI-T-06
     - Flip sequencer and queue
   * - ``top_h2d_pool_full_before_go``, host model with one H2D queue
     - Second 12
     - HP-E-24
     - Host model option
   * - ``bank_snoop_rdcurr_go_i``
     - Second 13
     - HP-E-11, HP-L-08
     - Snoop engine
   * - ``top_self_snoop_between_merged_reads``
     - Second 14
     - BI-E-08, reads of one missing line
     - Host memory engine

The remaining units get directed tests of their own: records and per-class
counters of the error log with ``irq_correctable_o`` and
``irq_uncorrectable_o``, flush and invalidate by range and of the whole cache,
and scrub passes at a programmed interval with a single-bit and an
uncorrectable tag error. Each numbered rule will also be written as a
concurrent assertion and proved on the trackers and the snoop engine at 4
trackers and 2 sets. No property has been written yet.

Measured targets
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 14 30 22

   * - Target
     - Figure
     - Measured by (``make test``)
     - Status
   * - Idle read hit, AR to first R beat
     - 12 cycles
     - ``top_idle_read_hit_latency_large``, ``_small``
     - Passes, 11 cycles in both builds
   * - Snoop response, idle, no conflicting tracker
     - 16 cycles
     - ``top_snoop_latency_idle_{large,small}``
     - Planned, waits for the snoop engine
   * - Snoop response, every port saturated, 99th percentile
     - 48 cycles
     - ``top_snoop_latency_loaded_large``
     - Planned, waits for the snoop engine
   * - H2D data share, four ports streaming misses, 400 ns
     - 85%
     - ``top_host_bandwidth_large``
     - Passes, 100.0%

Each of these tests prints a ``FIGURE`` line. The snoop tests will take every
snoop's cycles from its H2D handshake to its response, with the 99th
percentile over at least 1,000 snoops.

Cover points
------------

Coverage is not yet measured. A few of the points below already exist as
cover properties in the RTL (named in parentheses), but no run collects them.
The coverage target will require each point to be hit at least once over the
``make test`` suite.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Cover point
     - Event counted
   * - ``cp_data_before_go``
     - H2D data of a tracker arrives before its GO
   * - ``cp_receive_pool_full``
     - The receive pool has no free entry (``pool_full_c``)
   * - ``cp_d2h_credit_stall``
     - A D2H request waits for a credit (``req_stall_c``)
   * - ``cp_all_trackers_busy``
     - Every tracker of a bank is busy
   * - ``cp_wait_buffer_full``
     - The wait buffer of a bank holds its last entry
   * - ``cp_three_merged_reads``
     - A tracker holds three merged reads
   * - ``cp_lookup_after_install``
     - A lookup of a line in the cycle after its install pass wrote the tag
       row
   * - ``cp_same_set_replay``
     - A stage-5 action replays a younger operation to the same set
   * - ``cp_tag_single_with_younger``
     - A single-bit tag error while a younger operation to the set is in
       stages 2 to 4
   * - ``cp_data_error_clean_replay``
     - An uncorrectable data error in a clean line replays its operation
   * - ``cp_data_error_dirty_mark``
     - The poison mark of a dirty line is written from the correct stage
   * - ``cp_partial_write_over_error``
     - A partial write hit finds an uncorrectable granule in the old line
   * - ``cp_released_read_replay``
     - A read released from the wait buffer replays from the correct stage
   * - ``cp_victim_buffer_full``
     - Every dirty victim entry is busy (``buffer_full_c``)
   * - ``cp_pull_before_data``
     - A WritePull arrives before the victim's data (``pull_before_data_c``)
   * - ``cp_line_ram_double_error``
     - A double-bit error in a line RAM outside the data array poisons a line
   * - ``cp_containment_waiting_beat``
     - Containment rises while an R beat waits for RREADY
   * - ``cp_snoop_after_go``
     - A snoop parks on a tracker that holds GO and has not installed
   * - ``cp_snoop_on_write_lock``
     - A snoop parks on a write lock
   * - ``cp_snoop_dropped_lock``
     - A snoop is woken by a lock dropped after a data error
   * - ``cp_snoop_go_same_cycle``
     - A GO and a snoop of one line arrive in the same cycle
   * - ``cp_snoop_dirty_victim``
     - A snoop is served from a dirty victim awaiting write-pull
   * - ``cp_snoop_clean_notice``
     - A snoop meets a clean-evict notice
   * - ``cp_snoop_device_bias``
     - A snoop of a device-bias line
   * - ``cp_self_snoop_passes``
     - A self-snoop passes a parked port request that waits for a tracker
   * - ``cp_self_snoop_fill_in_flight``
     - A host access meets a device-bias fill of its line in flight
   * - ``cp_host_memory_reads_limited``
     - Host reads hold every host-memory tracker they may use
   * - ``cp_bias_reads_outstanding``
     - Four bias table reads are outstanding (``all_reads_out_c``)
   * - ``cp_flip_hold_in_burst``
     - Hold stops a burst at its first unissued line of the page
   * - ``cp_flip_host_read_keep0``
     - A host read of a flipping page completes with keep = 0
   * - ``cp_flip_switch_waits_write``
     - Switch waits for a host write looked up under the old bit
   * - ``cp_flip_prior_victim``
     - Flush waits for a victim entry of the page made by another operation
   * - ``cp_flip_pinned_lookup``
     - A bias lookup waits for a pinned entry
   * - ``cp_scrub_correct``
     - A scrub pass rewrites a tag row
   * - ``cp_maintenance_dirty``
     - A flush writes back a dirty line

What has been run
-----------------

``make test`` was run on the whole suite of 111 tests. 98 pass, and the 13
that fail are all top-level tests on the known-issues list, as given in the
tables above. ``make model`` and ``make mutants`` were run on what they hold
today. Not run yet: line, branch and cover-point coverage, formal proofs (no
property is written), the bank pipeline model under ``make model``, the model
cases as tests, and any simulation of the synthesized netlist.
