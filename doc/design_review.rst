Design review
=============

The architecture was reviewed before any design work, against the
requirements alone. Every finding below was worked through as a concrete
case, and the architecture and the interface specification carry every fix.
Rows 14 to 19 came from a second pass over the plan, and their outcome is
stated as a rule in the interface specification. The last column names the
test or run that must show the fault cannot happen. A test named there runs
in make test, and a part marked planned says what is still missing.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A partial write locks an M line at stage 5, while a snoop-invalidate
       one cycle behind did its tracker lookup before the lock existed. The
       snoop takes the old data and invalidates the line, and the write then
       makes a second owner or is lost. Two writes from two ports to one M
       line one cycle apart fail the same way.
     - High
     - Every stage-5 action that changes what a lookup sees (tag write,
       tracker or victim allocation, lock release, parking) replays younger
       operations to the same set in stages 2 to 4, or bypasses into them.
     - Two writes from two ports: bank tests ``bank-two-writes-large`` and
       ``bank-two-writes-small``. The snoop case: bank tests
       ``bank-write-snoop-same-line-large`` and
       ``bank-write-snoop-same-line-small``, and top-level test
       ``top_write_snoop_m_line`` in both builds. Top-level test
       ``top_two_port_partial_writes`` in both builds, two ports one cycle
       apart.
   * - 2
     - A partial write misses and sends RdOwn. The host sends GO, a
       snoop-invalidate, then data. The install writes the fill without the
       write, the parked snoop takes the line, and the write is lost or makes
       a second writer.
     - High
     - The fill and the write data are merged in a line buffer, and the
       install pass performs the write.
     - The merge of fill and write data: bank tests ``bank-write-large`` and
       ``bank-write-small``. The snoop between GO and data: bank tests
       ``bank-snoop-after-go-large`` and ``bank-snoop-after-go-small``, and
       top-level test ``top_snoop_after_go_write_miss`` from case model-01
       in both builds.
   * - 3
     - With 13 wait-buffer entries used and every tracker of the bank busy,
       four port requests admitted in four cycles all need an entry at stage
       5. The fourth finds the buffer full, and its ID hangs. Replays and
       self-snoops overflow it the same way.
     - High
     - Every operation that can park reserves an entry at stage 1. A
       released entry keeps its slot until it passes stage 5. Entries are
       kept for self-snoops and maintenance.
     - Port requests: bank tests ``bank-stride-large`` and
       ``bank-stride-small``, every line in one bank and every tracker busy,
       with the wait-buffer overflow assertions on. Replays with a loaded
       buffer: row 17. Self-snoops: bank tests ``bank-self-snoop-busy-large``
       and ``bank-self-snoop-busy-small``, nine self-snoops while every port
       tracker waits for GO.
   * - 4
     - A tracker installs a line in cycle *c*. A read of the line entering
       stage 1 in *c* + 1 still matches the tracker and parks against it, but
       the tracker's waiters were already released, so in a quiet bank the
       read waits forever.
     - High
     - A tracker stops matching lookups in the cycle its last pass writes the
       tag row (rule HP-T-03).
     - Bank tests ``bank-install-race-large`` and
       ``bank-install-race-small``
   * - 5
     - A device-bias M line is evicted and its HBM write queued. A host read
       of the line misses and reads HBM ahead of the write, and a host
       partial write is overwritten by the later victim write.
     - High
     - A self-snoop to a line in the victim buffer waits until the entry
       retires. A flip's flush ends only when its victims have retired, a
       condition that row 1 of the second review widens.
     - Top-level test ``top_host_access_after_evict`` in both builds, host
       reads and a partial host write of the line while its victim write
       waits 1,500 cycles for HBM
   * - 6
     - An M line has a double-bit error in granule 5. A 4-byte write to
       granule 0 writes the tag, finds the error in the data stages and
       re-encodes every granule, so granule 5 holds garbage that decodes
       clean and the line has no poison.
     - High
     - A partial write hit reads the old line in its lookup pass. A dirty
       line is written poisoned with the bad granule left uncorrectable. A
       clean line is invalidated and the write replays as a miss, and the
       invalidation acts only if the line is still present and clean.
     - The write and the reads: bank tests ``bank-ecc-granule-large`` and
       ``bank-ecc-granule-small`` on M, E and S lines, and
       top-level tests ``top_partial_write_uncorrectable_clean`` and
       ``top_partial_write_uncorrectable_dirty`` in both builds. The snoop
       of the line: bank tests ``bank-snoop-ecc-large`` and
       ``bank-snoop-ecc-small``, and top-level test ``top_snoop_data_error``
       in both builds.
   * - 7
     - In a device-to-host flip, a read of the page that passed the ingress
       before Hold waits in a bank input queue. Drain sees only trackers and
       the pipeline, the flush passes the line, and the read then installs E
       under device bias after the bit has changed. Two owners follow.
     - High
     - Drain waits for every device operation on the page accepted before
       Hold, wherever it is. A snapshot of outstanding slots at Hold is
       enough.
     - Top-level test ``top_flip_drain_input_queue`` in both builds, reads
       of the page queued in a bank behind reads of other pages when Hold
       comes
   * - 8
     - Every tracker of a bank waits for GO on ownership requests of
       host-bias lines, and the host must first write a line back over the
       host memory port. Every host-memory tracker holds a device-bias read
       of that bank whose self-snoop waits for a bank tracker. Nothing
       retires.
     - High
     - Two trackers and two wait-buffer entries per bank are kept for
       self-snoops. The host memory port has separate read and write
       channels, and a quarter of the host-memory trackers are kept for
       writes.
     - Large-build stress test ``top_stress_host_bias_ownership_large``
   * - 9
     - Fills wait in a four-entry buffer per bank. A credit cannot name a
       bank, so only four credits are safe, and the 9-cycle credit loop
       limits fills to 44% of the link (15% if entries are claimed at
       request time).
     - High
     - One receive pool in the host link interface (32 entries, small 16),
       one data credit per freed entry. Data moves to a bank line buffer only
       when its tracker has GO.
     - Top-level tests ``top_host_bandwidth_large`` (data after GO, 85%
       checked) and ``top_host_bandwidth_data_first_large`` (data up to 28
       cycles before GO, figure printed, no target checked). Link tests
       ``link_credits_large`` and ``link_credits_small`` check that data
       credits and held pool entries never exceed the pool.
   * - 10
     - Stage 5 holds the first-invalid search, a masked pseudo-LRU walk, a
       16:1 state mux, the victim-buffer check and the write enables, about
       20 cell levels or 2.0 ns against 1.6 ns.
     - High
     - The victim way is chosen in stage 4 beside the compare, and each bank
       holds one victim-buffer entry granted in advance.
     - Timing of the large build under ``make synth``, whose report lists
       the worst paths of each unit and, in a section of their own, the
       paths that start at stage 5 grouped by the register they end at.
   * - 11
     - Two or four ports stream the same missing lines. Merged reads park in
       the wait buffer for about 225 cycles each, so 16 entries cap the bank
       at 16 misses and the link at 19% to 56%.
     - Medium
     - A tracker merges up to three later reads of its line, and the install
       delivers the line to each.
     - The merge: bank tests ``bank-merge-large`` and ``bank-merge-small``,
       one fill for 2 to 8 reads of a line. Top-level tests
       ``top_host_bandwidth_two_share_large`` and
       ``top_host_bandwidth_four_share_large`` stream shared lines and print
       the share with no target checked.
   * - 12
     - The crossbar hop and the bank input queue had no cycle in the read-hit
       budget. Registering the hop gives 12 of 12 cycles, with no margin.
     - Medium
     - The data SRAM read and the syndrome share a stage, which gives 11 of
       12 with the hop registered.
     - Top-level tests ``top_idle_read_hit_latency_large`` and
       ``top_idle_read_hit_latency_small``, and for the ingress and crossbar
       cycles ``ingress_latency_large`` and ``ingress_latency_small``
   * - 13
     - In a host-to-device flip the host, after answering the last ownership
       request, reads a line of the page again. The read is served under host
       bias with keep = 1, the bit then changes, and the host holds a
       device-bias line.
     - High
     - Superseded by row 14. Host reads of the page from Hold on complete
       with keep = 0, and step 4 waits for earlier reads.
     - Top-level tests ``top_flip_to_device_host_reads_large`` and
       ``top_flip_to_device_host_reads_small``, the flip model checking
       every keep flag and that the host holds no device-bias line.
   * - 14
     - The fix of row 13 held host reads of the page until the bit changed.
       A home agent that keeps a read of a line open does not answer a
       RdOwnNoData of the same line, so the flip's step 4 waits for the host,
       the host waits for its read, and the read waits for step 5.
     - High
     - Host reads are never held. From Hold to the end of Switch they are
       looked up under the bit as it stands and complete with keep = 0, and
       step 4 starts only when every read of the page accepted before Hold
       has completed (rules BI-E-02 and BI-E-04).
     - Host-port model under ``make model`` (passes, case model-02). Top-level
       tests ``top_flip_to_device_host_reads_large`` and
       ``top_flip_to_device_host_reads_small``.
   * - 15
     - A snoop or eviction of a device memory line needs its bias. Looking it
       up in the bias cache at that point can miss and read HBM, which puts
       an HBM round trip into the snoop path against a 16-cycle target, and
       queues snoops behind device misses for the four bias-table reads.
     - Medium
     - The bias is stored in the tag word at install (tag, state, poison,
       bias, and 7 check bits, rows of 688 bits large and 360 small), and in
       trackers and victim entries. Snoops and evictions use the stored bit
       (rule BI-L-02).
     - Host-port model under ``make model`` passes, but a variant that uses
       the page bit passes too, so the model does not show this fault.
       Top-level test ``top_snoop_device_bias_line`` in both builds.
   * - 16
     - In a host-to-device flip, a host write of the page looked up under host
       bias is still on its way to HBM when Switch releases a held device
       read of the line. The read misses under device bias and fills from HBM
       before the write lands.
     - High
     - Switch releases the held device requests only after every host write
       to the page looked up under the old bit has been acknowledged by HBM
       (rule BI-T-04).
     - Host-port model under ``make model`` (passes, case model-03).
       Top-level test ``top_flip_host_write_in_flight`` in both builds, with
       HBM write latency of 600 cycles and 200 of jitter.
   * - 17
     - A read released from the wait buffer gives its entry back at stage 5,
       and the data stages then find an uncorrectable error in a clean line.
       The read must replay, but the buffer is full of port requests and the
       read has nowhere to go.
     - High
     - An operation that reads the data array keeps its wait-buffer entry
       until the data correct stage shows that no replay is needed.
     - Bank tests ``bank-ecc-full-wait-large`` and
       ``bank-ecc-full-wait-small``: reads parked behind stalled responses
       meet double-bit errors in clean lines, with the wait-buffer assertions
       on. The test does not check that the buffer is full when the error is
       found. Bank-pipeline model under ``make model`` (passes, case
       model-05).
   * - 18
     - A single-bit upset in the poison bit of a reorder-buffer or victim
       entry clears the poison of a poisoned line, which then leaves
       unmarked. An upset in a byte-mask bit of the write line buffer writes
       a byte the master did not strobe, silently.
     - High
     - SECDED covers the byte masks and poison bits in the write line buffer,
       and an uncorrectable mask error poisons the line. The other line RAMs
       kept the poison bit in three voted copies, which row 7 of the second
       review replaces.
     - Poison bit: ``lib_secded`` for every single and double error of the
       entry, and ``link_credits_*``, ``link_victim_*`` and
       ``ingress_ecc_*``, which flip it alone and with another bit in the
       receive pool, the victim data and the reorder buffer. Byte mask:
       ``ingress_ecc_large`` and ``ingress_ecc_small``, one mask bit
       corrected and two poisoning the line. Host memory line buffer:
       ``hostmem-lb-flips-large`` and ``hostmem-lb-flips-small`` flip the
       poison bit alone and with a mask bit. Snoop data buffer:
       ``snoop_engine_large`` and ``snoop_engine_small`` flip it alone and
       with another bit. Top-level test ``top_line_ram_poison_upsets`` in
       both builds.
   * - 19
     - Every tracker of a bank waits for GO on a RdOwnNoData whose answer
       needs a host write-back over the host memory port. Every host-memory
       tracker kept for writes holds a host write to a device-bias line of
       that bank, and its self-snoop queues in arrival order behind port
       requests to the same line that wait for a tracker. The write-back
       finds no host-memory tracker, and nothing retires.
     - High
     - A host self-snoop passes parked port requests to its line that hold no
       tracker (rule BI-E-08), narrowed by row 10 of the second review.
     - Not model-checked, because the bank-pipeline model has no
       self-snoops. Top-level test ``top_self_snoop_behind_port_requests`` in
       both builds, host accesses to a line whose port reads wait for a
       tracker of a bank whose trackers all wait on slow fills. The stress
       test of row 8, ``top_stress_host_bias_ownership_large``.

No row keeps a planned part. Rows 14 and 16 are also shown by the
host-port model and row 17 by the bank-pipeline model under ``make model``.

Review of the changed architecture
----------------------------------

The architecture that came out of the first review (the receive pool, the
bias bit in the tag word, host reads that are never held, replays from the
data correct stage and self-snoops that pass parked requests) was reviewed
again in the same way. Each fix below is stated as a rule in the interface
specification or in the microarchitecture notes. Rows 15 to 21 did not come
from a review pass. They are failing cases that the protocol models or their
decisions settled, kept here so that every case has a row, and each fix is a
numbered rule in the interface specification. A test named here runs in
make test, and a part marked planned says what is still missing.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A device-bias M line of page X was evicted earlier by a miss to
       another page, and its HBM write is slow. A flip of X to host bias
       finds the line invalid, Flush ends, and after Switch a host read of
       the line reads stale HBM data, or a host partial write is later
       overwritten by the victim's full-line write.
     - High
     - Flush ends only when no victim entry of the page exists, whichever
       operation made it. The victim buffer compares the page against every
       entry (rule BI-T-02).
     - Top-level test ``top_flip_to_host_prior_victim`` in both builds, with
       the victim's HBM write acknowledged after 3,000 cycles
   * - 2
     - In Switch the bias-cache entry of the flipping word holds the new bit
       before the table write is acknowledged. A miss to another word can
       replace the entry, or an uncorrectable error can drop it, and the
       re-read of the word is not ordered against the outstanding write by
       AXI, so it can bring back the old bit.
     - High
     - The entry is pinned from the bit change until the write response, and
       a lookup that would replace it waits. No table read of a word is sent
       while a write of it is outstanding, a read of the word in flight at
       the bit change is discarded, and a pinned entry with an uncorrectable
       error is rebuilt from the flip sequencer's copy (rules BI-T-05,
       BI-E-09 and BI-X-05).
     - Top-level tests ``top_flip_bias_entry_pinned_large`` and
       ``top_flip_bias_entry_pinned_small``, with lookups of the word's other
       pages, an uncorrectable error in every bias-cache row and HBM write
       latency of 1,500 cycles. A conflicting word's miss:
       ``link_bias_large`` and ``link_bias_small``.
   * - 3
     - A read hits an E line, and a full-line write from the same port to
       the line takes its lock one cycle later. The read then finds an
       uncorrectable error in the clean line and replays, and comes back
       with the write's data. The poison mark of a dirty line is a tag write
       that such a younger write can also overtake.
     - High
     - Stage 4 compares against the lines in the two data stages, and a
       younger operation that would change such a line parks or replays
       until the correct stage has passed. A replaying reader re-enters ahead
       of younger operations to its line, and the poison mark is written
       before any of them (rule HP-X-10).
     - Bank-pipeline model under ``make model`` (passes, case model-05). Bank
       tests ``bank-replay-younger-write-large`` and
       ``bank-replay-younger-write-small`` on E and M lines. Case model-05 at
       the top level: test ``top_model_case_05`` in both builds.
   * - 4
     - A snoop parks on the write lock of a partial write hit. The write
       finds an uncorrectable error in the clean line, drops its lock and
       replays as a miss. The snoop was waiting for a write pass that never
       comes, so it is never answered.
     - High
     - Every release of a tracker, an abandoned lock included, wakes the
       snoops parked on it (rule HP-T-10).
     - Bank tests ``bank-snoop-dropped-lock-large`` and
       ``bank-snoop-dropped-lock-small``, every snoop behind a dropped write
       lock answered. ``bank-snoop-parked-lock-drop-large`` and
       ``-small`` try 60 timings for a snoop parked on the lock before the
       drop and never reach it: taking the lock replays every younger
       operation of the set, and the write finds its error two cycles later.
       We hold the case unreachable on that argument, and the two tests are
       listed as known failures.
   * - 5
     - A snoop of a page line arrives after the flip's RdOwnNoData for the
       line has received GO-E. The snoop waits for an install, but a flip
       tracker installs nothing, so the snoop is never answered.
     - High
     - A flip tracker stops matching lookups when its GO arrives, and the
       snoop is answered from the cache, RspIHitI after Flush (rules HP-T-11,
       HP-E-12 and HP-L-08).
     - Top-level test ``top_snoop_flip_tracker_go`` in both builds
   * - 6
     - A burst accepted before Hold is still being split when Hold comes,
       and its remaining lines of the page have no slot yet. The Drain
       snapshot does not see them, so they are looked up after Flush under
       the old bias, or the burst changes bias part-way without anyone
       planning for it.
     - High
     - Hold is applied per line at the split stage. The unissued lines of the
       page are held like new requests and performed under the new bias
       after Switch, which is correct because a burst over several lines is
       not atomic. This is simpler than letting Drain wait for the burst,
       and does not make Drain depend on the port's free slots (rules
       BI-E-01 and BI-T-06).
     - Top-level test ``top_flip_drain_split_burst`` in both builds, with a
       16-line burst that ends on the page's last line
   * - 7
     - The poison bit of a line RAM entry was kept in three voted copies. A
       double-bit upset in them outvotes the one good copy, and a poisoned
       line leaves unmarked.
     - High
     - Poison is the 65th data bit of granule 0's SECDED code (8 check bits
       still), in every line RAM outside the data array that has no byte
       mask. In the write line buffer and the host memory line buffer it
       shares the SECDED code of the byte mask. A double-bit error poisons
       the line.
     - Receive pool, victim data and reorder buffer: ``link_credits_*``,
       ``link_victim_*`` and ``ingress_ecc_*`` flip the poison bit alone and
       with a bit of granule 0, and ``lib_secded`` checks every single and
       double error of the entry. Write line buffer: ``ingress_ecc_*`` flips
       the poison bit alone and two mask bits. Host memory line buffer:
       ``hostmem-lb-flips-*`` flips the poison bit alone and with a mask bit.
       Snoop data buffer: ``snoop_engine_*`` flips it alone, with a bit of
       granule 0 and with a bit of another granule. Top-level test
       ``top_line_ram_poison_upsets`` in both builds.
   * - 8
     - The host memory engine holds a host write until it is performed and a
       read's line until the host takes the completion, and the snoop engine
       holds forwarded data until a D2H data credit arrives. None of these
       buffers was listed among the memories or protected, so an upset there
       changes data or drops poison silently.
     - High
     - Both are listed as line RAMs (host memory line buffer, 64 x 649 large;
       snoop data buffer, 32 x 577 large) and protected like the write line
       buffer.
     - Top-level tests ``top_buffer_upsets_host_memory_snoop_large`` and
       ``top_buffer_upsets_host_memory_snoop_small``, one and two flipped
       bits in every row of both RAMs while the host holds ready and D2H
       data credits low. Unit tests
       ``hostmem-lb-flips-*`` and ``snoop_engine_*`` flip single and double
       errors in each RAM.
   * - 9
     - A line write enters its bank before its W beats are complete and
       takes a lock and a line buffer. The master holds the remaining W
       beats until a read returns, and that read needs the lock or the
       last free line buffer, so neither moves.
     - High
     - A line write is issued to its bank only when all its bytes are in the
       write line buffer.
     - Top-level test ``top_write_slow_wdata`` in both builds, W beats held
       back 600 cycles while reads of the same and other lines run
   * - 10
     - A port request is parked on a line, and the host streams writes to
       the device-bias line over the host memory port. Each self-snoop
       passes the parked request and takes the line's lock, so the port
       request can wait without limit.
     - High
     - A self-snoop passes a parked port request only while that request
       waits for a free tracker of its bank, never while it waits behind
       another operation on the line (rule BI-E-10). A limit of one pass per
       request, as proposed, brings back the deadlock of row 19 of the first
       review once the host-memory trackers kept for writes all hold writes
       queued behind requests that were already passed.
     - Not model-checked, because the bank-pipeline model has no
       self-snoops. Bank tests ``bank-self-snoop-stream-large`` and
       ``bank-self-snoop-stream-small``, a read parked behind a write lock
       and eight host writes of its line, ``bank-self-snoop-parked-large``
       and ``-small``, a parked self-snoop passing a read that waits for a
       tracker, and top-level test
       ``top_self_snoop_behind_port_requests`` in both builds
   * - 11
     - Drain waited for the snapshotted slots to free. A read slot frees
       only when its data leaves on R, so a port that holds RREADY low holds
       up the flip and, through the held requests, every other port with a
       request to the page.
     - Medium
     - Drain waits until each snapshotted operation is performed (data in
       the reorder buffer, or the write pass done), not until its slot frees
       (rule BI-T-06).
     - Top-level test ``top_flip_drain_r_stall`` in both builds, one port
       with RREADY low while another port waits on the page
   * - 12
     - Every receive pool entry holds data that waits for its GO. A host
       that keeps its H2D channels in one queue puts those GOs behind data
       for which it has no data credit, and the pool never drains.
     - High
     - A host duty that an H2D response never waits for H2D data credits
       (rule HP-E-24).
     - Host link model option with one H2D queue, flagged by the model in
       ``top_h2d_one_queue_flagged``, and top-level test
       ``top_h2d_pool_full_before_go``, both in both builds
   * - 13
     - A RdCurr tracker that holds GO-I installs nothing, yet the snoop
       engine parked snoops on any tracker with GO and no install. The snoop
       waits for an install that never comes.
     - Medium
     - A snoop parks only on a tracker that holds GO-S, GO-E or GO-M and
       will install its line (rules HP-E-12 and HP-L-08).
     - Bank tests ``bank-snoop-no-go-large`` and ``bank-snoop-no-go-small``,
       each snoop kind after a RdCurr's GO-I answered RspIHitI without a
       wait
   * - 14
     - Reads of one missing line that wait and hit after the install were
       said to return the same line as the merged reads. A host write whose
       self-snoop passes them is ordered in between, so they can return
       newer data.
     - Low
     - The order table says that the waiting reads return the line with
       every write ordered between.
     - Top-level test ``top_self_snoop_between_merged_reads`` in both builds

   * - 15
     - In a host-to-device flip, a host read of the page looked up under host
       bias still waits for HBM when Switch releases a held device write of
       the line. The write completes under device bias, and the read then
       returns data older than that write, an order that the reference model
       cannot follow.
     - High
     - Switch releases the held device requests only after every host read
       of the page looked up under the old bit has completed (rule BI-T-04).
     - Host-port model under ``make model`` (passes, case model-04). Top-level
       tests ``top_flip_to_device_host_reads_large`` and
       ``top_flip_to_device_host_reads_small``.
   * - 16
     - The host sends GO-M for a RdOwn and then a snoop of the line, and the
       link delivers the snoop first. The device answers RspIHitI from its
       old state and then installs the line in M, while the host reads stale
       memory.
     - High
     - The host and the link never deliver a snoop of a line ahead of an H2D
       response sent earlier for that line (rule HP-E-26). The device side
       is unchanged (rule HP-E-14).
     - Host-port model under ``make model`` (passes, and a variant without
       the rule fails, case model-01). The host link model holds each snoop
       behind the earlier responses of its line, and ``link_credits_large``
       and ``link_credits_small`` check that snoops and responses reach
       their owners in the cycle after the host sends them. The host link
       model flags a snoop that reaches the device ahead of an earlier
       response of its line. ``top_snoop_overtakes_go_flagged`` shows the
       flag under a testbench fault, and
       ``top_snoops_behind_delayed_responses`` keeps the check quiet with
       snoops held behind delayed responses, both in both builds.
   * - 17
     - A read miss of a host-bias device line receives GO-E for its
       RdOwnNoData, and a snoop of the line arrives while the HBM read is in
       flight. Answered from the cache, the snoop returns RspIHitI and the
       host records the line as not held, and the device then installs E.
       Both sides treat the line as their own, and a host write over the host
       memory port leaves the device copy stale.
     - High
     - A RdOwnNoData tracker that holds GO-E parks snoops until its install,
       like a tracker that waits for host data. A RdCurr tracker parks none
       (rules HP-E-11, HP-E-12 and HP-L-08).
     - Host-port model under ``make model`` passes with the rule, and no
       variant without it was run. Top-level test
       ``top_snoop_rdownnodata_hbm_read`` in both builds, the snoop during a
       300-cycle HBM read
   * - 18
     - A snoop takes the data of a dirty victim that waits for its
       write-pull, and the host then answers the DirtyEvict with WritePull.
       The victim sends the line a second time, and the host writes stale
       data over any write it has made to the line since.
     - High
     - After RspIFwdM the entry holds no ownership and the host answers
       WritePullDrop. SnpCur is answered RspVFwdV, leaves the entry as it
       is, and the host answers WritePull. A WritePull after a forwarding
       snoop, or a WritePullDrop without one, is a protocol error (rules
       HP-T-05 and HP-E-22).
     - Host-port model under ``make model`` (passes, and reaches the cover
       point of a snoop served from a dirty victim). Top-level tests
       ``top_snoop_dirty_victim``, ``top_snoop_dirty_victim_poisoned`` and
       ``top_snoop_dirty_victim_host_bias`` in both builds.
   * - 19
     - An E line leaves with CleanEvict, and a snoop of the line crosses the
       notice. The device answers RspIHitI and the host records the line as
       not held. A home that checks its record before answering the
       CleanEvict finds no copy and never sends GO-I, so the notice never
       retires and the line cannot be requested again.
     - High
     - A snoop of a line held only by a clean-evict notice is answered
       RspIHitI and leaves the notice, and the host answers CleanEvict with
       GO-I whatever its record shows (rules HP-E-10 and HP-E-27).
     - Host-port model under ``make model`` passes with the rule, and no
       variant without it was run. Top-level tests
       ``top_snoop_clean_evict_notice_large`` and
       ``top_snoop_clean_evict_notice_small``.
   * - 20
     - After a flip to device bias the host still records the device as
       holding a line of the page in E. The device drops the line silently
       under device bias, the page flips back to host bias, and a device
       miss sends RdOwnNoData. A home that refuses a request from a recorded
       owner never answers it.
     - High
     - The host answers RdOwnNoData with GO-E whatever its record shows
       (rule HP-E-27).
     - Host-port model under ``make model`` passes with the rule, and no
       variant without it was run. Top-level test
       ``top_flip_round_trip_rdownnodata`` in both builds
   * - 21
     - A partial write to an S line of a host-bias device page sends
       RdOwnNoData. A snoop ahead of the GO invalidates the S copy, and the
       host writes the line over the host memory port before it sends GO-E.
       A tracker that merges the write into its S copy installs M over stale
       data, and the host's write is lost.
     - High
     - The write is merged into HBM data read after the GO-E, or needs no
       read when it covers the line, and the S copy is never reused (rule
       HP-L-09).
     - Host-port model under ``make model`` passes with the rule, and no
       variant without it was run. Top-level test
       ``top_partial_write_s_line_host_bias`` in both builds

No row keeps a planned part. Row 4 rests on the argument given in its row,
since its case is never reached in simulation. Row 3 is shown by the
bank-pipeline model, and rows 15 to 21 pass the host-port model, under
``make model``.

Review of the wait-buffer insert and port admission
---------------------------------------------------

The delayed park insert and the bounded port admission with retries were
reviewed in the same way, from the microarchitecture notes and the
interface specification. Rows 1, 3, 4 and 5 changed the admission rules,
which the microarchitecture notes now state. Row 2 did not hold, for the
reason given in its row. The admission is planned and is not in the RTL,
because it needs the port side and because the fix of row 1 is not
complete. The bank tests named in rows 1, 3, 4 and 5 are planned with it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The port orders a read behind the issue of an older write of its
       line and relies on the path to the bank keeping that order. A write
       miss W1 is retried at stage 5 in cycle *c*, a park entry frees in *c*,
       and the read R2 of the same port and line reaches stage 5 in *c* + 1,
       parks and fills from memory. W1 is performed later, and R2 has not
       seen it. Two reads of one port are reordered the same way.
     - High
     - Each port stamps its line operations with a one-bit epoch per bank,
       and a retry answer gives the port the bank's current bit. The bit
       flips on the first retry of a port, on a retry of its recorded
       operation, and when that operation passes after others were retried
       behind it. Operations with the old epoch were issued before the port
       saw the retry and are retried too, hits included. The port issues
       retried operations again in the order of their answers, ahead of the
       operations it has not issued. A record of the first retried
       operation alone fails the test in the next column, because an
       operation retried behind the recorded one can be passed once the
       recorded one comes back.
     - Bank tests ``bank-retry-order-large`` and ``bank-retry-order-small``,
       write-read, read-read and write-write pairs of one port one to three
       cycles apart with the park entries full and trackers freeing, checked
       for the final order of every pair. Assertions ``pass_stale_a`` and
       ``pass_out_of_turn_a``. Planned, and open: on bank code with the
       epochs the test still found a read performed ahead of the older write
       of its port, as the microarchitecture notes describe.
   * - 2
     - A read parks at stage 5 on tracker T in cycle *c*, and T frees in *c*
       or *c* + 1, while the read is in the park register. The release finds
       no entry waiting on T, and the read waits forever.
     - None
     - Not a fault. Wake conditions are levels, not events: every cycle each
       parked entry samples whether its tracker is busy, its grant is up or
       its victim entry still shows the line. An entry written in the insert
       cycle samples its condition in the next cycle and wakes then. A
       tracker that was freed and taken again for another line only costs a
       stale wait until it frees once more.
     - Bank test ``bank-install-race-large`` and ``bank-install-race-small``
       (a request one cycle after its line's install, by sweeping the
       delay), and ``bank-park-order-large`` and ``bank-park-order-small``
       (trains parked on a fill tracker that frees while they park).
   * - 3
     - The head of the retry queue leaves when any operation of its port
       passes stage 5, such as a younger hit that was already in flight.
       The freed park entry goes to another port's stream of misses, and the
       retried miss of the head port is retried again for as long as the
       other port keeps sending misses.
     - Medium
     - The head leaves only when its recorded operation passes stage 5, and
       every other operation of that port is retried until then (row 1). A
       free park entry is kept for the head while the queue is not empty.
     - Bank tests ``bank-retry-fair-large`` and ``bank-retry-fair-small``,
       one miss of a port among its hits while another port streams misses,
       completed within 3,000 cycles. Assertion ``pass_out_of_turn_a``.
   * - 4
     - Only operations waiting for a free tracker or a grant were bounded.
       Writes to five missing lines, each one cycle behind its read, park
       behind the fill trackers for a host round trip, and with the bounded
       entries full they take the rest of the port entries, so a hit of a
       third port waits for the first fill.
     - Medium
     - Every port operation that parks at stage 5 counts against the bound
       of 8, whatever it waits for.
     - Bank tests ``bank-retry-hits-large`` and ``bank-retry-hits-small``,
       every GO held with the trackers and park entries full and writes
       parked behind the fills, where every hit of another port completes.
       Assertion ``port_parks_bound_a``.
   * - 5
     - Freed trackers were kept from new misses only. A stream of write
       hits to M lines takes each freed tracker as a lock one stage ahead of
       the released miss, which parks again for as long as the writes come.
     - Medium
     - While a port operation is parked for a free tracker, no new port
       operation takes one. It parks or is retried instead.
     - Bank tests ``bank-retry-fair-large`` and ``bank-retry-fair-small``,
       where a stream of full-line write hits runs beside the misses.
       Assertion ``tracker_taken_past_waiter_a``.

The review also asked when a write gives back the response slot it now
reserves. It gives it back at stage 5 unless it is retried, as a read that
does not use the data stages does, so write misses hold no slot across the
host round trip.

Review of the per-bank port queues
----------------------------------

The per-bank queues of each port in the crossbar, the registered AR fields
and the early R path were reviewed as a change of the architecture, from
the requirements, the interface specification and the microarchitecture
notes. The fixes are stated in the notes (Port ingress, Bank queues).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A port's list for a bank holds one node, which moves to the FIFO in
       the cycle the port's next operation for that bank joins the list. If
       the join writes the link of the leaving node and the refill takes
       the new head from the old link, the new node is lost and its ID
       hangs.
     - Medium
     - The queue already handled it, and the notes did not say so. When the
       only node leaves as another joins, the joining node becomes head and
       tail and no link is written.
     - ``ingress_one_bank_large`` and ``_small`` (one port streams reads and
       writes to one bank whose ready is low half the time, every burst
       completes), and assertions that a node never joins twice and that
       every node that leaves was queued.
   * - 2
     - With one burst register, ARREADY either waits for the register to
       empty, so back-to-back one-line bursts are taken at one every two
       cycles, or depends on the issue of the same cycle, which brings back
       a path from the ordering checks to the AXI pins.
     - Low
     - A second burst register behind the first. ARREADY is its empty flag,
       and a burst moves up in the cycle the first issues its last line.
       Each register keeps its own older write bursts and span for the
       ordering checks.
     - ``ingress_ar_rate_large`` and ``_small`` (48 one-line bursts take 48
       AR handshakes and 48 line operations in 48 cycles).
   * - 3
     - The node fields (line, ID and two flags over 96 nodes) are 4,320 bits
       large and 4,512 small, past the 4,096 bits above which an array goes
       through the RAM wrappers.
     - Low
     - The bank bits come from the queue and the port from the instance,
       and one flag serves as allocate for a read and partial for a write.
       The fields sit in one array per slot kind, 2,816 and 1,408 bits large
       and 2,944 and 1,472 small, and so do the links. We kept flops rather
       than a RAM because the refill selects a node in the cycle it is
       chosen.
     - The declarations of the crossbar queue, which lint reads for both
       builds. No flop count of the crossbar alone was taken.

No row keeps a planned part. The review also asked to see the early R path
in the synthesis report before the change lands. It was timed only with the
ingress and the crossbar synthesized alone, whose port budgets stand in for
the bank's response register and the R register, and not yet in a run of
``make synth``.

Review of the second timing round
---------------------------------

The second round of timing changes (the wait buffer's leave from
registers stored a cycle early, the reorder buffer's pick by ID from ready
flags worked out a cycle ahead, the host memory engine's one-hot selects,
registered window base and allocator outcome, and the bias unit's answer
selects) was given, with the requirements and the interface specification,
to a reviewer who had no part in it. The reviewer worked these cases
through the RTL and the notes, and ran the unit tests named below with
assertions on:

- a leave and an insert in one cycle, which cannot meet because one stage-5
  operation either frees or parks, and a leave in the park cycle, which
  still takes the leaving entry's own predecessor;
- a replaying reader placed from the line-order sets while an older
  replayed reader frees, and while a passed self-snoop leaves in front of a
  follower;
- an ID pushed in the cycle its last line is picked, a bypass pick beside a
  main pick, a fill in the pick cycle, and a freed slot opened again;
- the one-hot selects with no request, the reordered completion count, the
  prepared allocator picks, the page-number subtraction (against plain
  modular subtraction on 20,000 random pairs) and the one-cycle-late
  window base, which the specification makes harmless because the window
  never changes with an access in flight;
- the per-waiter bias bit and the flip's fetch word while its waiter waits.

No case failed, so the round adds no row. Bank tests ``random`` and
``random-mix`` (small build, seeds 11 to 16), the park and self-snoop bank
tests of both builds, the ingress ``rob_order``, ``id_order``, ``reset``,
``random`` and ``hold`` tests, the host memory ``window``, ``random``,
``reset``, ``limits``, ``backpressure``, ``order`` and ``pair`` tests and
``link_bias_small`` (seeds 1 and 7) passed. Two cases were left open and
are listed as weaknesses in the README:

- No test lands a passed self-snoop's leave in the same cycle as a reader's
  replay from the data stages. A test written for it never reached the
  case, because the self-snoop did not pass while every port tracker was
  held, and it was not kept.
- When a younger entry frees at stage 5 in the cycle a reader replays, the
  entry behind it loses its link and is left as a head with the reader in
  its line-order set, so it might be released ahead of the reader. This
  behaviour predates the round, and rows 3 and 8 below show that the case
  is not reachable.

The rows below are failing cases found after the round, in the park and
self-snoop bank tests and in the open cases above. Row 1 changed rule
BI-E-10 of the interface specification, and the microarchitecture notes give
the new pass (Self-snoop pass). Rows 4 to 6 came from the tracker and bank
proofs and from the progress bound of HP-T-08. Row 9 came from a top-level
run with a host that holds its answers while its own host memory accesses
are open. Row 10 came from a directed case of the ordering rules for reads
of one missing host memory line.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Every port tracker of a bank waits for GO. A port read of a
       device-bias line parks for a free tracker, a second read of the line
       parks behind it, and the host reads the line. The old BI-E-10 let the
       self-snoop pass only requests that wait for a free tracker
       themselves, so it waited behind the second read. A host that holds
       its GOs until its own host memory accesses complete then never
       answers, and the block hangs. The message model finds this trace in
       six steps.
     - High
     - A self-snoop waits only for an operation that holds a tracker, a
       lock or a victim entry of its line. Once the oldest parked request of
       the line waits for a free tracker and none is in flight, the
       self-snoop passes every parked request of the line, and the passed
       requests see it (a passed read returns a host write's data). The
       wait buffer's stage-3 pass test and its pass test for a parked
       self-snoop look at the oldest entry of the line instead of every
       entry. Assertions ``pass_order_a`` and ``pass_two_heads_a``.
     - Bank tests ``bank-park-leave-same-cycle``, ``bank-park-leave-two``
       and ``bank-park-leave-two-write`` of both builds, where a port read
       parks behind the waiting read in the self-snoop's cycle or before
       it, and the reference model gives the reads that a self-snoop write
       passes the write's data. The host-port model with parked requests
       under ``make model``.
   * - 2
     - ``bank-park-leave-two``: of two self-snoops of one line queued in
       one cycle, one never answered while the trackers were held. The host
       memory engine sends one access of a line at a time, so the second
       self-snoop reached the bank about 7 cycles after the first had
       completed. At offsets 0 to 7 the port requests of the line had
       parked behind the waiting read by then, and the old rule held the
       self-snoop behind them. Nothing was lost.
     - High
     - The rule of row 1. The test's description now says when the second
       self-snoop is sent.
     - Bank tests ``bank-park-leave-two`` and ``bank-park-leave-two-write``
       of both builds.
   * - 3
     - A younger entry frees at stage 5 in the cycle a reader replays from
       the data stages into a new entry, and the entry behind it is left as
       a head with the reader in its line-order set.
     - None
     - Not reachable. A reader that replays into a new entry passed stage 5
       with no live entry of its line, so every other entry of the line
       parked after it, and no such entry reaches stage 5 again within the
       two cycles to the replay. The reasoning is in the microarchitecture
       notes (Wait-buffer leave and replay order), and row 8 proves it.
     - Assertion ``replay_beside_younger_free_a`` in every bank and
       top-level test. Bank tests ``bank-park-replay-younger-large`` and
       ``bank-park-replay-younger-small``, two replaying readers with a
       write and a read of the line 0 to 10 cycles behind, where the
       readers return the line as it was before the write. ``replay-wait``
       (row 8).
   * - 4
     - A bank sent the release pulses of freed trackers by fixed priority.
       While trackers 0 and 1 took turns to free, a higher-numbered tracker
       that had freed waited for its pulse without bound, and a snoop
       parked on it waited with it (a 12-step trace at four trackers).
     - High
     - The pulse is picked round robin over the pending pulses, with the
       priority moved past every pulse sent, so each goes out within the
       tracker count of cycles of its free (rule HP-T-10).
     - ``tracker-release`` proves the bound by induction at four trackers.
       Assertion ``release_bound_a`` in the tracker slice at 32 trackers,
       in the bank tests and the top-level tests.
   * - 5
     - The 64-cycle bound of HP-T-08 on the answer of a snoop that waits
       for an install or a write was neither proved nor checked with the
       real banks in the large build, where the bound modules are left out.
     - Medium
     - Partly fixed. The bound is asserted in the snoop engine itself. Each
       woken snoop counts the cycles with both D2H credits from its release
       pulse to its last message, which must stay below 64. The pulse comes
       up to 33 cycles after the install, so the bound from the install is
       not checked in full. Held to 31 cycles from the pulse, the count was
       exceeded in ``top_snoops_behind_delayed_responses_small`` (56 cycles
       at most, 51 in the large build). No proof was attempted again, because the progress
       property did not close by induction and is too deep for a bounded
       run.
     - Assertion ``hp_t_08_wake_bound_a`` in every top-level test of both
       builds, and ``release_bound_a`` in the tracker slice. The engine
       prints the largest count of each run.
   * - 6
     - A snoop parks on the write lock of a partial write hit, and the write
       drops the lock after a data error (the case of row 4 of the first
       review). The bank tests never reached it and the bank check was
       bounded at depth 20. A tie of the old-line read to its lock, left out
       of an attempt at induction, had failed in a bounded run.
     - Medium
     - No change to the design. The failed tie came from the check, whose
       free inputs gave a lock HBM data and write data it had not asked
       for, so the lock issued its pass before the drop and the pass later
       freed the tracker's next owner. With line data given only when asked
       for, the case is proved unreachable: taking the lock replays its set
       in stages 1 to 4, and the drop comes two cycles later.
     - ``lockdrop-prove`` (induction, depth 3, one bank at four trackers).
       ``bank-snoop-parked-lock-drop-large`` and ``-small``, which asked for
       the case, now check at full size that no snoop parks on the lock
       before its drop, beside every answer, in 60 timings each.
   * - 7
     - Every way of a set is reserved by host-memory misses whose GO the
       host holds. A port read of a device-bias line of the set parks on a
       tracker of another line (then ``WAIT_TRACKER``), and the host reads
       the line. The self-snoop counted only a wait for a free tracker as
       one it may pass, so it waited behind the read and the host never
       released the GOs. Clean-evict notices whose GO-I is held
       (``WAIT_NOTICE_GRANT``), dirty victims whose write-pull is held
       (``WAIT_DIRTY_GRANT``) and line buffers (``WAIT_LINE_BUFFER``) held
       the self-snoop in the same way.
     - High
     - A miss that waits for a way now parks with its own reason
       (``WAIT_WAY``), and every wait for a bank resource that no operation
       of the line holds lets the self-snoop pass (a free tracker, a way, a
       victim grant or a line buffer). A wait on the tracker, lock or
       victim entry of the line still holds it. BI-E-10 states the rule.
       Each wait-buffer entry keeps the class of its reason in a register.
       Assertions ``self_snoop_bank_wait_a``, ``bank_wait_reason_a`` and
       ``pass_withheld_a``.
     - Bank tests ``bank-hold-set-full``, ``bank-hold-notice-full`` and
       ``bank-hold-dirty-full`` of both builds, where the host holds its
       answers and every self-snoop answers 6 cycles after it is sent.
       ``top_self_snoop_order_parked_reads`` and
       ``top_self_snoop_order_back_to_back`` of both builds, which now pass.
       No test holds line buffers, because a miss takes its buffer only
       once its fill can be read.
   * - 8
     - Row 3 rested on an argument and on simulation. A reader that replays
       from the data stages into a new entry must never meet a stage-5 free
       of an entry of its line that is not a replayed reader. The check of
       one bank holds this to depth 12, but its own cover is first reached
       at step 16, so it does not reach the case, and its induction does
       not finish.
     - None
     - No change to the design. A second check proves the case by
       induction. It runs the full wait buffer under a model of the tag,
       stage-5 and data stages, and assumes the tag stages' predecessor
       rule: a new operation that goes on at stage 5 has no live entry of
       its line and none in the park register. The check of one bank holds
       that rule as an invariant to depth 12, and it is not proved.
     - ``replay-wait`` (induction, depth 3, 30 s) and ``replay-reach``
       (covers reached at step 14) in ``make formal``, with ``replay-bmc``
       (bounded, depth 12, one bank at four trackers). ``replay-prove``
       and ``replay-cover`` by hand.
   * - 9
     - Every port tracker of a bank waits for a GO that the host holds. A
       port write of a line finds a host write's lock at its stage-3
       lookup, the lock is released before stage 5, and stage 5 parks the
       write on the freed tracker (``WAIT_TRACKER``). A miss of another
       line takes the tracker two cycles later, and the entry, which woke
       only while its tracker index was idle, now waits for that miss. The
       same happens when the lock frees after the park and the index is
       taken again while the entry is awake but not yet offered. The host
       reads of the line park behind the write, whose wait counted as one
       on its own line, and the block hangs.
     - High
     - Stage 5 parks a port request on its looked-up tracker only while
       that tracker is busy on the request's line, and otherwise parks it
       on order alone to look again. The wake logic latches the end of a
       ``WAIT_TRACKER`` or ``WAIT_WAY`` wait from the stage-5 cycle on, and
       the entry stays awake until it parks again. The microarchitecture
       notes give the rule (Waits on a tracker).
     - Bank tests ``bank-wait-key-lookup`` and ``bank-wait-key-offer`` of
       both builds, which hang on the design without the fix and check
       that their case was reached.
   * - 10
     - A no-allocate read of a missing host memory line sends RdCurr, and
       an allocating read of the line reaches stage 5 while the RdCurr is
       outstanding. The read merged into the RdCurr tracker, returned its
       data, sent no RdShared and left the line uninstalled, so the next
       read missed again. The ordering rules have the allocating read wait
       for the RdCurr's tracker and then miss.
     - Medium
     - A RdCurr tracker takes merges of no-allocate reads only. The tracker
       gives one merge flag for any read, which a RdCurr tracker never
       raises, and one for no-allocate reads into a RdCurr, and stage 5
       parks an allocating read on the RdCurr tracker
       (``WAIT_TRACKER``). A no-allocate read behind a RdShared still
       merges and returns the installed line.
     - Bank tests ``bank-order-curr-alloc-large`` and ``-small``, the four
       pairings of allocating and no-allocate reads 1 to 30 cycles apart,
       checked against the reference model's merge rule.

Review of the self-snoop pass and the shared order list
-------------------------------------------------------

Two changes at the ports went to a reviewer who had no part in them: the
self-snoop pass of the revised BI-E-10 in the wait buffer, and the reorder
buffer's later head with the order list it now shares with the B channel.
The reviewer worked the cases through the RTL and the specification, and
built bench cases where a fault was suspected. Its one high-severity case,
a self-snoop held behind a request that waits for a way, a clean-evict
notice or a dirty victim entry, is row 7 of the table above. The other two
are below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The bank bench counted a self-snoop write's lock from the cycle it
       was sent, so a parked request that was rightly ordered ahead of a
       still-parked self-snoop and filled from HBM was reported as a read
       under the lock.
     - Low
     - Not changed. The hold tests did not trip the check. The message may
       be this false alarm where it was seen before, in
       ``bank-park-leave-two-write`` under the old rule.
     - Round 1 of the hold tests, with no lock error reported.
   * - 2
     - A passed host read and a passed device write. BI-E-08 says the host
       read never sees a device write that it passes. The host memory
       engine reads HBM after the self-snoop answers, and the device memory
       interface does not order that read behind a later write of the same
       line, so a passed write that is performed and evicted to HBM before
       the host read reaches HBM would be seen.
     - Open
     - Not built as a case and not fixed. Listed as a weakness in the
       README.
     - None yet.
   * - 3
     - In ``top_snoops_behind_delayed_responses_small`` a SnpData of bank 0
       got WAIT on tracker 7, whose install came 2 cycles before its
       release pulse. The woken snoop then waited 11 cycles in the snoop
       engine for its bank's issue queue, was answered RETRY (replayed
       behind an older action on its set), waited 20 cycles more, was
       answered RETRY again, and was still waiting 65 cycles after the
       pulse, so ``hp_t_08_wake_bound_a`` fired (simulation time 7,265).
       The issue pick was round robin over every snoop of the bank, new or
       woken, and each issue waits for one of the bank's two staging
       places, which a snoop that forwards data holds for about 12 cycles
       from issue until its line is in the data buffer. The woken snoop
       went behind up to four newer snoops of its bank each time. The
       release pulses were not late in this case.
     - High
     - A woken snoop keeps a flag until it is freed, and flagged entries go
       first at the bank issue pick, the response register and the data
       buffer read, round robin among themselves. The tracker slice marks
       the free of a tracker that held snoops (GO for an install, or a
       write lock) as urgent. Urgent and other pulses each have a
       round-robin pick, and the two kinds take turns while both wait, so
       every pulse is out within twice the tracker count of cycles. The
       wake bound now counts from the install or write: its count starts
       at 4, the longest lag of an urgent pulse, which the slice asserts.
     - The test and its large copy pass with ``hp_t_08_wake_bound_a``
       and ``urgent_lag_a``. ``tracker-release`` proves the new pulse
       bound at four trackers.

No case failed in the order list. The reviewer ran a random bench of the
order list alone against per-ID queues for about 14 million cycles (pops by
ID and by entry, a second pop, entry reuse one and two cycles after a pop,
and resets in mid-traffic), and two planted one-line faults were caught
within 20 cycles. That bench is not part of the project. The ingress tests
``rob_order``, ``b_order``, ``reset``, ``id_order`` and ``random`` pass in
both builds, and ``rob_order`` and ``b_order`` count each hazard (a refill
as the list empties, beside a bypassed line, and with the buffer full).

Review of the third timing round of the bank
--------------------------------------------

The third round registers the data array's error flags in the syndrome
stage, registers the stage-5 free of the wait buffer as masks that every
reader applies in the next cycle, writes the tag row in the cycle after
stage 5 decides it, and moves the trackers' line-buffer offer into the line
buffers. A reviewer who had no part in it worked the cases below through
the RTL and the microarchitecture notes (Pipeline rules, Wait-buffer
insert, Flow control), and wrote four directed bank tests for them
(``review2-tag-snoop-install``, ``review2-error-younger``,
``review2-wait-reuse`` and ``review2-line-buffer-last``), whose expected
values come from the bank reference model. The tests were run with
assertions on in both builds. No fault of the round was found, so the table
lists the cases and the test or argument for each.

``review2-wait-reuse`` fails in both builds and is listed as a known
failure. The bench reported an HBM read of a device-bias line while a
self-snoop holds its lock, which was the bench counting a self-snoop's lock
from its acceptance instead of its answer (fixed in the bench), and
self-snoop data that no order of the requests ahead of it gives, which
remains. The same errors come in the same order on the tree before the
round, so the round did not cause them. Whether the bank reference model's
order or the bank is wrong has not been analysed.

The review missed a fault of the delayed tag write. Once the round was
merged with the rest of the work, ``top_random_stall_mixed_seed41_large``
returned a port read of a device-bias line (0x1000532, read at cycle 1,227
behind a host write of the line, answered at cycle 1,419) with data that
neither the host write nor any earlier write gives. Building the merged
tree without each change in turn showed that the delayed tag write alone
brings the failure, and the tree without it passes the test. The cause was
not found in the time left, so the delayed tag write, the move of the
line-buffer offer that was built on it, and their tests
(``tag-write-read-next``, ``tag-write-back-to-back``,
``tag-write-full-set`` and ``review2-tag-snoop-install``) were taken out
again. Rows 1 to 4 below describe the withdrawn change. Their finding
"sound" did not hold.

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 50

   * - No.
     - Case
     - Result
     - Test or argument
   * - 1
     - A read of the set by stage 1 in the cycle stage 5 decides its tag
       write, and a read in the write cycle.
     - Sound
     - The read in the decision cycle is killed on its way to stage 2 by
       the replay that comes with every tag write
       (``write_without_replay_a``, replay set taken from stage 5). In the
       write cycle stage 1 holds and the arbiter picks nothing, and a held
       operation takes the replay too. ``tag-write-read-next``.
   * - 2
     - A second tag write decision for the same set in the next cycle
       (back-to-back installs, an install beside a snoop invalidate or a
       flush by way, a victim eviction beside an install).
     - Sound
     - Every operation of the set in stages 1 to 4 is killed by the first
       decision, so the next decision of the set comes from a read made at
       least two cycles after it. Writes of two sets in consecutive cycles
       hold stage 1 for both, and ``ram_write_set_a`` checks the address.
       ``tag-write-back-to-back``, ``tag-write-full-set`` and
       ``review2-tag-snoop-install`` (snoops and way flushes 0 to 47
       cycles after a miss into a full set of dirty lines).
   * - 3
     - A tag slot at stage 5 without a write, and a write without a slot.
     - Sound
     - An unused slot costs one cycle of stage 1. A write needs a slot
       without a replay (``write_without_slot_a``), and a predecessor kept
       by the slot logic is never dropped (``kept_pred_lost_a``).
   * - 4
     - Reset between a decision and its write.
     - Sound
     - The write enable and the slot flag are reset, and the initial sweep
       rewrites every row before the first read. ``reset`` resets the bank
       with operations outstanding.
   * - 5
     - The registered error flags, a younger read, write and snoop of a
       line 1 to 6 cycles behind a read that finds an uncorrectable
       granule, dirty and clean.
     - Sound
     - The flags are decoded from the syndrome that is registered beside
       them, with no enable on either register, so the correct stage sees
       the same flags in the same cycle as before. The replay decision is
       not moved. ``review2-error-younger`` and ``replay-younger-write``.
   * - 6
     - A stage-5 free read a cycle late by an insert, a replaying reader,
       the self-snoop pass test, the tail lookup and the wake, and an entry
       freed and taken again within two cycles.
     - Sound
     - Every reader takes ``valid``, ``flight``, ``tail`` and the line-order
       sets through the mask in the cycle after the free, and the stage-4
       predecessor takes the same cycle's free from stage 5 directly. An
       insert that named the freed entry in the free cycle keeps the link
       for one cycle only, and the freed entry is chosen again only after
       the masks apply (``insert_on_stage5_free_a``, ``write_on_free_a``).
       The park tests, and the assertions above in every bank test.
       ``review2-wait-reuse`` was written for this case and fails for the
       older reason given above.
   * - 7
     - The line-buffer offer with two takes in one cycle, a take beside a
       release, and the last free buffer.
     - Sound
     - The offer is worked out for each pair of takes from the busy flags
       with the cycle's releases, and ``offer_index_a``, ``offer_valid_a``
       and ``offer_spare_a`` compare it with the highest free buffer and
       the free count in every cycle of every bank test.
       ``line-buffer-offer`` counts two takes in one cycle. In
       ``review2-line-buffer-last`` 14 takes came beside a release and 53
       with two or fewer buffers free, but no two takes came in one cycle.

Failing cases of the snoop wake bound
-------------------------------------

Two failing cases came from the 64-cycle bound of HP-T-08 on a snoop that
waits for an install or a write. The first came from random port traffic at
the top level, the second from ``urgent_lag_a`` in the bank test
``random-mix`` of the large build (seed 1).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A snoop woken by the install of its line, in a set that port writes
       and fills keep busy, is issued to its bank seven times about 8
       cycles apart. Six times an older operation of its set acts at stage
       5 after the snoop's lookup, stage 5 answers RETRY and the engine
       issues it again behind newer work of the set. Its last message
       leaves more than 64 counted cycles after the install
       (``hp_t_08_wake_bound_a``), within 1,000 to 6,000 cycles in most
       seeds of both builds.
     - High
     - A snoop sent back for a replay is marked by its engine slot, and the
       bank arbiter picks a marked snoop only when no operation of its set
       is in stages 1 to 5 and no read or poison mark of its line is in
       flight, holding back new operations of the set until then, fix-ups
       excepted. An aged class may still go while the set drains, until
       the snoop has aged too. A marked snoop is then sent back again only
       for an error in its own tag row or for want of fix-up room
       (``snoop_set_replay_a``, ``snoop_into_busy_set_a``,
       ``stage_copy_a``). Unmarked snoops enter at once.
     - Bank test ``snoop-wake-busy-set`` of both builds, which failed
       before the fix (up to six RETRY answers to one woken snoop) and
       passes with at most one. ``snoop-parked-lock-drop``, whose snoops
       must enter in the cycle they are presented.
   * - 2
     - Four trackers that held snoops are freed by installs in four
       consecutive cycles while the plain pulse of a self-snoop lock
       waits. After the first urgent pulse the plain pulse takes its turn,
       and the urgent round robin, whose pointer has moved past the first
       tracker, picks the two newer urgent pulses ahead of the older one.
       That pulse leaves 5 cycles after its install, one more than the
       snoop engine's wake count takes, so the HP-T-08 count from the
       install can be one cycle short.
     - Medium
     - An urgent pulse passed over by a pick goes ahead of newer urgent
       pulses, and one passed over twice ahead of those. Urgent and plain
       pulses still take turns, so every pulse leaves within twice the
       tracker count (the tracker-release proof).
     - Bank test ``random-mix-large-s1``, which leaves the known-failure
       list (longest install to urgent pulse 3 cycles), and
       ``urgent_lag_a`` in every bank and top-level test.
   * - 3
     - A woken snoop in a busy set whose answer comes more than 64 cycles
       after its line's H2D data at the ports, while the count from the
       install holds. The install is not seen at the ports.
     - None
     - No change to the design. The top-level test checks the bound
       through ``hp_t_08_wake_bound_a``, which counts from the install,
       and reports the count from the data (76 cycles in the small build).
     - Top-level test ``snoop_wake_busy_set`` of both builds, which failed
       on the bound check before the fix above.

Failing cases of the register file and maintenance
--------------------------------------------------

Four failing cases came from directed cases at the ports: the first
transfer after a reset, and a window and a range that end at the top of
the address space.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An APB write with its setup phase in the first cycle after
       ``rst_ni`` rises completes OKAY while the register file is still
       held in its synchronized reset, and is lost. While ``rst_ni`` is
       low, PREADY follows PSEL and PENABLE. Software that programs the
       device memory window at once sends device memory traffic to the
       host.
     - High
     - The access is gated by the register file's synchronized reset, so
       PREADY stays low until the block leaves reset and the transfer then
       completes (``no_ready_in_reset_a``). The other ports' readies and
       credits were read and already wait for their units to leave reset.
     - Register unit test (resets of 1 to 12 cycles), top-level tests
       ``reset_edge_apb_held_low``, ``reset_edge_apb_write``,
       ``reset_edge_apb_read`` and ``reset_edge_devmem_window`` of both
       builds.
   * - 2
     - A device memory window that ends exactly at 2^48 matches no address,
       because its limit is kept modulo 2^36 pages and is 0. Its lines are
       read from the host with RdShared.
     - Medium
     - The limit is one bit wider and keeps a sum of exactly 2^48, and the
       window compares use it. A sum past the top still matches nothing.
     - Register and bias unit tests, top-level test
       ``devmem_window_at_top`` of both builds.
   * - 3
     - A maintenance range that ends exactly at 2^48 covers no line, for
       the same reason with the line limit.
     - Medium
     - As row 2, for the range limit and the maintenance cursors.
     - Maintenance unit test, top-level test ``maint_range_at_top`` of both
       builds.
   * - 4
     - In a whole-cache command the range cursor still steps, so its
       registered next row can be a cycle stale and ``row_next_current_a``
       fires, although the cursor is unused there.
     - Low
     - The range cursor holds still in a whole-cache command.
     - Maintenance unit test, top-level test ``maint_whole_after_range``
       (seed 7) of both builds.
