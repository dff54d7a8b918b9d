Line protocol models
====================

The ordering and replay rules between the tag pipe, the MSHRs, the write-back
buffer and the memory write tracker are checked in two Murphi models before
the RTL of those units is written. ``model/fl_line_msg.m`` describes the
protocol at message level, one atomic step per lookup-to-commit pass.
``model/fl_line_pipe.m`` describes one tag pipe cycle by cycle, with the stage
registers, the tag write buffer, the owners' answers registered for stage 5,
their promises and the pipe's credits. ``model/run.sh`` generates each model
with rumur, compiles the checker with ``cc -O2 -mcx16`` and runs it under a
300 s limit. It fails on any error, on an unproved liveness property, on a
cover that is never reached and on a run past the limit. ``MODEL_THREADS``
sets the checker's threads (every hardware thread by default),
``MODEL_TIME_LIMIT`` the limit, and run names given as arguments select those
runs. ``make model`` calls it, outside CI.

Both models check the same properties:

* one MSHR per line
* never two dirty copies of a line across the tags, MSHRs and write-back
  buffer, and at most one write of a line in the memory write tracker
* a read returns the latest committed write of its line (a version number
  per line, see below)
* writes to one line commit in arrival order (R1)
* memory holds the latest version of a line whenever no dirty copy exists
* no deadlock (rumur's stuttering check), and from every reachable state a
  state in which every accepted request has been answered is reachable
  (rumur ``liveness``, which is AG EF)

The message model also states two parts of the dirty-copy rule as invariants
of their own, so that a trace names the one that broke: a line that is dirty
in the tags has no live write-back buffer entry, and no line has two live
entries. The write-back buffer lookup relies on both.

Versions
--------

Every line carries a version number. A write takes the next version at the
point where it commits: the hit, the full-line allocation, the buffer push,
or the merge into an MSHR. A write merged into an MSHR is committed only
tentatively, and a failed fill puts the line back to the MSHR's base version
(the version when the MSHR was allocated). A partial write is only correct on
top of the version before it, so a partial merge at the fill or in memory
asserts that the line underneath carries the base version. Each copy of a
line (way, MSHR data, buffer entry, tracker entry, memory) holds the version
it contains. A read answer is compared with the line's latest version at the
moment of the answer. Because every request to a line with a live MSHR merges
or is refused, and a write may not merge behind a waiting read, this is the
version the read was serialized against. Versions and write tickets are
bounded by the number of writes per line (``MAX_WRITES``).

Message model
-------------

Contents and sizes (``fl_line_msg.m``):

.. list-table::
   :header-rows: 1

   * - Item
     - Size
   * - Lines, all in one set
     - 2
   * - Ways
     - 1
   * - Partitions
     - 2 (partition 0 may allocate the way, partition 1 has an empty way mask)
   * - Demand request slots
     - 2 (read, partial write or full write, any line, any partition)
   * - Prefetch probe source
     - 1 (partition 0)
   * - MSHRs
     - 2, demand reservation 1, quota 2 for partition 0 and 1 for partition 1
   * - Write-back buffer entries
     - 2, high watermark 2, quota 2 for partition 0 and 1 for partition 1
   * - Write tracker entries
     - 2
   * - Writes per line
     - 2

The model contains demand reads, partial and full writes, hits, merges into
an MSHR, allocation with a dirty victim, the no-allocate read (through a
no-allocate MSHR) and the no-allocate write (a buffer entry), prefetch
probes, fills from memory and from the buffer with ownership transfer, fill
errors with their fill-side update, refusals with a wake event, the stage-5
wait of a pool shortage, urgent entries, and clean or clean-invalidate by
range with its done condition. The memory answers reads at any time after the
AR and performs each write with its B at any time, so writes of different IDs
complete in any order and reads are not ordered against writes. fl_mem sends
an urgent entry ahead of reads, a demand AR ahead of a prefetch AR, and a
non-urgent write only when no read is waiting or the buffer holds the high
watermark. It holds a read or write of a line that has a write in the
tracker.

A read stream of another partition can start at any time and never stops.
While it runs a demand read is always waiting at the memory port. This is the
saturation of R4 and S2 in the smallest form, and it is what makes an entry
or a prefetch read that nobody promotes wait forever.

A clean walks the lines as clean-invalidate does, but a line it meets in
the tags stays valid. A dirty line is pushed as a held maintenance entry and
the way keeps the line, clean and with the same version. A read that hits the
line while the entry is live is answered from the way. A write that hits it
is refused with the buffer wake event and marks the entry urgent, which
stands for the grace period after which fl_wbb makes a full entry met by a
lookup urgent. The write hits once the entry has been sent. A cover fails
the clean run unless it reaches a write parked on a clean line beside the
line's entry. Without the refusal the write sets the dirty bit beside the
entry, and an eviction of the line then pushes a second entry of it (see
Deliberate test faults).

The model runs in three configurations. ``line_msg`` is the file as written,
with two request slots and no maintenance. ``line_msg_maint`` sets one
request slot and enables clean-invalidate, because both together exceed the
time limit (over 73 million states at 300 s). ``line_msg_clean`` is
``line_msg_maint`` with a plain clean in place of clean-invalidate
(``MNT_INVAL`` false). Each run holds one kind of walk, so a clean and a
clean-invalidate never meet in one run.

Pipeline model
--------------

Contents and sizes (``fl_line_pipe.m``):

.. list-table::
   :header-rows: 1

   * - Item
     - Size
   * - Sets
     - set A (two lines, one way) and set B, both in tag bank 0
   * - Request slots
     - 2 (read or partial write), slot 0 in partition 0 and slot 1 in partition 1
   * - Other traffic
     - set-B hits (read bank 0, no tag write), prefetch probes of partition 1
       to the second line
   * - Stage registers
     - stages 2 to 5, each with its stage-2 lookup (matching MSHR, buffer
       entry) and the free events seen since
   * - Stage-5 registers
     - the stage-4 decision, whether it pushes to the write-back buffer, and
       the owners' registered answers (MSHR answer with its entry, answer on
       the named buffer entry, write-back room answer)
   * - Tag write buffer
     - 2 entries with age
   * - MSHRs
     - 2, quota 1 for partition 0 and 2 for partition 1, probe reservation 1
   * - Write-back buffer
     - 1 entry and its credit, regranted one clock after the entry is free
   * - Write-back room
     - 1 per partition, taken by a push and returned by the B of its memory
       write
   * - Bank queue
     - 1 slot for stage-5 data operations, returned at any time after its fire
   * - Prefetch tokens
     - 1 for partition 1, reloaded at any time after it is spent
   * - Other pipe
     - one MSHR candidate per clock, of partition 0, partition 1 or a probe,
       for a line of another set (``line_pipe_pipes`` only)
   * - Writes per line
     - 1 (2 in ``line_pipe_writes``)

One rule is one clock. Its argument is the stage-1 arbitration result (a
slot, a set-B hit, a fill-side update, a probe, or nothing), so every
arbitration order is explored. Within the clock, fills write the bank, answer
their targets and release the MSHR, unless a merge promise freezes the MSHR.
Stage 5 then commits, holds or leaves, and the other pipe's stage 5 does the
same. The tag write buffer ages and drains its oldest entry if stage 2 did not
read the bank, and the pipe advances unless stage 5 holds. Stage 1 blocks set A
while set A is in stages 2 to 5 or in the tag write buffer, and issues a bubble
when an entry is two cycles old or blocks the request at stage 1. At the end of
the clock the owners register their answers, for a held stage 5 first and then
for the request that has just entered stage 5, on their state after the
clock's own events. Between two answers of one kind the pipe judged first is a
rule argument. Arrivals, memory answers (good or error), buffer sends, write
B responses, bank slot returns and token reloads happen between clocks.

Stage 5 decides from the stage-4 decision, the registered answers and the
credits alone. A refusal cause (``NAK_PART`` or ``NAK_LINE`` of the MSHR
answer, ``NAK_LINE`` on the named entry, ``NAK_PART`` on the write-back room)
refuses at once, even when another answer asks for a wait. An MSHR
``NAK_POOL`` or a missing write-back credit holds stage 5, and is refused with
an immediate retry when a fill-side update is waiting. A missing bank slot
holds stage 5 and is never refused. A probe goes back or is dropped on any
refusal and holds only for the credit or the bank slot. A refusal wakes its
slot at once when the matching free event was seen since stage 2, and
otherwise parks it until the next such event.

A promise stands from the answer until its request commits or leaves. A
promised MSHR is off the free list and counts against its partition's quota,
and for a probe against the partition's token. An MSHR with a merge promise
starts no fill, sends no fill-side update and is not freed. A buffer entry
named by a promise is not sent to memory. An allocation or room promise that
ends unused raises the free event of its owner.

Besides the properties that both models check, the pipeline model checks:

* an entry promised to stage 5 is free, and never promised to both pipes
* no partition holds and is promised more MSHRs than its quota
* an MSHR with a merge promise stays live for its line and starts no
  fill-side update
* a buffer entry named by a promise stays live for its line
* no prefetch token is promised twice
* every parked request has a free event to come (an MSHR in use or promised,
  a buffer entry, a memory write in flight, or a room promise)
* at each commit: a fired MSHR command holds a promise, a push has a credit and
  room, a data operation has a bank slot, and a probe has a token

The model runs in five configurations:

.. list-table::
   :header-rows: 1

   * - Run
     - Changes from the file
     - Passes
   * - ``line_pipe``
     - none
     - invariants, deadlock, liveness
   * - ``line_pipe_writes``
     - two writes per line, no probes
     - invariants, deadlock, liveness
   * - ``line_pipe_drain``
     - set-B hits, no probes
     - invariants, deadlock
   * - ``line_pipe_pool``
     - three lines in set A, reads only
     - invariants, deadlock, liveness
   * - ``line_pipe_pipes``
     - the other pipe, reads only
     - invariants, deadlock

With two lines and two MSHRs every miss finds the MSHR of its line to merge
with or be refused by, so the pool is never empty when a request needs an
MSHR. ``line_pipe_pool`` has three lines, where a miss can wait in stage 5 for
the pool while a probe and the other slot hold both MSHRs.

Cuts
----

These are left out of both models, and are covered by other checks or stated
as a gap:

* retained lines, adoption and retained release
* tag ECC, data ECC and poison (poison lives only in the data check bits, so
  it changes no tag state that these models track)
* merge-slot limits (eight targets never fill with two slots)
* the 32-cycle aging of stage-1 arbitration (every order is explored instead)
  and fl_pfe's stream table
* the data-bank port, fill-versus-pipe bank priority and the victim read
  before a fill write (a victim's data is taken at its commit)
* the read reorder buffer and the B ordering of bursts (one line request per
  slot)
* maintenance by set and way, by partition, flush and the other operations,
  and a walk over more than two lines. Clean and clean-invalidate are in the
  message model only, with one request slot.
* a set/way clean that pushes a line whose MSHR still waits on its targets.
  The clean by range of the model waits for the MSHR, so a write that hits
  such a line beside the entry is not modelled. The tag decision unit proof
  covers its refusal, which is keyed ahead of the merge.
* in the pipeline model the write tracker and memory ordering (a buffer entry
  is written to memory atomically, one memory write is in flight at a time),
  full-line writes, no-allocate full writes and partition 1's empty mask
* the message model takes a lookup and its commit in one step, so it cannot
  lose a free event between them (the pipeline model checks that)

The pipeline model also leaves out these parts of the registered commit:

* the second pipe's own stage 5 beyond its MSHR answers. Its lines never
  meet set A, it pushes nothing and merges nothing, and it never holds for a
  credit. It runs only in ``line_pipe_pipes``.
* the lag of the partition counts in ``fl_qos``. The model's answers count
  MSHRs and write-back room exactly, which is what the answer reaches by
  adding the allocations not yet counted and the registered release. The
  ``NAK_POOL`` that a room of zero with a registered release gets, and the
  write-back room's ``NAK_POOL`` (units charged in the cycle before, promises
  of the other pipe), never arise.
* the quota wait (``axs_quota_wait`` and the MSHR owner's waiting mark after a
  ``NAK_PART`` leave), and the stage-5 drop of a probe of a waiting partition
* merge-queue room (``NAK_POOL`` on a merge) and targets full
* the stage-4 read queue. A read hit is checked at stage 5, so the wait of a
  stage-5 bank operation or MSHR command behind a queued read of its set,
  and the blocking of stage 1 on such a read, are not modelled.
* the stale check of the partition controls and the maintenance range of a
  probe
* tag write buffer room. Set blocking keeps the buffer empty when a request of
  set A reaches stage 5, which the model asserts, so no commit waits for room.
* the difference between a probe sent back and a probe dropped, which the
  model does not retry
* liveness in ``line_pipe_drain`` and ``line_pipe_pipes``. With its liveness
  pass, ``line_pipe_pipes`` passed once in 215 s on two threads, too close to
  the limit for ``make model``.
* writes beside the empty pool of ``line_pipe_pool``. Three lines with one
  write each, without the bank slot and the room, passed 3.5 million states in
  527 s on one thread with 286,000 states still queued.

Results
-------

Measured with rumur 2025.02.02 by ``model/run.sh``. The 2-thread times are
from two ``make model`` runs with ``MODEL_THREADS=2`` on a two-core machine,
and for the message model also from two earlier runs. The second ``make
model`` run, with all eight runs, took 14.5 minutes. The first had no
``line_pipe_pipes``, which ran alone instead. The 1-thread times are from
single runs of the same configurations. The 8-thread times of the message
model are from two runs on an 8-thread machine. Times include the liveness
pass where the run has one.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time, 8 threads
     - Time, 2 threads
     - Time, 1 thread
   * - line_msg
     - 2,801,980
     - 12,581,166
     - 48 to 56 s
     - 143 to 177 s
     - not run
   * - line_msg_maint
     - 2,958,052
     - 13,317,808
     - 53 to 63 s
     - 134 to 166 s
     - not run
   * - line_msg_clean
     - 2,984,440
     - 13,528,652
     - not run
     - 122 to 169 s
     - not run
   * - line_pipe
     - 1,199,129
     - 6,468,787
     - not run
     - 99 to 105 s
     - 183 s
   * - line_pipe_writes
     - 1,860,738
     - 6,288,058
     - not run
     - 125 to 146 s
     - 290 s
   * - line_pipe_drain (no liveness pass)
     - 2,039,220
     - 9,125,788
     - not run
     - 85 to 107 s
     - 247 s
   * - line_pipe_pool
     - 42,876
     - 191,414
     - not run
     - 2 to 3 s
     - 7 s
   * - line_pipe_pipes (no liveness pass)
     - 429,132
     - 11,568,626
     - not run
     - 93 to 139 s
     - not run

A variant of ``line_msg_maint`` that chooses the walk kind at each start,
clean or clean-invalidate, passed once with 4,428,588 states and 20,387,440
rules fired in 262 s on two threads. That is too close to the limit, so the
two kinds run apart.

The first version of the pipeline model, with probes to both lines and a
partition chosen per request, did not finish its liveness pass in 300 s
(14.7 million states). It was cut to one probe line and a fixed partition
per slot. Before the registered commit, ``line_pipe`` held two writes per
line, set-B hits and probes in one run of 7,943,110 states (183 to 196 s on
8 threads), and ``line_pipe_pool`` had writes (14,957,484 states without
liveness). With the answers and promises added, the same sizes passed
8.4 million states in 387 s on two threads with the queue still full, so the
features were split over the runs above.

Coverage of the review findings
-------------------------------

.. list-table::
   :header-rows: 1

   * - Rule
     - Model
   * - R1 same-line write issue block
     - both (order assertion at commit)
   * - R2 ownership transfer and tracker hold
     - message model
   * - R3 stage-5 re-check and carried free events
     - pipeline model (the owners' answers and promises in place of the
       re-check)
   * - R4 urgent partial entry
     - message model
   * - R8 forced drain of the tag write buffer
     - pipeline model
   * - R9 stage-5 wait, refused for a fill-side update
     - pipeline model (``line_pipe_pool`` for the MSHR pool, ``line_pipe``
       for the write-back credit), message model for buffer room
   * - S1 ownership only on allocation, copy on no-allocate read, refusal of a
       no-allocate write
     - message model
   * - S2 promotion of an unsent prefetch read
     - message model
   * - S3 maintenance done
     - message model (``line_msg_maint``)
   * - S5 write-back quota refusal
     - message model
   * - H1 write hit refused beside a clean's buffered write-back
     - message model (``line_msg_clean``)
   * - Registered stage-5 commit: answers a cycle ahead, promises, the frozen
       fill, credits, causes ahead of waits, a held stage 5 answered first
     - pipeline model (``line_pipe_pipes`` for the MSHR answers of two pipes)

Protocol faults found
---------------------

Three faults of the rules as planned were found. Each trace is given in
short, with the rule change that the models now check and the directed test
it should become.

**P1. A refusal on the write-back quota can wait forever.** Partition 1
writes line 1 with no way to allocate, so a partial entry takes its only
buffer quota. Its next write, to line 0, is refused on the quota and waits
for an entry of the partition to be sent. A read stream of another partition
then keeps a read waiting at the memory port, the buffer stays below the high
watermark, and the entry is never sent. A write of partition 0 to line 0 is
held behind the refused write by R1, so it hangs as well.

*Rule change.* A request refused on its partition's write-back quota marks
every buffered entry of that partition urgent, as R4 does for the entry that
a refused miss waits on.

*Test.* Partition 1 with an empty way mask and a write-back quota of one
entry writes 16 bytes to line X and then 16 bytes to line Y. Partition 0
writes a full line to Y and keeps 32 single-line read misses outstanding to
other lines throughout. Expected: both writes to Y complete within the
watchdog, and a read of Y afterwards returns partition 0's data.

**P2. A buffer entry cancelled by ownership transfer wakes nobody.**
Partition 1 writes a full line 0 with no way, taking its only buffer quota.
Its partial write to line 1 is refused on the quota. Partition 0 then writes
a full line 0, allocates the way and takes the entry over. The entry leaves
the buffer without being sent, so the send event that the refused write waits
for never comes.

*Rule change.* An entry that leaves by ownership transfer raises the same
free event as an entry taken by fl_mem.

*Test.* Partition 1 (empty way mask, write-back quota one) writes a full line
X, then a partial line Y. Partition 0 writes a full line X before the memory
port may send any write (memory AW held off). Expected: the write to Y
completes with no further traffic, and memory receives Y once with partition
1's bytes.

**P3. Clean-invalidate can report done while memory is stale.** A full line
0 sits unsent in the buffer. Clean-invalidate walks line 0, finds no tag and
leaves the entry. A read of line 0 by a partition that allocates then takes
ownership of the entry (S1), cancelling it and installing the line dirty. The
walk ends with no write-back buffered or outstanding, so S3 declares done
while memory holds the old data of line 0.

*Rule change.* An entry pushed by a maintenance request, or found by one for
its line, is held: a miss that finds a held full entry is refused and marks
the entry urgent, as for a partial entry. A no-allocate read still copies the
data. The hold ends when the entry is sent.

*Test.* Write a full line X by a partition with an empty way mask. Start a
clean-invalidate of the range that holds X and, in the same cycle window, read
X from a partition that allocates. Expected: MAINT.DONE is set only after
memory has acknowledged the write of X, and memory holds X's data at that
point.

Decisions
---------

These rules were needed to write the models and belong in the specification.

* A write that merges into an MSHR that owns a way sets the way's dirty bit
  by a tag write at its commit. The fill writes no tag.
* A demand write that merges into an unsent prefetch read promotes it as a
  demand read does (S2).
* A maintenance request that meets an unsent prefetch read promotes it before
  it is refused. Without this, clean-invalidate waits as long as demand reads
  keep the memory port busy. The message model cannot show this as a failure,
  because its liveness check accepts any path on which a demand read merges
  into the prefetch and promotes it.
* A full-line write that allocates and finds a full unsent entry of its line
  takes it over and cancels it, as a miss does.
* A prefetch probe that finds any buffer entry of its line, a busy way, too
  few MSHRs or no buffer room for its victim is dropped. It never waits in
  stage 5.
* A maintenance request's buffer entry counts against no partition quota and
  waits in stage 5 for pool room.
* A request refused because a fill-side update needs the pipe retries at once.
* A free event in the same clock as the refusal, after stage 5, wakes the
  parked request.
* The write tracker is a resource of fl_mem, not of the tag pipe. An entry
  waits in the buffer until a tracker entry is free, and no request waits for
  one in stage 5.
* A write tracker entry and a newer dirty copy of its line may coexist (the
  tracker hold keeps them in order), so the dirty-copy rule allows one copy in
  the tracker besides one elsewhere.
* The stage-5 re-check compares the MSHR number and the presence of a buffer
  entry with the stage-2 lookup. The tag is not re-checked, because set
  blocking keeps every other tag write of the set out until the commit, which
  the pipeline model asserts.
* With the forced-drain rule two tag write buffer entries are enough (the
  model asserts no overflow), and a tag write leaves the buffer before it is
  seven cycles old (the model's bound, not a measured minimum).

Deliberate test faults
----------------------

Each key rule was broken on a scratch copy of a model to show that a property
fails. The copies are not kept. The pipeline model's switches ``CARRY_EVENTS``,
``FREEZE_MERGE``, ``RELEASE_EVENT`` and ``HIT_MERGE_ANSWER`` break a rule when
set to false. Two of them pass, and the table gives the reason. A pipeline row
that names no run in brackets uses ``line_pipe``.

.. list-table::
   :header-rows: 1

   * - Rule broken
     - Model
     - Result
     - Trace
   * - R1: no same-line issue block
     - message
     - write order assertion, 225 states
     - Two partial writes of partition 0 to line 1 arrive and the younger
       commits first.
   * - R1: no same-line issue block
     - pipeline (writes)
     - write order assertion, 257 states
     - Slot 1's partial write to line 0 arrives after slot 0's, issues first
       and commits first.
   * - R2/S1: ownership fill keeps the entry
     - message
     - never two dirty copies, 1,027 states
     - A full write of partition 1 leaves a full entry, and a read of
       partition 0 allocates and fills from it without cancelling it.
   * - R2: no tracker hold in fl_mem
     - message
     - never two dirty copies, 5,278 states
     - Two no-allocate writes of line 0 are sent one after the other and are
       in flight together with different AWIDs.
   * - S1: no-allocate read cancels the entry
     - message
     - memory is current, 1,129 states
     - A full write of partition 1 leaves an entry and a read of partition 1
       copies it and cancels it, so the data is lost.
   * - R4: refusal does not mark the partial entry urgent
     - message
     - deadlock, 15,885 states
     - A read of a line whose partial entry sits in the buffer is refused
       while the read stream runs, and the entry is never sent.
   * - S2: no promotion
     - message
     - deadlock, 22,738 states
     - Two writes merge into an unsent prefetch read and wait behind the read
       stream.
   * - S5: quota refusal does not mark urgent (fault P1)
     - message
     - deadlock
     - As P1.
   * - Cancelled entry raises no event (fault P2)
     - message
     - deadlock, 292,652 states
     - As P2.
   * - S3: no hold on walked entries (fault P3)
     - message (maint)
     - done assertion, 19,980 states
     - As P3.
   * - H1: write hit beside a live entry not refused
     - message (clean)
     - dirty line beside a live entry, 7,161 states
     - A full write of partition 0 allocates line 0 dirty and a partial
       write to line 0 arrives. The clean pushes line 0 as a held entry and
       leaves the way clean, and the write hits and sets the dirty bit.
   * - H1, with the invariants that fail first removed (dirty line beside an
       entry, two dirty copies, buffered version)
     - message (clean)
     - one live entry per line, 40,797 states
     - As above, and a prefetch probe of line 1 then evicts the dirty line 0
       and pushes a second entry of it.
   * - One MSHR per line: a filling MSHR is not matched
     - message
     - read of an undefined way version, 1,413 states
     - A read finds the way of a line whose prefetch fill is in flight and
       hits before the data is there.
   * - R3: refusal does not carry the free event
     - pipeline
     - every parked request has a wake event, 3,925 states
     - A probe's MSHR of line 1 fills and is freed while slot 0's read of
       line 1 is in stage 3. The read is answered ``NAK_LINE`` in stage 5 and
       parks with no MSHR left to free.
   * - A merge promise does not freeze the fill
     - pipeline
     - merge into an MSHR that no longer holds the line, 3,933 states
     - A probe allocates line 1, and slot 0's read of line 1 hits the way in
       flight and is promised a merge. Memory answers, and the fill answers
       its targets and frees the MSHR in the cycle in which the read commits.
   * - A released promise raises no free event
     - pipeline
     - no error, 1,199,129 states
     - A shortage caused by a promise is answered ``NAK_POOL``, a wait, so
       no request parks on a promised entry.
   * - A tag hit on a line in flight is not answered, as ``fl_msh`` does
     - pipeline
     - no error, 1,156,701 states
     - Stage 5 finds ``NAK_POOL`` and holds one cycle, and the held request
       is answered. The cost is one pipe cycle per such merge.
   * - R9: stage-5 wait not refused for a fill-side update
     - pipeline (pool)
     - deadlock, 18,651 states
     - A probe and a no-allocate read hold both MSHRs, both fills fail, and a
       read of slot 1 waits in stage 5 for an MSHR while the two fill-side
       updates that would free them cannot enter the pipe.
   * - R8: no forced drain
     - pipeline (drain)
     - tag write starved, 15,963 states
     - Slot 0's read miss leaves its tag write in the buffer, and set-B hits
       keep stage 2 on bank 0 so that it never drains.
