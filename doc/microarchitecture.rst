Microarchitecture
=================

Horntail-DCOH is a banked, set-associative write-back cache. Every operation
on a line passes through the tag pipeline of the line's bank, and that
pipeline is the one ordering point for the line. Misses, write locks, host
self-snoops and flip steps hold a tracker in the same bank, so a bank sees
every operation in flight on its lines with one local lookup. The whole block
runs on one 533 MHz clock with one asynchronous active-low reset.

The build is chosen by the top-level parameter ``BUILD``, which selects a
parameter set from the configuration package. No other file differs between
the builds.

=====================================  =====================  =====================
Parameter                              Large                  Small
=====================================  =====================  =====================
Sets, ways, banks                      1024, 16, 8            256, 8, 2
Sets per bank                          128                    128
Bank select                            addr[8:6]              addr[6]
Set in bank                            addr[15:9]             addr[13:7]
Tag                                    addr[47:16], 32 bits   addr[47:14], 34 bits
Host trackers (32 per bank)            256                    64
Host-memory trackers                   64                     16
Dirty victims, clean-evict notices     16, 16                 4, 4
Snoops in flight                       32                     16
Receive pool entries                   32                     16
Wait buffer, line buffers, per bank    16, 8                  16, 8
Accelerator ports, data width          4, 512 bits            2, 256 bits
Bias cache entries                     1024                   256
=====================================  =====================  =====================

Units
-----

=========================  =========  ==============================================
Unit                       Instances  Job
=========================  =========  ==============================================
Request ingress            Per port   AXI4 slave, bursts split into line operations,
                                      read reorder buffer, write line buffer, same-ID
                                      order, read-after-write hazards, poison and
                                      SLVERR
Port crossbar              One        Line requests to bank input queues, read data
                                      back to ports, write-data pulls from banks
Bank arbiter               Per bank   Picks the next operation for the tag pipeline
Tag pipeline               Per bank   Five stages, tag RAM, pseudo-LRU, tracker and
                                      victim lookups, wait buffer, line buffers
Tag ECC and containment    Per bank,  SECDED over the tag word, in-line correction
                           and one    and rewrite, fatal containment, patrol
                           scrubber   scrubber
Data array                 Per bank   Data RAM, (72,64) code per granule, two fixed
                                      stages, full-line reads and writes
Host trackers              32 per     Miss, upgrade, write lock, self-snoop and flip
                           bank       step, each a line lock
Snoop engine               One        Host snoops in, bank lookups, conflict
                                      parking, responses and snoop data
Victim buffer              One        Dirty victims, clean-evict notices,
                                      write-pull, HBM write-back, snoops served from
                                      the buffer
Bias unit                  One        Bias cache, table reads and writes, flip queue
                                      and flip sequencer
Host memory engine         One        Host memory port, host-memory trackers,
                                      per-line order, self-snoops, HBM access
Device memory interface    One        AXI4 master to HBM, client arbitration, ID
                                      mapping, poison
Host link interface        One        The six coherence channels, credits, D2H
                                      arbitration, receive pool, routing by tag
Error log                  One        Records, counters, interrupts
Registers and maintenance  One        APB4 register file, flush and invalidate
=========================  =========  ==============================================

Shared code sits in the configuration and type packages and in small library
modules: the two Hsiao codes, FIFOs, arbiters, the RAM wrappers and the
reset synchronizer.

Read path
---------

The ingress splits a burst into line operations and gives each read a
reorder-buffer slot. A line operation waits in the crossbar's queue of its
port and bank, then crosses the crossbar in its own registered cycle into a
two-entry input queue of its bank, which is bypassed when empty. The bank
arbiter picks it a cycle ahead, and the tag pipeline runs five stages:

1. Stage 1 register. The pick of the cycle before is held here, and the tag
   RAM address and enable are registered beside it, so the RAM pins see only
   flops.
2. SRAM read. The whole set is read, one SECDED word per way.
3. Syndrome. Syndromes for every way, the tracker, wait-buffer and victim
   lookups, and the device-memory test of every way.
4. Correct and compare. The raw tags are compared while the row is
   corrected, because a row with any error is rewritten and replayed at
   stage 5 and uses no compare result. The victim way is chosen in parallel
   from the raw state bits, the pseudo-LRU flops and the ways that trackers
   reserve.
5. Way select. Hit way, state action, pseudo-LRU update, tracker allocation
   and the tag row write.

The wait buffer's tail lookup is the last of the stage-3 lookups to settle,
because it compares the line with every entry. Its result (hit and tail
entry) goes straight into stage-4 flops, and the predecessor is selected from
them at the start of stage 4. What the leaves and inserts of the stage-3
cycle do to each entry as a tail is worked out in stage 3 from inputs that do
not depend on the lookup, and is registered beside it. The frees and the park
of that cycle come from stage 5 and are late too, so they are registered as
they come and applied to every entry at stage 4 before the tail selects.
Stage 4 then applies the events of its own cycle as before. The wait-buffer and tracker
lookups read their own copy of the stage-3 line address, so their wide
compares do not load the flops that feed the compares inside the tag
pipeline. The operation's own device-memory test is made at stage 2 and
carried in a flop, which is safe because the device-memory window must not
change while any access is in flight. None of this adds a cycle, and the
idle read hit stays at 12 cycles.

The data array follows with two stages, the SRAM read with the syndrome
and its error flags, then correction.
The line buffer that a data write takes its line from is
read at stage 4, from the state the buffer will have in stage 5 (writes of
that cycle included), so stage 5 only encodes the line on its way to the
RAM. Correction always takes its stage, so corrected and clean
data have the same latency. Stage 4 registers the array's enable for every
operation that may use the array, and its way for all but a tracker pass,
whose way comes from the tracker. Stage 5 then decides only whether the
array is written, and a read that it does not use is harmless. Read data
returns over the crossbar, bypasses the reorder buffer when it is the oldest
for its ID, and leaves on R. The
containment poison of a line is sampled with its first R beat and held for
the second beat in the small build, so both beats of a line agree.

A miss allocates a tracker at stage 5 and reserves the victim way. A dirty
victim moves into the victim buffer in the same pass, since the data stages
read it anyway. Each bank holds one victim-buffer entry granted in advance,
so stage 5 never has to ask across the die. The tracker sends its host
request, or reads HBM for a device-bias line. Host data lands in the receive
pool, and when the tracker has GO and data the line moves into one of the
bank's line buffers. An install pass then writes the tag row and the line and
delivers the data to the request that missed and to up to three merged
reads. Other requests to the line park in the wait buffer and replay in
order after the install. A RdCurr tracker installs nothing, so it takes
merges of no-allocate reads only. An allocating read of its line parks on
the tracker, and when the tracker has completed it misses and sends its
own RdShared.

The pseudo-LRU bits of a set are read at stage 3 and updated from stage 5,
and the victim choice skips the ways that trackers reserve. The update is
registered and written a cycle later, and a read of that set in the cycle
between takes the new bits. Misses to one set that overlap in the pipeline
therefore evict in no fixed order.

Write path
----------

Every data-array write is a full line taken from a line buffer. The ingress
issues a line write to its bank only when every W beat that falls in the
line is in the write line buffer. A write that entered its bank earlier
could hold a lock and a line buffer while waiting on the master, who may in
turn wait for a read that needs them. A write takes
a tracker in its lookup pass, as a lock on an E or M hit or as a miss. A
partial write hit also reads the old line into a line buffer in that pass,
so an uncorrectable error is known before anything is written. The tracker
pulls the write data from the port's write line buffer and merges it under
the byte mask, and a write pass writes the line and the tag state together.
On a write miss the fill and the write data are merged in the line buffer,
and the install pass performs the write. The port frees its write slot when
that pass completes, and sends B when every line of the burst is done.

A line whose beats carry any WUSER bit is reported once on the ingress
error output as a poisoned input (ESRC_WLB, with the line address), when the
line is complete in the write line buffer. The two visits of a WRAP burst to
its first line are two line writes and one event, sent with the second
visit. The
poison events have their own two-entry queue, and the write line buffer
takes no W beat while that queue could not hold one more event, so no event
is lost.

Port ingress
------------

The AR handshake only loads a read burst register, and the first line of
the burst is issued from that register in the next cycle. The pins reach the
burst start (the WRAP region mask and the revisit flag) and a copy of the
fields for the burst's span, so every ordering check starts from flops. The
cycle that the register costs is recovered on the way back: the read data of
an idle port goes into the R register straight from the crossbar's return
pick, in the cycle the bank presents it, and does not wait for the
crossbar's response register. Everything else that the ingress keeps is
updated a cycle or more behind the handshakes:

- There are two read burst registers. The first holds the line that is up,
  and the second holds a burst accepted behind it, which moves up when the
  first issues its last line. ARREADY is the second register's empty flag,
  so one-line bursts are taken and issued one a cycle.
- The successor of the line that is up is worked out from the register
  while the line is checked, and the issue strobe only selects it, so a held
  burst is no longer stepped twice in a cycle.
- Reads are never issued in their AR handshake cycle, so a write accepted in
  the same cycle is already in the write split or the write line buffer when
  the read is first checked. The same-cycle compare of the low page bits is
  dropped, and a write accepted with the read is still ordered first. Each
  burst register keeps its own set of older write bursts, and a write waits
  for either read burst that is older and can touch its line.
- A read's slot state (busy, line, plan and ID) is written a cycle after
  issue. In that cycle the write-after-read check compares the staged line
  as well, and the reorder slot of the next read is chosen a cycle ahead by
  a tree over the busy flops. The offered slot and the staged slot are also
  held one-hot, so no slot index is decoded in front of that tree. The busy
  bitmap on the port output shows the read from the second cycle after its
  issue on.
- The lines of every read burst (its span for the ordering checks) are known
  from the second cycle after its handshake. Until then a check against that
  burst compares only the page.
- The reorder buffer picks among IDs rather than slots. A round-robin
  arbiter over the 16 IDs reads one ready flag per ID, and the granted ID
  selects its head slot from registers per ID. The slot is registered, and
  the buffer is read from it in the next cycle, so the arbiter does not
  reach the buffer's address pins. The output queue behind the buffer holds
  four lines, two more than the lines between the pick and the queue, so one
  line per cycle leaves without R ready in the pick. The registered address
  costs a line that goes through the buffer one cycle on its way to R. The
  early R path does not use the buffer, and it takes a line only when no
  picked line is on its way to the queue, so R order per ID holds.
- The write line buffer keeps the head of its gather order in a register.
  The next four lines of its issue order are copied from the slot table
  into a small queue in the cycle after their open, and the issue head is
  read from that queue by the low bits of the issue pointer. The issue take
  then only steps the pointer and selects no data. The buffer row of the
  line being gathered is written with every W beat, and the line can be
  issued from the cycle after its last beat. A write completion reaches its
  burst's count a cycle late and the
  burst's done flag is registered, which delays B by two cycles.
- Reads and writes take turns for the line operation output. A write does
  not wait for the ordering checks of a read in the same cycle, only for its
  turn, and it goes ahead when the read failed its checks in the previous
  cycle. A read that has just become ready can lose one cycle to it.

The early R path works as follows. The crossbar gives each port its return
pick of the cycle beside the registered copy. When R is idle, no buffered
line is picked and the picked line heads its ID, its first beat is loaded
into the R register from the pick. The registered copy arrives a cycle
later with the same slot. It writes the buffer row, which is then dead, and
it frees the slot and pops the ID order. A line that misses the early path
goes through the buffer. We do not let the registered copy bypass as well,
because a stream of one ID would then alternate between the two paths and
leave at one line every other cycle.

The order list of the reorder buffer keeps the busy slots of each ID in
issue order. Every slot points back at the slot ahead of it, and a head bit
marks the oldest slot of each ID. A slot whose back pointer names a head is
second in its list, which is known from flops before the pick. When an ID is
picked, the granted ID alone selects its second slot as the new head, so no
slot index is encoded or compared on the way from the arbiter to the head
bits. The ready flag of each ID is worked out a cycle ahead for both
outcomes of the pick, the head staying or the second slot taking its place,
from the data flags and the fill of that cycle. Both outcomes are
registered, with a flop per ID that its head was picked, and that flop
chooses between them in the next cycle. The grant therefore ends at that
flop and never reaches the OR over the slots of an ID, which synthesis
otherwise merged with the grant's select of each slot. The slot of each
ready head is registered in the same way, so the picked slot is a select by
the grant among 16 pairs of registers. The fill's slot mask is decoded from
the crossbar's pick and registered, so it is a flop in the cycle of the
fill. This is exact because the crossbar loads its response register on
every pick. The next line of a picked ID can therefore be picked in the
following cycle, as before.

The pick is kept out of the list's empty test, which would otherwise close a
loop from the ready flags through the arbiter, the test, the next heads and
the OR over the slots of each ID back to the ready flags. Each ID keeps a
flag that its list holds a line, so a push reads from a flop whether it
starts a list. The next heads that feed the ready flags leave out the line
pushed in the cycle, which holds no data yet. A line pushed into a list
whose only line is picked in the same cycle joins without its head bit and
takes it one cycle later. In that cycle the ID has no head, so none of its
lines is picked or bypassed, and its ready flag is low. A register notes
every line pushed behind a tail, with that tail, and the line takes its head
bit in the next cycle if the tail is no longer a member. A popped slot is
pushed again two cycles later at the earliest, so the test is exact, and the
pick reaches no flop of the list but the head, member and occupancy bits.
The line's data comes back from its bank many cycles after the push, so the
later head costs no cycle at R. A pushed line whose list is emptied by a
bypassed line still becomes head at once, because the bypass pop comes from
a register.

The same list serves the B channel, with the pick naming its head one-hot by
entry instead of by ID. The look-ahead has to be right in these cases,
which ``ingress_rob_order`` counts and requires:

- an ID receives a new line in the cycle its only line is picked, and the
  new line becomes head one cycle later, which a testbench assertion checks,
- the same beside a bypassed line of another ID leaving its list,
- the same with every slot taken,
- the line behind the picked one is filled in the pick cycle,
- a pick of one ID and a bypassed line of another leave their lists
  together,
- the buffer is full, with lines of many IDs and of few IDs interleaved.

An assertion compares every ready flag with the flags of its head slot in
every cycle.

Bank queues
-----------

A port issues at most one line operation a cycle, and the crossbar always
takes it. Behind the port register the crossbar keeps, for each port, one
queue per bank, so a bank that holds its ready low stops only that port's
operations to that bank. Reads and writes of the port share the queues.

- A queue is a linked list with a two-entry FIFO at its head, and the bank
  arbiter of the crossbar sees only the FIFO heads.
- The nodes of a port's lists are its slots: reorder slot r is node r and
  write slot w is node 64 + w. A line operation holds its slot from issue
  until its data or completion is back, so a port has at most 96 operations
  queued and the lists never run out of nodes. Issue waits for a slot, never
  for a bank.
- A node keeps the ID, the line without its bank bits and one flag
  (allocate for a read, partial for a write) of its operation, written when
  it joins a list, in one array for read slots and one for write slots
  (2,816 and 1,408 bits large, 2,944 and 1,472 small). The port, the bank
  bits, the operation and the slot are rebuilt from the queue and the node
  index. The links are kept the same way, one array per slot kind.
- An operation whose queue is empty competes for its bank in the cycle it
  arrives, as the single path did. If it loses, it enters the FIFO. It joins
  the tail of the list when the list is not empty or the FIFO is full.
- One list head per port and cycle moves into its FIFO, chosen round robin
  among the banks whose FIFO has room by its registered count. A FIFO that
  sends and refills in one cycle keeps its bank fed every cycle. When the
  only node of a list moves to the FIFO in the cycle a new node joins, the
  new node becomes the head and tail, and no link is written.
- The bank arbiter picks among the ports' FIFO heads round robin and
  registers the winner, as before. The port register needs no ready, so the
  ingress drops its spare register.
- A response that loses its port's return arbitration waits in a register
  of its bank and port, and the bank can answer another port in the next
  cycle. Without it a saturated port holds the response register of every
  bank it reads from, and the other ports' lines behind those registers
  fill their reorder buffers (streaming reads of four ports fell to 0.6
  beats a cycle per port in ``ingress_latency_large``).

A bank that could refuse a port request and ask for it again (a retry
answer) would need more from the port than these queues give. The port
cannot see which of its operations are still between the queue and the
bank's stage 5 when a retry answer arrives, so an operation that was never
sent can pass an older one that is about to be refused, and two writes of
one line would then be performed out of order. Such an admission change
needs the port to learn when each operation has passed stage 5, or to drain
its operations in flight to that bank before it sends new ones after a
retry. Nothing of it is built.

Order is kept as follows.

- Operations of one port to one line go to one bank, and the queue of a
  port and bank is first-in first-out from issue to the bank's input queue.
  The ordering checks at issue are unchanged, so a read is issued only after
  the older writes of its line are performed, and a write only after the
  issued reads of its line have their data. The specification's order at
  one port holds.
- Operations to different lines reach their banks in any order, also lines
  of one burst and lines of one ID, because the specification orders only
  operations of one line.
- R data of one ID stays in AR order. The reorder buffer appends a read to
  its ID's order at issue, in split order, and sends an ID's lines only from
  the head. B stays in AW order per ID through the burst table's own order,
  which already took completions in any order. The burst table uses the
  reorder buffer's order list, popped by the one-hot B grant. A burst that
  joins its ID in the cycle the last burst of that ID takes B becomes head a
  cycle later, long before its own lines can complete, so BREADY does not
  reach the empty test. ``ingress_b_order`` requires that case, and
  back-to-back B of one ID.

The change brings these hazards, each with its cover:

- A congested bank can hold every slot of a port. The port then takes no
  new burst, as its outstanding limits of 64 reads and 32 writes require,
  and its traffic to other banks waits until the bank drains. Lines of one
  ID behind a line for the congested bank wait in the reorder buffer and
  hold their slots the same way.
- A read whose line has an older write still in flight waits at the head of
  the read split until the write is performed, as before, because the bank
  takes no read and write of one line from one port at once. A write held
  by a congested bank therefore still holds the port's later reads to other
  banks. Only reads of that exact pattern are affected.
- A line issued before a flip's hold can wait in a bank queue long after
  the hold rises. Its busy bit is set from issue, so Drain waits for it and
  the queues need no hold check of their own.
- A write waiting in a queue holds only its write slot and its data in the
  write line buffer, never a bank resource, so a bank that waits for another
  port's progress cannot deadlock on it.
- A slot is reused only after its operation has left the queue and
  completed. Assertions check that a node never joins a queue twice and
  that every node that leaves was queued.
- The early R path is a new path between units, from the bank's response
  register through the return arbitration and the port's head lookup to the
  R register. It starts at flops and carries no buffer write, which stays on
  the registered copy.
- The refill is one round-robin pick over the banks, whose one-hot grant
  selects the head node, and one select of that node's fields, from flops.

Pipeline rules
--------------

- The tag and data RAMs are single-port macros without write masks. A tag
  write rewrites the whole row from the corrected values of stage 4. Stage 4
  reserves the RAM for the cycle of the write, and the registered address
  then points at the row of stage 5. In that cycle stage 1 holds its
  operation and the arbiter picks nothing. A data write uses a fixed slot
  reserved at issue.
- Every stage-5 action that changes what a later lookup sees (tag write,
  tracker or victim allocation, lock release, parking) replays every younger
  operation to the same set in stages 2 to 4. A bypass into stages 3 and 4
  can replace the replay where timing allows.
  Parking uses the bypass, and the new wait-buffer entry is written a cycle
  after stage 5 (Wait-buffer insert, below).
- A tracker stops matching lookups in the cycle its last pass writes the tag
  row.
- After stage 1 the pipeline never stalls. An operation that cannot finish
  leaves stage 5 into the wait buffer, back to the snoop engine for a snoop,
  or back to its tracker for an install.
- The wait buffer releases the entries of one line in arrival order, and a
  new operation to a line with entries in the buffer queues behind them. A
  host self-snoop is the exception (Self-snoop pass, below).
- Every operation that can park reserves a wait-buffer entry when the
  arbiter picks it and gives it back at stage 5 if it does not park. A
  released entry keeps its slot until it leaves stage 5 without parking, and
  an operation that reads the data array keeps it until the correct stage
  shows no replay is needed.
- A replay decided at the data correct stage must not put an operation
  behind younger operations to its line that have already passed stage 5.
  Stage 4 therefore compares its line against a read of the line in stage 5
  and in either data stage (a partial write's read of the old line counts),
  and against every poison mark not yet written. On a match, every kind of
  operation except a read and a fix-up parks or replays until the read has
  passed the correct stage. The stage-5 compare is needed because an
  operation one cycle behind the read would otherwise slip through. A
  younger read hit goes on, because it reads the same granules and replays
  on the same error.
- A replaying reader is linked in the wait buffer behind older replaying
  readers of its line and ahead of every younger entry. Younger entries of
  the line that were already released park again.
- The poison mark of a dirty line with an uncorrectable granule is not
  written from the correct stage. The tag RAM rewrites whole rows from
  stage-4 values, and a row written from the correct stage could overwrite
  a newer one. The mark is queued instead as a fix-up pass, which the
  arbiter issues ahead of every other tracker pass. A pending mark holds
  back writers to its line, as above, until its tag write is done. When the
  four-entry fix-up queue is full the read replays, and the mark is never
  dropped. A snoop, self-snoop or scrub that reads a dirty line takes room
  for its mark at stage 5 and holds it through the data stages. Without
  room a snoop is answered RETRY, and a self-snoop or scrub parks. This
  cannot deadlock, because a mark waits only for marks and rewrites already
  queued, which finish at their own stage-5 pass. The invalidation of a
  clean line goes through the same queue, never takes its last free entry,
  and is dropped when it is full, because the replayed read finds the error
  again.
- Two entries and two trackers per bank are kept for host self-snoops, and
  one entry for maintenance and flip passes.
- Arbiter priority is snoops, then fix-ups, installs and tracker passes,
  wait-buffer releases, host self-snoops, port requests in round-robin, and
  last maintenance, flip steps and scrub. An age counter lets any waiting class
  through after 16 cycles.
- A snoop that stage 5 sends back for a replay is marked by its engine
  slot until it next leaves stage 5 without one. A marked snoop is picked
  only when no operation of its set is in stages 1 to 5 and no read or
  poison mark of its line is in the data stages or the fix-up queue.
  Nothing older of its set can then replay it, so a woken snoop is sent
  back at most once while port traffic keeps its set busy, rather than
  again and again. The arbiter keeps a copy of the set in each of stages 1
  to 4 (stage 1's copy holds while stage 1 holds) and reads stage 5. A
  snoop that is not marked enters at once.
- While a marked snoop waits for its set, new operations of the set are held
  back, so the set drains in at most five cycles plus the cycles stage 1
  holds for tag writes. Fix-ups are never held, because a poison mark of the
  snoop's line clears only at its fix-up's pass. A held class whose age
  counter has run out still goes while the set drains, so a stream of snoops
  to one set cannot starve it, but not once the snoop's own counter has run
  out, and never in the cycle the set is clear. A marked snoop therefore
  waits at most about 16 cycles plus one drain. Two marked snoops of one set
  enter about six cycles apart. A marked snoop whose line's tracker is
  mid-install holds the install pass back for the drain, then parks on the
  tracker, and the pass goes on.
- Each bank reserves a response slot for every operation that will return
  data to a port, so read data always has somewhere to go.

Wait-buffer insert
------------------

Stage 5 decides whether an operation parks, but it no longer writes the
wait buffer. The park record, the predecessor found by the lookup and the
entry chosen for it are registered in the park register, and the entry is
written from that register in the next cycle (the insert cycle). The tail,
predecessor, line-order set and record of an entry are therefore written
from flops only, and the park decision of stage 5 drives nothing but the
park register, the stage 3 and 4 bypass and the reservation count.

The entry is chosen at stage 5 from registered state, as the lowest entry
that is neither valid nor held by the park register. A reader that replays
from the correct stage in the same cycle takes another free entry, and it
leaves the stage-5 choice alone whenever stage 5 holds a reservation,
whether or not it parks. Both reservations are counted, so two free
entries exist whenever both are needed. The reservation of a parked
operation is given back in the insert cycle, when its entry becomes valid,
so the count of used entries never misses the operation in the register.

Line order is kept with these rules:

- In the stage-5 cycle the younger operations of the line in stages 3 and
  4 take the new entry as their predecessor through the existing bypass.
- In the insert cycle the lookup at stage 3 does not yet see the new entry
  in the arrays. The park register is bypassed into that lookup, so an
  operation of the same line takes the new entry as its predecessor, ahead
  of the tail the arrays show. The self-snoop pass test of that lookup also
  counts the register's record (Self-snoop pass, below).
- A predecessor that leaves in the stage-5 cycle as a passed self-snoop is
  replaced in the park register by its own predecessor, as stages 3 and 4
  do. A predecessor that is freed in the stage-5 cycle is not valid in the
  insert cycle, and the insert drops it. The only entry that can become
  valid in the insert cycle is that of a replaying reader, which the insert
  sees as invalid, so a freed and reused predecessor is never linked.
- A free or a replaying reader of the line in the insert cycle is handled
  by the insert exactly as a park in the same cycle was before. No entry
  leaves in the insert cycle (Wait-buffer leave and replay order, below).
- A replaying reader of the same line in the stage-5 cycle is written at
  once. The park register records that it must be linked behind it and that
  the reader and the reader's older readers are ahead of it.
- A released operation that parks again keeps its entry, which stays in
  flight and is not offered until the insert cycle writes its new record.

The stage-3 outputs that name entries (replayed flags and predecessor
flags) mask the entry held by the park register, whose flops still hold the
previous occupant until the insert.

A stage-5 free waits for the park decision, so it drives only two
registers: the freed entry and the entries whose link names it, both as
one-hot masks decoded from the registered wait index. In the next cycle
every reader sees the valid, in-flight and tail flags and the line-order
sets with the freed entry masked out, and sees no link to it, and the flag
registers take the masks in that cycle. The wait buffer's outputs are therefore the same, cycle for cycle, as if the
flags were cleared at the free. A link that an insert or a replaying reader
writes in the free cycle is left out of the mask, because the insert writes
it after the free. The bank test ``park-free-next`` drives the cycle after a
stage-5 free and counts each case: a link dropped by the free, a stage-3
lookup of the freed line, the freed entry taken again by a park or a
replaying reader, and an insert linked to an entry that frees at stage 5 in
the insert cycle.

A data-stage free waits for the data's error flags and gates the link and
flag registers last. The insert looks only at a leaving self-snoop and a
data-stage free, never at a stage-5 free of its own cycle. The line-order
logic of a replaying reader looks only at a leave, because a reader that
replays into a new entry frees none in the same cycle (asserted by
``data_free_on_replay_a``). An entry linked to a predecessor that frees at
stage 5 in the same cycle keeps that link for one cycle, and the link
update drops every link to an entry that is no longer valid before the
entry can be chosen again. The linked entry is not offered in that cycle,
which costs at most one cycle.

The change creates three cases that the bank tests drive directly:

- An operation parks while a younger operation to its line enters stage 3
  in the next cycle (the insert-cycle bypass).
- A predecessor is released or freed in the same cycle as the insert, and
  in the stage-5 cycle before it.
- The wait buffer is full with one entry in the park register, and a
  replaying reader and a port request need entries in the same cycle.

Wait-buffer leave and replay order
----------------------------------

A self-snoop that passed its line leaves a cycle after its stage-5 free and
hands its predecessor on to the entries behind it. The free cycle registers
the leaving entry as a one-hot mask beside its index, so the leave cycle
reads the leaving entry's predecessor and tail flag from flops with an AND
and an OR. Each entry compares its own predecessor with the leave index, and
whether either candidate predecessor is still live is found before that
compare resolves, so the hand-on is the last gate before the link
registers. The leave no longer reaches the insert or the placement of a
replaying reader.

We keep the order of a line with these rules:

- A leave never meets an insert. The free that starts a leave and the park
  that starts an insert are both made by the one operation at stage 5, so
  the predecessor held by the park register cannot leave in the insert
  cycle. An assertion checks this. A predecessor that leaves in the stage-5
  cycle is still replaced by its own predecessor as the park register is
  loaded.
- A replaying reader is placed from the line-order sets rather than from
  the links. Each set holds exactly its predecessor's set and the
  predecessor, and the replayed readers of a line come first in its chain.
  The reader therefore goes behind the older replayed reader that is in no
  other older reader's set, and the younger entry whose set holds no
  younger entry is linked behind the reader. Both properties are asserted,
  and with them the choice is the one the links give.
- Stage 5 takes the lowest free entry and a replaying reader the highest.
  With a reservation at stage 5 the reader needs a second free entry, so
  the two never collide and the reader's entry does not wait for the
  reservation flag.
- The entry held by the park register is decoded when the register is
  loaded, so the free mask is read from flops.

The line-order sets, the replaying reader's placement and the self-snoop
pass test of a parked entry sit in their own module (``hdc_wait_order``),
as do the wake conditions and their sampled flags (``hdc_wait_wake``). The
entries, links, park register, reservations, lookup and offer stay in
``hdc_wait_buf``.

The bank test of a self-snoop that leaves ahead of parked requests sends
requests of the line 1 to 16 cycles after the self-snoop, so that their
lookups, parks and inserts fall before, in and after the leave.

A reader that replays into a new entry passed stage 5 with no live entry of
its line in the buffer, so every other entry of the line entered the buffer
after that, as a park or as an older reader's replay. A parked entry needs
at least five cycles from its insert to stage 5, and the reader replays two
cycles after its own stage 5. No younger entry can therefore free at stage 5
in the replay cycle and leave the entry behind it as a head with the reader
in its line-order set. The assertion ``replay_beside_younger_free_a`` checks
this in every bank and top-level test, and the bank test
``park-replay-younger`` sends a write and a read of the line 0 to 10 cycles
behind two replaying readers. The formal check ``replay-wait`` proves the
case by induction for the wait buffer under a model of the stages, given
the tag stages' rule that a new operation without a predecessor has no live
entry of its line. That rule is checked to a bounded depth only.

Self-snoop pass
---------------

The host may hold the GO and data of a device request, the GO-I of a
clean-evict notice and the write-pull of a dirty victim until its own host
memory accesses have completed. A self-snoop that waited behind port
requests parked for such a resource would then close a cycle: the bank
resource waits for the host, the host waits for its access, and the access
waits for the resource. A self-snoop therefore waits only for an operation
that holds a tracker, a lock or a victim entry of its line. It passes the
parked requests of its line when the oldest of them waits for a bank
resource that no operation of the line holds. The park reasons split as
follows:

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Reason
     - Parked for
     - Self-snoop
   * - ``WAIT_ANY_TRACKER``
     - a free tracker
     - passes
   * - ``WAIT_WAY``
     - the tracker of another line that reserves a way of the set
     - passes
   * - ``WAIT_DIRTY_GRANT``, ``WAIT_NOTICE_GRANT``
     - a victim entry for the set's eviction
     - passes
   * - ``WAIT_LINE_BUFFER``
     - a free line buffer
     - passes
   * - ``WAIT_TRACKER``
     - the tracker or lock that holds the line
     - waits
   * - ``WAIT_VICTIM``
     - the victim entry of the line
     - waits
   * - ``WAIT_READY``
     - order or replay
     - waits

``WAIT_WAY`` is set at stage 5 for a miss whose set has every way reserved.
The stage-5 tracker hit is checked first, so the tracker it names is always
of another line. A self-snoop never parks for one of the passing reasons
itself (a self-snoop write that finds no tracker uses
``WAIT_FREE_TRACKER``, which reaches the kept trackers). The pass is made in
two places:

- A new self-snoop passes at stage 5 when its stage-3 lookup finds the
  oldest entry of the line parked for a passing reason and no entry of the
  line in flight. The oldest entry is the one without a predecessor. A
  record in the park register counts as the oldest when it has no
  predecessor, and otherwise as an entry behind it.
- A parked self-snoop is offered ahead of the entries of its line once the
  oldest entry in its line-order set waits for a passing reason and none of
  them is in flight. The self-snoop then passes every entry of the set.
- Otherwise the self-snoop keeps its place at the tail, and the test is made
  again each cycle, so it passes as soon as the oldest entry parks for a
  passing reason.

The passed requests keep their order among themselves and come after the
self-snoop. A read passed by a self-snoop write finds the write's lock,
misses after the unlock and fills from HBM after the write, so it returns
the host's data. A passed port write is performed over the host write's
line in the same way. A port write passed by a self-snoop read that reads
HBM finds the read's lock, and is performed after the read's HBM data has
arrived.

Each entry keeps the class of its reason in a flag (``bank_wait_q``), written
with the park record, so the pass test for a parked self-snoop reads one
register per entry as before. Only the park register's record is decoded
from its reason, which is a register too. In synthesis of the large bank
alone at the slow corner, before ``WAIT_WAY`` and the grant and line-buffer
reasons were added, the pass register of the tag pipeline kept 482 ps of
slack and the offer registers 139 ps. The bank has not been synthesized
again since. The bank's worst paths, from the stage-5 free into the
predecessor flags, pass through neither test.

A port request that parks at stage 5 in the self-snoop's stage-3 or stage-4
cycle is not seen by the lookup. When it has a predecessor it waits behind
the oldest entry and may be passed. When it has none, the self-snoop passes
it at stage 5 and then meets the same tracker, lock or victim entry at its
own stage-5 checks. Only a request replayed at stage 5 or parked for a
passing reason is passed this way, and neither holds anything of the line.

The assertions ``self_snoop_bank_wait_a`` (no self-snoop parks for a
passing reason), ``bank_wait_reason_a`` (the flag matches the reason) and
``pass_withheld_a`` (a parked self-snoop whose line is at rest behind a
passing reason is awake and may pass) check the rule in every bank test.

Waits on a tracker
------------------

A ``WAIT_TRACKER`` or ``WAIT_WAY`` entry names its tracker by index, and a
freed index can be taken for another line in the cycle after its free. The
wait therefore ends when the tracker's hold on the line ends, whatever the
index does afterwards:

- Stage 5 parks a port request on the tracker found by its stage-3 lookup
  only while the tracker view shows that tracker busy on the request's
  line. Port requests read the view of their looked-up tracker, as passes
  do. A lock that the host memory engine releases is not a stage-5 action
  and replays no younger lookup, so a request whose tracker let go between
  its lookup and stage 5 parks on order alone (``WAIT_READY``) and looks
  again when it is released. A self-snoop and a line pass make the same
  check before they park.
- The wake logic latches the end of the wait. The lookup saw the tracker
  busy two cycles before stage 5, so one idle cycle of the tracker in the
  stage-5 cycle or the cycle before, in the insert cycle, or in any later
  cycle wakes the entry. A keyed entry then stays awake until it parks
  again, even when the index is busy for another line before the entry is
  offered.
- A ``WAIT_WAY`` entry names one of the trackers of other lines that
  reserve a way of its set. When that tracker frees, the entry looks again
  and may park on another one.

An awake keyed entry no longer waits on its own line. As the oldest entry of
its line it holds a self-snoop back only until it is released, as an entry
that waits on order does, and it then parks with what it waits for at that
time. A self-snoop is therefore never held behind a tracker that holds
another line.

The bank tests ``wait-key-lookup`` and ``wait-key-offer`` hold every GO
while a port write of a locked line is swept against the unlock, and check
that the host reads of the line still answer. The first moves the unlock
between the write's lookup and its park, and the second sends two snoops
over the awake write's first offers, while a miss of another line takes
the freed tracker.

Port admission
--------------

The admission rules of this section are planned and are not in the RTL yet.
They need the port side to take retry answers, and the order rule below is
not complete (see the last paragraph of the section). Until then a port
request enters the bank only with a free wait-buffer entry, and parked port
operations may hold all 13 entries that port traffic may use.

Without a bound, port operations parked for a tracker lifetime (waiting for a
free tracker, a victim-buffer grant or the fill of their line) took all 13
entries that port traffic may use. A bound alone does not help, because the
bank input is one queue in arrival order: the request at its head that
cannot enter holds every port behind it, hits included. In the backlog test
the hits of one port were admitted only as fast as the misses of the other
port were filled (158 hits and 160 fills per 1,000 cycles).

We therefore bound the parked port operations and send the one over the
bound back to its port:

- At most 8 entries per bank (``PORT_PARKS``) may hold port operations that
  parked at stage 5, whatever they wait for. The park register counts, and
  an entry stays counted until it frees, also while it is released and
  parks again. A reader that replays from the correct stage parks in the
  entry it reserved and is not counted. The other 5 port entries are left
  to operations in flight, so hits are always admitted.
- A new port operation that would park at stage 5 while every park entry is
  used, or kept for another port, is answered with a retry. It changes
  nothing in the bank, gives back its wait-buffer reservation and answers
  through the response slot it reserved. Port writes now reserve a response
  slot at the arbiter, as reads do, and give it back at stage 5 unless they
  are retried.
- A released operation never gets a retry, because it parks again in its
  own entry.
- While a port operation is parked for a free tracker, a new port operation
  that would take a tracker (a miss, an upgrade or a write lock) parks, or is
  retried, instead. Freed trackers therefore go to the parked operations,
  which the wait buffer offers in round-robin order.

A retry must not let a younger operation of the same port pass the retried
one, because the port orders its operations to a line by their issue.
Operations that the port issued before it saw the retry are already on
their way, so every port keeps a one-bit epoch per bank, which it stamps on
each line operation (``line_req_t.epoch``). The bank keeps the epoch it
expects from each port, and every retry answer carries the bit the port must
use from then on (``port_rsp_t.epoch``, with ``port_rsp_t.retry``). An
operation with the other epoch was issued before its port saw the latest
retry, and it is retried too, hits included. The expected bit flips when
the bank retries an operation with the expected epoch of a port that has no
record (below), or the recorded operation itself, and when the recorded
operation passes after others of its port were retried behind it. Other
retries leave the bit alone, so they never make the recorded operation,
which the port issues again first, stale. The retried operations of a port
therefore come back in their original order, and no later operation of the
port passes them.

For fairness the bank also keeps, for each port, a record of the first
operation it sent back (read or write, and its reorder or write slot). The
ports with a record wait in a retry queue, each at most once. While the
queue is not empty, a free park entry is kept for the recorded operation of
the port at its head, other operations of recorded ports are retried until
their turn, and operations of other ports that would park are retried and
join the queue. The head leaves the queue when its recorded operation
passes stage 5 without a retry.

The port side must take the epoch of every retry answer, issue retried
operations again in the order their answers arrive, ahead of every
operation of that port to the bank that was never issued, and never wait
for anything the bank holds. The reorder or write slot stays busy, so the
ingress hazard checks see the operation as outstanding throughout. A retry
answer carries no data.

Nothing starves or deadlocks, for these reasons:

- A parked port operation waits for a tracker, a grant, a victim entry or
  an older operation of its line. Trackers free through installs, write
  passes and flip steps, which need no port admission and go ahead of port
  requests in the arbiter, and grants come back as the victim buffer
  drains. Every parked operation is therefore released in bounded time, and
  freed trackers reach the operations parked for them in round-robin order.
- Parked port operations hold at most 8 of the 13 port entries, so the bank
  keeps taking port requests and a hit never waits for a fill.
- A retried operation holds nothing in the bank. Each freed park entry goes
  to the head of the retry queue, which leaves with its recorded operation,
  so every port with a retried operation is served within one round of at
  most as many ports. Other operations of that port are retried until then
  and come back behind it in their order, because each retry the port has
  not yet seen makes them stale.
- Self-snoops and maintenance keep their own 3 entries, and a self-snoop
  still passes parked operations of its line that wait for a free tracker.

The bank is to assert that the park entries never exceed the bound, that a
retry is sent only for a new port operation that is blocked, stale or out
of turn, that a retried operation changes no bank state, that no stale
operation passes stage 5 and no operation of a recorded port passes out of
turn, that the retry queue holds each port at most once, and that a new
port operation never takes a tracker while one is parked for it.

The epoch rule still lets one case through. A port learns a new epoch from
the first answer that carries it, while an older operation of the port may
still be between the port and stage 5. That operation arrives stale and is
retried, but a new operation that the port issued with the new epoch in the
meantime is not stale and passes it. In the bank test of one port's order
(write, read and write pairs of one port to one line with the park entries
full), a read was performed ahead of the older write of its port this way.
Closing the case needs the port to know which of its operations have passed
stage 5, for example an acknowledgement of every port operation at stage 5,
or a port that issues nothing new to the bank until each operation it issued
before a retry answer has been answered or acknowledged.

Snoops and the victim buffer
----------------------------

The snoop engine takes a snoop in, sends it through the line's bank, and
parks it when stage 5 finds a tracker that holds GO-S, GO-E or GO-M and will
install its line, or a write lock. A RdOwnNoData tracker parks snoops from
its GO-E on, while its HBM read is still in flight. A RdCurr tracker with
GO-I and a flip tracker never hold a snoop. A parked snoop replays at snoop
priority whenever the tracker it parked on is released. That includes a write lock
dropped because its write replays after a data error, which never reaches a
write pass. A snoop that finds a dirty victim awaiting write-pull is served
by the victim buffer, which keeps the entry's data until the host's
WritePull or WritePullDrop. A snoop that finds a clean-evict notice answers
RspIHitI. The bias bit is stored in the tag word, the tracker and the victim
entry, so a snoop of a device-bias line answers at once without the bias
cache.

A device request or a self-snoop to a line that is in the victim buffer waits
until the entry retires.

Snoop engine
------------

The snoop engine keeps one table entry per snoop credit (32, small 16). A
snoop holds its entry from arrival until its response and any data have been
taken by the link. The entry for the next snoop is picked a cycle ahead, the
lowest free one. The link holds an H2D snoop for one cycle, as it does an
H2D response, and the engine writes it into the table in the next cycle, so
a snoop reaches its bank at least two cycles after a GO of the same cycle
reaches it. The bank needs one (HP-E-14).

=============  ============================================  =====================================
Entry state    Meaning                                       Left on
=============  ============================================  =====================================
Issue          Waits for the issue queue of its bank         Loaded into the queue
Bank           In the issue queue or the bank's pipeline     The bank's answer
Parked         Waits for a release of its tracker            ``release_valid`` of that tracker
Victim         Waits for the victim buffer's issue register  Loaded into the register
Victim buffer  Looked up in the victim buffer                The victim buffer's answer
Answered       Response and data on their way out            Both taken by the link
=============  ============================================  =====================================

- Every bank has its own two-place issue queue, loaded by a round-robin pick
  over the entries in Issue for that bank, so each bank takes one snoop a
  cycle. The bank's ready only moves the queue, and the pick looks at the
  queue's registered room.
- An entry woken by a release is flagged until it is freed. Flagged entries
  go ahead of the others at the issue pick, the response register and the
  data buffer read: each pick sees only the flagged requests while there
  are any. Without this a woken snoop queued behind the new snoops of its
  bank, each of which waits for a staging place, and missed the 64-cycle
  bound after a RETRY or two. A version with a second arbiter for the
  flagged entries beside each plain one, which is shorter in timing, fired
  the bound in the large build's copy of the test, for a cause not yet
  found.
  A parked entry holds nothing in the bank and is never picked, so it does
  not delay snoops of other lines.
- A WAIT answer and a release of the named tracker in the same cycle send the
  entry straight back to Issue. Releases before the answer are ignored.
- RETRY sends the entry back to Issue, and VICTIM sends it to the victim
  buffer with the entry index that the bank named.
- Responses leave through one register, loaded by a round-robin pick over
  the answered entries. Lines leave through the snoop data buffer. The two
  are independent, so the response and the data of one snoop go in either
  order.

Forwarded lines from the banks and the victim buffer land in a two-place
staging FIFO per source, and one line a cycle is written into the snoop data
buffer at the entry's row. Bank answers have no ready, so a source is given a
snoop only while it has fewer than two outstanding. A snoop counts from the
load of the issue register until its answer brings no data, or until its line
is written into the buffer. Two snoops in flight per bank is the throughput
limit of a bank that sees only snoops.

A line waits for its D2H data credit in the buffer, where its code protects
it. The link raises the snoop data ready whenever it holds a data credit and
it is the snoop side's turn, without looking at the snoop valid. The next
line to send is picked into a register by a round-robin over the lines in
the buffer, and the engine reads it only while that ready is high and no
other line is on its way out. The line then leaves through a one-entry
queue that holds it as the RAM gave it, with its check bits and poison,
because the link can give the credit to EVICT data after the read and the
line may wait there. The decode sits at the queue's exit, in front of the
link's output register. It corrects a single-bit error and poisons the line
on an uncorrectable one, and both are reported on ``err_o`` (ESRC_SNOOP,
with the line address) when the link takes the line. Containment poisons
the line as it enters the queue. The link poisons it
again when it is first presented, in case the credit was taken in between.
One line leaves every three cycles, which is ample for forwarded snoops.

The response and the line of two different snoops can be taken in one
cycle. The engine registers the finished snoops, counts them, and pulses
``snp_free_o`` once a cycle while the count is not zero. The link returns one
snoop credit per pulse. A credit thus comes back at least two cycles after
its entry is free, and the entry pick has seen the entry by then.

The victim buffer serves a snoop in two stages. The entry's line address and
kind are compared as the snoop enters stage A, and its state is checked in
stage A. An entry that matched then and is still valid holds the same
victim, because an entry stays empty for a cycle between two victims.
A dirty victim of host memory that has neither forwarded its line nor sent
it as EVICT data forwards it (RspIFwdM, or RspVFwdV for SnpCur). Every other
entry, and an entry whose line address differs from the snoop's, answers
RspIHitI. A forwarding snoop waits in stage A until the entry's line is in
the victim data RAM, then reads it ahead of write-pull and write-back reads.
SnpData and SnpInv mark the entry forwarded in that cycle (HP-T-05). Stage B
presents the response, and for a forward the line and its poison straight
from the decode. A later WritePull of a forwarded entry is a host error and
is asserted against.

EVICT data of host lines waits for a D2H data credit in a two-entry queue
as the victim data RAM gave it, with check bits and poison. A line leaves
the queue only on a credit the link has committed to it, and is corrected
and reported there, once. The link takes the corrected line in the next
cycle and holds snoop data back for that cycle.

The victim buffer's DirtyEvict and CleanEvict requests wait for the link in
a two-place queue, loaded by a round-robin pick over the entries that still
have to send one. The link's ready only moves the queue, and one request a
cycle can still leave.

Bias and flips
--------------

A bias-cache entry holds one 64-bit word of the table (64 pages),
direct-mapped, with up to four table reads outstanding. Banks ask the bias
unit only on device-memory misses and upgrades, and the host memory engine
asks on every access. The cache is write-through and its entries carry
SECDED.

Lookups enter a two-stage pipeline (cache read, then correct and compare)
from three clients. The answer bit and its client are registered as they
leave the compare stage, and each client's valid is decoded from those
registers, so the hit decision drives only two valid flops. The flip sequencer's word fetch goes first, and the
banks and the host memory engine share a round-robin arbiter, with the host
memory engine as its last requester. All of them share the waiters and the
miss registers, so a word that one client is reading answers every client
that asks for it. A host memory lookup of a page outside the device memory
window is answered as host bias in the compare stage and touches neither
the cache nor the table.

Flip commands wait in an eight-entry queue and run one at a time through
Hold, Drain, Flush, Own (every flip to device bias) and Switch. The running flip
stays at the head of the queue until it finishes, so the queue level counts
it. A flip of a page outside the window goes straight to done.

Hold is applied per line where each port issues, at the head of its read
split and at the head of its write line buffer. A burst accepted before Hold
stops at its first unissued line of the page, and that line is held like a
new request. Everything behind it on that channel waits, and the other
channel keeps going unless it meets the held line in the port's ordering
checks. A line issued before Hold may still wait in the crossbar's queue of
its bank, and Drain waits for it like any other issued line.

Each port reports one busy bit per reorder slot and per write slot. A bit
is set when the line operation is issued towards the crossbar and cleared
when the read data is back in the reorder buffer or the bank's write
completion is back, and not when the slot frees, because a slot can wait on
the port's R or B for as long as the master likes. Each port compares the
page of every busy slot with a registered copy of the hold page and reports
only the slots on the page. A read slot's page is written a cycle after its
issue, so in that cycle the page taken at issue is compared instead. The
bitmaps are exact from the third cycle of a hold, and Drain takes its
snapshot three cycles after the hold rises and waits until each of its bits
has been clear at least once. Drain thus waits for every operation of the
page issued before Hold and for nothing else.

Flush uses maintenance passes. It ends only when the page matches no entry
of the victim buffer, which compares the page against every entry and not
only the entries the flush made. A line of the page can have been evicted
earlier by a miss to another page, and its HBM write may still be on its
way. The compare over the victim view is registered, so the sequencer looks
at it three cycles after the pass reports done.

Own uses flip trackers that send RdOwnNoData and install nothing. A flip
tracker is freed in the cycle its GO-E arrives, so it stops matching lookups
there and a snoop of the line goes on to the cache state. Own starts when
every host read that was busy at the Drain snapshot has completed.

Switch first fetches the current table word through the lookup pipeline,
then asks for a free cache cycle to write the word with the page's new bit.
That write is the bit change. The sequencer presents the table write in the
next cycle, with the strobes of the word's eight bytes only, and keeps the
new word until the write's B response. In the cycle the bit changes, the
sequencer snapshots the host memory engine's read and write busy bits, and
the hold is released once the table write is acknowledged and each of those
bits has been clear at least once. The snapshot can include an access that
was in fact looked up under the new bit, which only costs time. Host reads
are never held.

Switch pins the entry of the flipping word from the bit change until the
table write's B response. While pinned:

- every lookup of the word is answered from the sequencer's copy, so it
  hits whatever the RAM holds;
- a fill of another word into the pinned index waits, and the lookups of
  that word are answered from its miss register meanwhile;
- an uncorrectable error seen in the pinned entry is logged, the entry stays
  valid, and the entry is written again from the copy in the next free
  cycle.

No table read of a word is issued while a write of that word is
outstanding. A miss register of the word that exists at the bit change takes
the new word, is marked written, and sends no read. If its read is already
out, the answer is discarded when it returns, because AXI does not order it
against the write and it can carry the old word. The bit change waits while
a read of the word sits in the table read register, because that read can
no longer be withdrawn.

The unit is built from ``hdc_bias``, which holds the arbiter, the lookup
pipeline and the waiters, ``hdc_bias_miss``, which holds the miss registers,
the table reads and the cache writes, and ``hdc_bias_answer``, which holds
the response registers of the clients. The cache RAM's pins are kept off
long paths:

- An entry is encoded where its word arrives, a table answer into its miss
  register and the flip's new word into a register of its own. The bit
  change therefore waits one cycle in Switch for the new word's check bits.
- The RAM takes the index of the lookup in stage 1 when there is one, and
  otherwise the index of the waiting write, so the address does not wait
  for the write choice.
- A written entry's valid bit is set one cycle late, and a lookup of the
  entry in that cycle takes the pending bit.
- The fill pick skips the miss registers of the pinned index by the
  registered pin alone. The bit change's own write also pins the entry in
  its cycle, but that write owns the RAM port then, so the fill pick is not
  used and the fill index does not wait for the write choice.
- A waiter gives way to any stage-2 lookup for its answer port, hit or
  miss, so the choice of answer does not wait for the compare.
- The answering waiter is chosen one-hot, the lowest one whose word is in.
  Each waiter takes its page's bit from its miss register in parallel with
  that choice, so the answer register sees only an AND-OR of the waiters'
  bits behind it.
- A flip fetches one word at a time, so at most one waiter belongs to the
  sequencer. Its word is loaded into the fetch word register in every cycle
  that it waits, whether or not it answers, which keeps the 64-bit register
  off the choice of answer.
- The matches of the miss registers and of the table read register with the
  flipping word are registered. The word is fixed from the start of a flip,
  long before the pin or the bit change. The missed word of stage 2 is
  compared beside the held words, and the allocation only picks a result,
  so the miss decision from the cache RAM does not run through a compare.
- The window and table-position sums use a parallel-prefix carry tree, and
  the table write address is registered. The limit's top bit, set for a
  window that ends at 2^48, bypasses the compare with the limit.

===========================================  ==================================
Event                                        Timing
===========================================  ==================================
Drain snapshot after the hold rises          3 cycles
Victim view checked after Flush done         3 cycles
Table write presented after the bit change   1 cycle
Hold released, done pulse                    Same cycle, at most 2 cycles after
                                             the last condition of Switch
===========================================  ==================================

Registers, maintenance and error log
------------------------------------

The register block takes the APB address in the setup phase, so the decode
runs from a register in the access phase and the transfer still has no wait
state. PREADY and the error log select are gated with the block's
synchronized reset, so a transfer that starts while the block is still in
reset waits in its access phase and completes in the first cycle after the
reset is released.

The register block also ANDs the banks' init flags, for STATUS.INIT_DONE
and the enable of every unit that waits for initialization, and ORs the
banks' fatal flags with the bias unit's one, for FATAL and containment.
These gates add no register and sit here because the top keeps no logic
outside its units.

The device memory limit and the maintenance limit are registered sums of
their base and size registers, which software writes at least one transfer
ahead of their use. Each limit is one bit wider than the address it bounds,
so a window or range that ends at 2^48 keeps its limit. A sum past the top
keeps only its low bits, which lie below the base, and such a window or
range covers nothing.

Each bank's range cursor keeps its next row in a register, made from the
row in every cycle, so a step only selects it. The next row is current
whenever the row held still in the last cycle, which is true at every step
because a step loads the bank's pass register and the bank picks no pass in
the next cycle. The increment is made in two halves, with the carry into the
upper half kept in a register beside the row, because synthesis turns one
increment of the whole row into a single ripple chain. The compare of the
cursor with the limit is registered too and lags the cursor by a cycle,
which is harmless for the same reason. The range cursors hold still in a
whole-cache command, which walks sets and ways and can pick a pass in the
setup cycles, where the next row is not yet current.

A range command is set up in the four cycles after the start, and no
command pass is chosen in those cycles. Every cursor takes the base row in
the first cycle, the cursors of the banks whose first line lies above the
base step once in the third, and the limit compare sees the first row in
the fourth. A range command therefore chooses its first pass four cycles
later than a whole-cache command. The maintenance unit test runs ranges
that each start below the cursors the last one left, so a pass chosen during
the setup would repeat a line, and ranges across the wrap of the rows' low
half at every alignment, so a wrong carry would skip or repeat lines. It
also runs ranges that end at 2^48, and whole-cache commands right after a
range that starts in the last bank, with the banks' first ready at each
delay around the setup step. The range
compares of the cursors and of the victim view are made in two halves of
the line address.

The error log forms the four results of a byte clear of each counter from
its registers, and the register write only picks one of them, because the
write decode comes late from the bus.

Host memory engine
------------------

The host memory engine serves the host memory port. It has 64 trackers (16
small), one per host access from its request handshake to its completion
handshake, and the tracker index is the access's bias lookup tag, its
self-snoop tracker and its HBM local ID. Reads take the lowest free tracker
and writes the highest, so a read and a write can be accepted in one cycle.
Reads may hold at most three quarters of the trackers. When a read and a
write arrive with one tracker free, the write gets it. Both picks are kept in
registers, made a cycle ahead for every outcome of the two handshakes, so the
request ports see only flops. The outcome itself is registered and chooses
among the four pairs of picks in the next cycle, so a request valid drives
two flops and not the 128 pick bits. Whether any tracker is free, whether the
two picks share one tracker and the write's tracker index are registered per
outcome in the same way. A retired tracker can be picked from the second
cycle after its completion handshake. The port opens in the cycle after the
enable input rises.

A tracker is written in the cycle after its handshake, from registered
copies of the request, so the request valids reach only the allocator and
those registers. In that cycle the allocator and ``rd_busy_o`` and
``wr_busy_o`` count the tracker from its link register.

Each tracker steps through the following states. Every outgoing channel has
its own round-robin pick among the trackers that ask for it and its own
output register, so one access per cycle can move on each channel. The pick
is two-level (``hdc_rr_arb_tree``), a round-robin over groups of eight
trackers and one within each group, so a tracker is served within one turn
of its group. The picked
completion and the picked HBM write wait in a register of their own for the
line buffer's read port, and HBM write responses are registered before they
reach the trackers.

The fields of a picked tracker reach the channel's register through an
AND-OR under the one-hot grant, with no encoded index and multiplexer in
between. The bank of every tracker is decoded once from its line, so a
self-snoop or an unlock selects its bank's register in the same way. An
empty self-snoop register takes the picked fields in every cycle, and only
its valid follows the grant. The self-snoop pick uses a registered copy of
the decoded banks. A tracker asks for a self-snoop at the earliest two cycles
after its line is written, so the copy is always current. HBM addresses are made relative to the window
from a registered copy of DEVMEM_BASE, and only the page number is
subtracted, through a parallel-prefix carry tree. The HBM read and write
registers hold the line, and the subtraction is made between the register
and the port, so it is not behind the tracker pick. The window registers do not
change while an access is in flight, so the copy adds no cycle to any access.

=============  ===============================================================
Step           Tracker waits for
=============  ===============================================================
Hold           Its bias answer and the access ahead of it on the line
SS send        The self-snoop request to its bank (device bias)
SS wait        The bank's answer
Fill           The line in the line buffer, from HBM or from the bank, or
               the merge of a write over a modified line
RD send        The HBM read request (host bias, or device bias not in M)
WR send        Its line buffer read for the HBM write
WR wait        The HBM write response
Unlock         The unlock of the bank lock that the self-snoop reported
Cpl            Its place in the completion pipeline
Cpl out        The completion handshake
=============  ===============================================================

Line order
~~~~~~~~~~

The engine orders host accesses per line in handshake order. Each line keeps
a chain of its accesses. A new access is linked in the cycle after its
handshake, while it still waits. It compares its line with the trackers that
hold the youngest access of a line (each has a tail flag) and waits on the
one that matches, and that tracker gives up its flag at the end of the cycle.
Accesses accepted in the same cycle are left out of the comparison, and a
read and a write of one line accepted in one cycle are chained with the write
first. An access starts only when the one ahead of it is performed, a read
when its line is in the line buffer and a write when HBM has answered it.
Completions are not part of the chain, so a held read completion never
delays a write of its line. An access ahead that is performed in the linking
cycle is not waited for, because its wake-up pulse comes before the link.
Accesses to different lines never wait for each other.

The device memory window is checked in the linking cycle, and the bias lookup
is sent from the cycle after, in parallel with the wait for the line. The
lookup result is used whenever the access starts, which BI-T-07
allows, because the flip sequencer snapshots ``rd_busy_o`` and
``wr_busy_o`` at the bit change and waits for every access in the snapshot.

Device-bias accesses
~~~~~~~~~~~~~~~~~~~~

A device-bias access is a self-snoop pass through the line's bank, which
holds a tracker as a lock until the HBM write is acknowledged, so a device
miss cannot read HBM early. A read's self-snoop takes the cached line when it
is M. Otherwise the bank locks the line in the same way, the engine issues
the HBM read after the pass, and it sends the unlock once the read data is
in its line buffer. A device write that the self-snoop passed (BI-E-08)
therefore cannot reach HBM before the read has taken the line, even with the
HBM read held back for a long time. A self-snoop that meets a device-bias
fill in flight parks on its tracker and runs after the install.

A write's self-snoop invalidates the line. When the bank returns M data, the
engine merges the host bytes over it and writes HBM with every strobe, and
the line is poisoned if the host write is, or if the cached line is and the
mask is not full. Otherwise HBM is written with the host mask. The unlock
for the bank's lock is sent after the HBM write response, and the write
completes after the unlock.

Bank data for a self-snoop comes without a ready. Each bank has a staging
queue of two lines, and the engine keeps at most two self-snoops of a bank
outstanding, counted from the request until an answer without data or until
the data leaves the queue. A request is added to the count a cycle after it
is sent, from a register, so the grant does not reach the counter. In that
cycle the bank's request register is full, and a full register gives the
bank no credit, so the late count is never read. The unit test
``ss-credit`` holds the self-snoops of one bank at a bank that is always
ready and checks that the bank never holds more than two. The staged data and HBM read responses take
turns into the line buffer, so ``hbm_rd_rsp_ready_o`` can be low in a cycle
that bank data takes.

Line buffer
~~~~~~~~~~~

The line buffer has one row per tracker and holds a host write until it is
performed, or a read's line until its completion is taken. A row is laid out
like a write line buffer entry: data with a (72,64) code per granule, and the
byte mask and poison bit under one SECDED code of 65 data bits.

The single write port is shared by host writes at acceptance and by fills.
A fill owns the port unless a host write was held for it in the last
contention, so neither waits more than one cycle. The fill gives that turn up
whether or not the host write is taken, so the fill never waits for the host
handshake. The chosen write is registered with its row, data, mask and poison,
and is encoded and written to the RAM in the next cycle, so the host request
valid and data reach only flops. No read of a row is issued in the cycle
after its write is chosen. A completion or an HBM write is picked into its
register at the earliest in the cycle after its fill or host write, and reads
the row one cycle later. The write register adds no cycle to any access,
because no step waits for a row to land. A merge enters the fill stage like any fill and reads the host
bytes from there in the next cycle. The read port serves that read first, and
completions and HBM writes take turns for the rest, so the port is settled
from flops. Every
read is decoded in the next cycle by one shared decoder. The row, the
completion and the HBM write of a read are registered in every cycle and
used only for the kind of read that was issued, so the port's choice drives
the read address and not the enables of those registers. A single-bit error
is corrected and logged as correctable. An uncorrectable error poisons the
line and is logged as uncorrectable. A mask that cannot be trusted is
widened to the whole line, which is poisoned.

A merge reads the host bytes, merges them over the staged bank line in the
next cycle and holds the result for one more cycle before it writes the row
back with every mask bit set, to keep the decode and the encode in separate
cycles. The HBM write then reads the merged row like any other.

Completions
~~~~~~~~~~~

A read's line stays in its row until the output register takes it, so no
line waits in flops without its code while the host holds
``hm_rd_cpl_ready_i`` low. A completion is read from the row only while the
output register is empty or the host took a completion in the last cycle,
and a read that arrives while the register is still busy is dropped and
asked for again. HBM writes leave through a two-entry queue to the device
memory interface. Keep and poison are settled in the cycle a read completion
is first presented: keep is cleared if ``flip_active_i`` is high and the
line is in ``flip_page_i``, poison is set if ``contain_i`` is high, and both
are then held until the handshake. A read outside the device memory window
reads no row and completes with an all-zero, poisoned line.

``rd_busy_o`` and ``wr_busy_o`` are cleared in the cycle a completion is
first presented. Write completions have their own output register and never
wait for the line buffer.

Error events
~~~~~~~~~~~~

The engine reports three kinds of event on ``err_o``, one per cycle in
round-robin order:

- Line buffer errors, queued four deep. A buffer read is issued only when
  the queue has room for its event.
- Poisoned host writes (ERR_POISON_IN, source ESRC_HOST), queued two deep.
  A host write is accepted only when this queue has room.
- HBM write errors (uncorrectable, source ESRC_HOSTMEM), held as a flag in
  the write's tracker. The write completion waits until the event has left,
  so the tracker is never reused before it.
- Poisoned or failed HBM reads (ERR_POISON_IN, source ESRC_HOSTMEM), held
  as the same tracker flag. The read completion waits until the event has
  left.

The merged poison bit of ``hbm_rd_rsp_t`` does not tell an RUSER bit from an
error response, so the engine logs both as poisoned input, as the bank does
for its fills. A host read of a line that a poisoned write left in HBM
therefore logs one event too.

Flow control
------------

- The host link interface holds the D2H credit counters and arbitrates the
  trackers and the victim buffer onto the request channel. The response
  channel carries only snoop responses. EVICT and SNOOP data take turns on
  the data channel under the shared data credits. A side that is not
  valid gives its turn away.
- The link and the victim buffer each have two error sources that can
  report in one cycle (a receive pool or victim RAM read, and a poisoned
  H2D line or a failed HBM write). Their events go through a four-entry
  queue, and a RAM read starts only while the queue holds at most one event,
  so no event is lost.
- Host data lands in one receive pool (32 entries, small 16), and one data
  credit is returned for each entry freed. The credit leaves in the cycle of
  the bank's read and the entry is freed one cycle later, before the host
  can spend the credit, so the release stays off the path of the bank
  arbitration. The pool tells the tracker's bank where the data is, and the
  data moves to a bank line buffer only when the tracker has GO, so a pool
  entry never waits for a bank.
- A miss, read or write, takes its bank line buffer only when its fill can
  be read. For a host-owned line that is when the tracker has GO and the
  pool's note. For a device line it is when the bias is known, and also
  GO-E where ownership has to be requested. A write miss that held a buffer
  across the host round trip could let the pool fill with read data that
  had no buffer to go to, and the block would hang.
- A write lock on a hit takes its line buffer at stage 5, because it never
  waits on the host.
- A device-memory read miss sends its HBM read without a line buffer, as
  soon as the bias is known (and GO-E has come where ownership has to be
  requested). It takes a buffer in the cycle its data is accepted, and the
  data is written into it in the next cycle. Buffers are not held through
  the HBM latency, and a bank can have a device-memory read in flight for
  each of the 30 trackers that port traffic may use.
- A partial write miss to device memory takes its buffer before its HBM
  read, because the fill is merged under the write data there. It takes one
  only while three or more are free, where every other tracker take needs
  two. Write misses that wait for HBM therefore never hold more than six of
  the eight buffers.
- The buffer that the trackers may take, with its two-free and three-free
  flags, is chosen a cycle ahead and held in flops in the back half of the
  bank, so a tracker take does not start at the buffers' busy flags. The
  back half keeps its own copy of those flags, updated by the same takes and
  releases. The next offer is worked out with and without the stage-5 take,
  which is late and only selects between the two. The offer therefore names
  exactly the buffer that the line buffers give a tracker in that cycle, and
  it costs no cycle on any path.
- The device memory interface gives a bank its lines in arrival order, so
  a read's data can wait at the head of the bank's return rows with the
  fills of write misses queued behind it. We keep this from hanging with
  the limit above. Every buffer that is not held by such a write miss is
  freed by an install, write or scrub pass that needs nothing from HBM, so
  at least two buffers become free and the read at the head takes one. The
  fills behind it follow. Without the limit, seven write misses could hold
  every buffer that a tracker may take while their fills wait behind the
  read.
- Each bank has 32 return rows in the device memory interface, one per
  tracker, so the rows never bound a bank's device-memory reads. The bias
  reader and the host memory engine have eight rows each. A bank that is
  not ready for a line holds back only its own rows.
- The return rows hold the AXI ID, the line, its poison and the 64 check
  bits (585 bits). The R beat is encoded as it arrives and registered with
  its check bits before it is written. A row is read when its reader's output queue has room, and the
  line is corrected and registered before it enters that queue, so four
  queue entries keep one line a cycle per reader. The HBM address of every
  open read is kept by AXI ID in a second RAM, which is read only to give
  a return-row error its address. A line that an uncorrectable row error
  poisoned leaves its queue with a logged flag (``*_rsp_logged_o``), and
  the host memory engine and the bias unit then log no poisoned input or
  fatal event of their own. The banks do not take the flag yet, so a bank
  fill still logs such a line a second time as poisoned input.
- The victim buffer's write-back report keeps the line's address, because
  the write response can retire the entry, and a new victim can take it,
  while the report waits for room in the error queue.
- W beats wait in the device memory interface's W queue (two entries, then
  an output register and a spare) with the data's check bits and one SECDED
  code over strobes and poison, and are corrected from the output register
  on their way to the W channel. WUSER comes from a register that is
  rewritten every cycle from the decode of the beat the output register
  holds next, because the poison verdict of a whole line is too long a path
  to the port. The victim buffer's HBM write-back queue, a
  skid register of two, likewise keeps the victim RAM's code word and
  corrects it as the line leaves. Its error report waits for the EVICT
  report register, which holds EVICT lines back for that cycle.
- The ingress holds at most 64 line reads and 32 line writes per port, one
  per reorder or write slot.

Memories
--------

The tag word is the tag, the MESI state, the poison bit and the bias bit: 36
bits large and 38 small, with 7 check bits. Host memory lines are stored
with the bias bit reading host.

=============================  ====================  ====================  =====
Memory                         Large, per instance   Small, per instance   Ports
=============================  ====================  ====================  =====
Tag array, per bank            128 x 688             128 x 360             1
Data array, per bank           2048 x 576            1024 x 576            1
Reorder buffer, per port       64 x 577              64 x 577              1R1W
Write line buffer, per port    32 x 649              32 x 649              1R1W
Victim data                    16 x 577              4 x 577               1R1W
Receive pool                   32 x 577              16 x 577              1R1W
Host memory line buffer        64 x 649              16 x 649              1R1W
Snoop data buffer              32 x 577              16 x 577              1R1W
HBM return rows                272 x 585             80 x 585              1R1W
HBM read addresses             1024 x 42             1024 x 42             1R1W
Bias cache                     1024 x 64 plus tag,   256 x 64 plus tag,    1
                               SECDED                SECDED
=============================  ====================  ====================  =====

A line RAM entry outside the data array holds 512 data bits, 64 check bits
and the poison bit (577 bits). Poison is the 65th data bit of granule 0,
whose code still has 8 check bits, so a flipped poison bit is corrected and
a double-bit error poisons the line. A write line buffer entry holds the
data and its check bits, the 64-bit byte mask and the poison bit, with 8
SECDED check bits over mask and poison (649 bits). The host memory line
buffer has one entry per host-memory tracker, laid out like the write line
buffer, and holds a host write until it is performed or a read's line until
its completion is taken. The snoop data buffer has one entry per snoop in
flight and holds forwarded data until a D2H data credit sends it. The HBM
return rows add the AXI ID to the 577 bits of a line RAM entry. Arrays
over 4096 bits go through the RAM wrappers to the ASAP7 fakeram macros.
Smaller arrays, the pseudo-LRU bits and the bank line buffers (8 lines per
bank with byte masks, merged byte by byte) are flops.

Bank RAMs
---------

The bank testbench flips bits in the two bank RAMs and reads them back, so
their layouts are fixed here. The tag RAM (``u_tag_pipe.u_tag_ram`` in the
bank) has one row per set of the bank. Way *w* holds its codeword at bits
[w*43 +: 43] in the large build and [w*45 +: 45] in the small build. The
data RAM (``u_data.u_ram``) has one row per line, at set * ways + way, with
each granule's check bits placed above its data.

=============================  ===============  ===============
Field                          Large            Small
=============================  ===============  ===============
Tag word, bias                 bit 0            bit 0
Tag word, poison               bit 1            bit 1
Tag word, MESI state           [3:2]            [3:2]
Tag word, tag                  [35:4]           [37:4]
Tag word, check bits           [42:36]          [44:38]
Data row, granule *g* data     [72g +: 64]      [72g +: 64]
Data row, granule *g* check    [72g+64 +: 8]    [72g+64 +: 8]
=============================  ===============  ===============

The state is encoded I = 0, S = 1, E = 2, M = 3, and a bias bit of 1 means
device. An all-zero word has all-zero check bits, so it is a clean invalid
entry and a zero row is a clean row.

Bank handshakes
---------------

The bank and the shared units it talks to keep these timings:

===========================================  ==================================
Event                                        Timing
===========================================  ==================================
``vb_alloc`` after the grant is used         1 cycle (grant used at stage 5)
``vb_data`` after ``vb_alloc``               2 cycles
Receive pool note after the H2D data         3 cycles
Pool data after the pool read handshake      2 cycles
H2D response at its owner                    1 cycle after arrival
Bias lookup hit, answer after the handshake  3 cycles, at most 16 in flight
Snoop or self-snoop answer after the take    6 cycles (stage 5 and a register)
Forwarded line after its answer              2 cycles
``release_valid_o`` after a tracker frees    2 cycles, more when several free
                                             together
``maint_done_o`` after the pass's take       6 cycles, 8 for a scrub of a valid
                                             way, the cycle after the GO-E for
                                             ``MOP_OWN``
===========================================  ==================================

- The bank masks the victim-buffer grant it has used until the grant drops
  or names another entry, so one grant is never used twice. The victim
  buffer gives a bank a new dirty grant only once the bank's last dirty line
  is written into its RAM.
- A request parked on a victim entry is woken when the entry's address
  leaves ``vb_view_i``. The retire pulse is not used.
- Pool data, write data and bias answers are matched by line buffer index or
  by tag, so they may come at any latency and in any order.
- ``hbm_rsp_ready_o`` is high while two or more line buffers are free, or
  while the line shown belongs to a write miss that already holds its
  buffer. It depends on the ID of that line, which the device memory
  interface holds stable until the handshake.
- A poisoned bias table read still answers every lookup that waits on the
  word, and the word is not cached.
- ``SNR_VICTIM`` and a park on a victim entry name the entry by its place in
  ``vb_view_i``, which is how the victim buffer numbers its entries for
  snoops. In the small build the fifth place is notice index 16.
- ``err_data_o`` carries the data-array errors and the poisoned HBM fills
  (ERR_POISON_IN, ESRC_HBM) through a 16-entry queue, which a data error
  bypasses when it is empty. Events of one cycle beyond the first are held
  in a register for a cycle and queued from there, so the queue write sees
  no source logic, and a lone event still reaches the output register in
  one cycle. An HBM read answered SLVERR or DECERR reaches
  the bank only as poison, so it is logged as poisoned input. Poisoned H2D
  data is logged by the host link interface, not by the bank.

Bank pass ports
---------------

Besides the port requests, a bank takes three kinds of pass from the engines
around it. Each has a valid/ready request, and the bank answers every
accepted request exactly once. Answers carry no ready, because every engine
keeps room for the answers of the requests it has in flight.

Each of the three ports has a one-entry input buffer in front of the
arbiter, so that its ready is a register and not the arbiter's grant. The
grant depends on the class ages, the snoop's set drain and every other
class, and as a ready it missed the output budget once the latency of the
bank's clock tree was counted.

- The ready is high while the buffer is empty and the bank is initialized.
  It rises in the cycle after ``init_done_o`` and is low in the cycle after
  a request is stored.
- The arbiter sees the buffered entry when there is one, and the port
  otherwise. A request that the arbiter takes in its handshake cycle goes
  straight to stage 1 as before. One it does not take is stored, and the
  arbiter takes it from the buffer later.
- Everything the arbiter reads of a pass (valid, operation, the snoop's
  marked flag by slot, the line-busy compare, the wait-buffer room of a
  self-snoop or maintenance pass) comes from that presented entry. The
  arbiter therefore sees the same candidates in the same cycles as it did
  with the ready taken from the grant. An engine behind a stored request
  can hand its next one over in the cycle after the stored one is taken,
  which for the host memory engine's request register is a cycle earlier
  than before, because its own handshake came first.
- A request is accepted at its port handshake and enters the bank's order
  of its line when the arbiter takes it. The answer timings of Bank
  handshakes count from the take. A stored request reserves nothing. A self-snoop takes its
  kept wait-buffer entry when the arbiter takes it, and until then it waits
  in the buffer as it waited at the port.
- The maintenance port stays closed from its handshake until the pass's
  done pulse, so one pass at a time is held or in the pipeline. Its ready
  register is cleared by the handshake and set again by the done pulse, and
  the next pass can be taken in the cycle of ``maint_done_o`` as before.
- A reset drops a stored request with everything else in the bank.

Assertions check that a full buffer is never written, that no ready is high
before ``init_done_o``, that a presented entry that is not taken stays as it
is, that every accepted request is either stored or has entered stage 1
until it is answered, and that at most one maintenance pass is stored or
running.

Snoops (snoop engine, ``snp_*``) enter the arbiter at the highest priority
and need no wait-buffer entry. A snoop sent back for a replay waits for its
set to drain first (Pipeline rules). Each accepted snoop gets one
``snp_rsp_o`` when it leaves stage 5, or later when its data is read:

- ``SNR_ANSWER`` with the response of the snoop table. The bank has changed
  the line's state, and when ``data`` is set one ``snp_data_o`` with the same
  slot follows (it may come in the same cycle), poisoned where the line is.
- ``SNR_VICTIM`` names the victim-buffer entry that holds the line, and the
  bank has changed nothing. The snoop engine asks the victim buffer. The
  entry is named by its position in ``vb_view_i`` (dirty victims first, then
  clean-evict notices), which in the small build differs from the victim tag
  numbering that grants and allocations use (notices from 16).
- ``SNR_WAIT`` names the tracker the snoop must wait for (GO held and not yet
  installed, or a write lock), and the bank has changed nothing. A snoop of
  a line under a self-snoop lock is a snoop of a device-bias line and is
  answered RspIHitI at once. The snoop engine issues the snoop again after a
  ``release_valid_o`` pulse for that tracker in the same cycle as the answer
  or later.
- ``SNR_RETRY`` is answered when an older action on the set replayed the
  snoop, when its tag row had an error, which stage 5 rewrites, or when a
  SnpCur keeps an M line that may owe a poison mark and the fix-up queue
  has no room. The snoop is issued again. After a replay its next pass
  finds its set drained, so an older action does not replay it twice in a
  row (``snoop_set_replay_a``).

``release_valid_o`` pulses with a tracker index when that tracker installs
its line, gives up a lock or frees. The free is registered from its cause,
so the pulse leaves two cycles after the install pass or the lock drop
unless other pulses wait. The pulse of a tracker that held snoops (GO for
an install, or a write lock) is urgent, since the wake bound of a parked
snoop runs from the install. Urgent and other pulses each have a round-robin
pick and take turns while both wait, so every pulse leaves within twice the
tracker count of cycles. Installs can free a tracker every cycle, and a
plain turn in such a burst leaves an urgent pulse waiting beside the next
install's. An urgent pulse that a pick has passed over therefore goes ahead
of newer urgent pulses, and one passed over twice ahead of those, so the
burst's pulses leave in order and each plain turn delays them by one cycle.
The snoop engine's wake count takes 4 cycles from the install to the pulse,
which holds while at most two plain turns fall in one burst
(``urgent_lag_a``). A GO given to the bank in cycle c is seen
by every snoop that the bank accepts in cycle c + 1 or later.

Self-snoops (host memory engine, ``ss_*``) are host memory accesses of
device-bias lines. They use the two trackers and two wait-buffer entries per
bank kept for them, and may park inside the bank (behind a fill in flight,
a lock or a victim entry of the line). Each gets one ``ss_rsp_o`` when it is
performed. A read leaves the line as it is, and sets ``m_data`` when the line
is M, followed by one ``ss_data_o``. A read of a line that is not M holds a
tracker as a lock on the line (``locked``, ``lock``) until ``ss_unlock_i``
names that tracker. A write invalidates the line, sets ``m_data`` with data
when it was M, and always holds such a lock.

Maintenance passes (maintenance engine, ``maint_*``) come one at a time per
bank, by line address or by set and way. ``MOP_FLUSH`` and ``MOP_INVAL``
remove the line (a line-address pass waits for a tracker of the line
first), ``MOP_SCRUB`` checks the tag row and the data of one way, and
``MOP_OWN`` takes a tracker that sends a flip's RdOwnNoData. ``maint_done_o``
pulses once per pass when it is finished: the line or way is removed and any
victim entry allocated, the scrub is done, or the RdOwnNoData has its GO-E.
Victim retirement is watched by the engine on ``vb_view_i``. The engine's
command done pulse to the registers is registered off its finish decision,
and ``busy_o`` stays high through it, so MAINT_STATUS never shows a command
neither busy nor done.

Inside the bank the three kinds are pipeline operations like any other:

- A snoop looks at the tracker of its line in stage 5, with the tracker's
  state of that cycle, so a GO that reaches the tracker before the snoop's
  stage 5 is seen. A tracker that has freed, or been taken for another line,
  since the stage-3 lookup is ignored. The victim entry is checked again in
  stage 5 in the same way.
- A snoop that changes the tag row has the tag slot like any writer and
  replays younger operations of its set. A snoop that reads the data array
  counts as a read for the order check of stage 4. An uncorrectable granule
  in an M line sends the line poisoned. After RspVFwdV the poison mark is
  queued as a fix-up in the room the snoop took at stage 5.
- A self-snoop passes the parked entries of its line only when every one of
  them waits for a free tracker. Otherwise it parks at the tail of the line.
  A parked self-snoop is offered ahead of the entries before it once every
  one of them is parked for a free tracker. It keeps its place in the line
  until it leaves, one cycle after it is freed at stage 5.
  A self-snoop write that finds no free tracker, kept trackers included,
  parks until one frees.
- The trackers of self-snoop locks and flip steps send no pass and take no
  line buffer. A self-snoop lock frees on ``ss_unlock_i``, and a flip tracker
  frees on its GO-E.
- A set-and-way pass carries its set in the line address with a zero tag, so
  its stage-3 lookups are meaningless and are not used. It waits for a
  tracker that reserves its way, except a scrub, which only reads.
- A scrub of a valid way takes a line buffer in stage 5 and parks when none
  is free. A single-bit data error moves the corrected line into the buffer
  and queues a rewrite fix-up, which holds back writers of the line like a
  poison mark. The fix-up writes the line back only if it still hits in the
  same way, and it leaves the tag row alone. A rewrite that finds the queue
  full, or an entry of its line, is dropped and found again on the next
  patrol. An uncorrectable granule queues the same fix-up as a read, so a
  clean line is invalidated and a dirty line marked poisoned.

Budgets
-------

============================  ================================================  ========
Target                        Path                                              Cycles
============================  ================================================  ========
Idle read hit, first R beat   AR at 0, AR register 1, ingress split 2,          12 of 12
                              crossbar 3, arbiter 4, tag stages 5 to 9, data
                              stages 10 and 11, return pick into the R
                              register 12
Snoop response, idle          Snoop in 0, snoop table 1, issue register 2,      11 of 16
                              arbiter 3, tag stages 4 to 8, snoop table 9,
                              response register 10, D2H register 11
============================  ================================================  ========

Snoops win the arbiter, the pipeline never stalls after stage 1, and the
response channel carries only snoop responses, which is what the 48-cycle
99th-percentile figure rests on. For bandwidth, 400 ns of host latency is
213 cycles and a tracker lives about 235 cycles from allocation to install,
so 256 trackers and 256 port read slots keep about one line per cycle in
flight. The 32-entry receive pool covers a credit loop of about 9 cycles plus
up to 28 cycles of GO lag at 0.85 line per cycle. The 85% figure needs
RdShared to be answered GO-S, so streaming reads evict silently and the
request channel carries only reads.

Each stage is budgeted at about 1.6 ns of logic at the slow corner. For that
reason the tracker and victim lookups have a stage of their own, the victim
way is chosen in stage 4, and the data SRAM read shares its stage only with
the syndrome (0.22 ns clock-to-output plus about 0.6 ns of XOR tree) and
the decode of its error flags. The flags are registered there, because the
uncorrectable flag decides in the correct stage whether a reader replays
into the wait buffer.

These are planning figures. The measured ones come from ``make test``
(idle read hit 12 cycles, idle snoop response 12 cycles) and ``make synth``,
which shows the stage budgets missed at the slow corner (the README lists
the figures).
