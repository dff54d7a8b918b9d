=============
Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it and worked only from the requirements and the plan. Each finding
below is a fault shown with a concrete failing case. Every one held for the
plan, and the plan was changed as given in the fix column. The rules that
result are stated in the interface specification. A finding stays open until
the test or run in the last column exists and passes. The tests are top-level
tests of ``dv/tests.list`` unless the column says otherwise, and the models are
those of the line protocol models document. Rows R1 to R10 come from the first
review and rows S1 to S6 from a second one. Rows P1 to P3 were found later by
the line protocol models, which checked the rules of the reviewed plan. Rows
T1 to T4 come from the review of a later change, which moved the MSHR target
lists from flops into two-port RAMs. That review worked from the
specification, the microarchitecture manual and the change alone. A second
change, which takes the wake events through a register at the slave, was
reviewed the same way. Its cases (an event in the answer cycle, an event in
the cycle before it, events of two classes in turn, reset, and the retry share
of a partition at its quota) showed no fault, so it adds no row. Nor does a
third change, which extends the stage-5 stale check from the way mask to the
retention quota and the prefetch insertion bit. Its cases (a demand miss held
in stage 5 across a RETAIN write, a full-line write refused by the check, a
probe held across a PF write, repeated refusals and set blocking) showed no
fault. Row H1 was found by the slice property checker and the test
``held_entry_write``, and rows H2 and H3 by the review of its fix. Rows M1 to
M4 come from the review of a change that gives range maintenance a fixed start
and end as seen by the prefetcher. Both reviews worked from the specification,
the microarchitecture manual and the change alone. Rows N1 to N3 were found by
the reference model's tests and by the second of those reviews, and rows N4 and
N5 by the review of their fixes. Row Q1 was found by ``random_config_c``. Rows
Q2 to Q7 come from the review of its fix, the quota wait, which worked from the
specification, the microarchitecture manual and the change alone. A second
version of that change, which refused the partition's new misses at the MSHR
owner in rounds instead of holding them at the slave, was reviewed as well and
not built, because its review found a lost wake when a round ended while a
refused line was in the pipe and a retry priority that lines refused on the
write-back room could hold. Rows N6 to N9 come from the review of the fix of
N4. Rows B1 to B13 come from the review of the change that budgets the ports
between the units of the slice, which worked from the microarchitecture manual,
the specification, the constraints and the change alone. Rows V1 to V3 come
from the review of a change that makes the free and release events leave flops
at their owners and picks the next MSHR to answer one cycle ahead. Its
questions on the pick (the engine's own entry is no longer answer-ready once it
starts, and the response and poison are written two cycles before the pick can
take a fresh entry), on reset and on which outputs become flops were answered
in the change and showed no fault. The same change moves the MSHR merge
re-check one cycle ahead of the commit. Its proposed bypass for the pipe's own
stage-5 merge into the entry was dropped, because stage 1 never lets stage 4
hold a set that stage 5 holds. Rows W1 to W6 come from the review of a change
that makes the outputs of the write-back buffer, the memory port, the partition
controls, the registers and the maintenance unit leave registers at the unit
borders, and rows W7 and W8 were found by top-level tests of the built change.
Rows A1 to A17 come from the review of a change that gives lines refused on
WB_MAX the quota wait, limits the reorder entries and write slots of each
partition (ENTRIES), passes a duplicate prefetch line to the partitions that
met it, and registers the slave's offers toward the tag pipes. Rows K1 and K2
come from the review of a change that finds the partition and the pool flags of
the MSHR answer one cycle ahead and parks the request behind a waiting stage 5,
so that the owners' answers no longer reach the enables of stages 2 to 4. Its
questions on what the parking slot carries, on the slot's valid bit and on the
reset of the new flags were answered in the change and showed no fault. The
reviews of these four changes worked from the specification, the
microarchitecture manual and the change alone. Rows R11 to R15 come from the
review of the plan's change that makes stage 5 decide from registered owner
answers, and rows C1 to C8 from the review of its detailed design, which worked
from the specification and the change alone. Its questions on the order in
which a held stage 5 and the next candidate are judged, on whether both bank
queues pass a request through when empty, on the fate of a probe for each
cause, on the candidate's valid bit while stage 4 holds, on credits while the
partial-push register is busy and on the precedence of refusals over waits
were answered in the specification and showed no fault. Rows D1 to D3 were
found by top-level tests of the built change, row D4 by the pipeline model,
row D5 by the performance tests of the large build, row D6 by
``random_config_b`` after the fix of D5, and rows D7 and D8 by the coverage
runs. Rows E1 and J1, two slice hangs with a partition at its least quotas,
were found by random tests at the top-level ports and traced by directed runs.
Rows E2 to E4 and J2 to J4 come from the reviews of their fixes. Row F1, a
lost prefetch line, was found by a directed run, and rows F2 to F6 come from
the review of its fix. Row L1 was found by a run of the isolation stimulus of
Performance with A at the full rate of the slave, and rows L2 to L4 come from
the review of the first proposal to meet it, which proposed the simpler change
that was tried first. Rows L5 and L6 record the two attempts, neither of which
was kept. Rows G1 and G2 come from the review of the change that mends L1,
which worked from the specification and the change alone. Its cases on the
split turn (a long burst of one partition beside single-line reads, a partition
whose retries take every fourth port cycle), on the probe and maintenance paths
of the stage-5 decision, on the data returned by a read that passes a fill and
on a fill passed again after a read-correct-write closed its bank showed no
fault. Row G3 was found by ``quota_hot`` while the change was built, and row G4
by ``slave_rules``, a port-level test written for it. Rows X1 to X11 come
from the review of the change that mends the isolation over A's steady stream:
per-pipe read offer registers and a three-turn history at the slave's read
split, two read slots in stage 1 that let a read of another partition pass a
held-up one, a stage-4 read hit that goes ahead of a fill taken in behind the
fill-buffer head, and an R return that loads either receive-buffer head and
counts a dominant partition. Its cases on same-ID order at R, on two heads of
one ID, on the quota wait count of eight reads, on the lone-read bound, on the
room yield and on the hit latency showed no fault. Rows Y1 to Y7 come from the
review of the fixes of X1, X2, X6 and X7. Its cases on two streaming partitions
at the split and at R, on the retry bound of three, on the one-line bound at R
while a partition is dominant and on a held split that waits for its pipe
showed no fault. Rows Z1 to Z5 come from the reviews of three changes for
timing that keep every port as it was: the successor links of the reorder
buffer, the split slots' ID match flops that take the same-ID compare off the
read allocation, and the split range-end add and second status flops of
maintenance. Their cases (an allocation of one ID in the cycle its
predecessor is loaded into R or finishes there, consecutive allocations while
a link is pending, a freed entry reused while a stale index or match bit names
it, a slot loaded beside an allocation of its ID, two slots of one ID, error
entries, reset, range bases that carry and ranges that clip, and the status
around a start) showed no fault at the ports. Each of these reviews worked
from the specification and the change alone.

.. list-table::
   :header-rows: 1
   :widths: 5 34 11 34 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A partial write W1 to line Y is refused because its partition is at its
       MSHR quota. A later write W2 to Y is already past the slave and commits
       first. W1 is retried and lands on top of W2, so Y ends with the older
       bytes.
     - Data corruption
     - A write line request is issued only when no older write to the same
       line is between issue and commit, so writes to one line commit in AW
       order even across refusal and retry.
     - Test review_r1, the axs unit test, and both line-protocol models
   * - R2
     - Dirty line X in write-back entry E1 fills a new miss, is written again
       and is evicted to entry E2. E1 and E2 go out with different AWIDs and
       memory completes E2 first, so memory keeps the stale data. A full-line
       write allocating while X's write-back is outstanding fails the same
       way.
     - Data corruption
     - A fill from a full unsent entry cancels the entry and installs the line
       dirty. The memory port holds any read or write of a line while a write
       of that line is outstanding, until its B.
     - Test review_r2 (memory completing writes out of order), the mem unit test, and the message-level model
   * - R3
     - A read sees MSHR M waiting at its lookup. M fills, is freed and is
       reused for another line before the read commits its merge, so the read
       is never answered or returns another line's data. The same happens to
       a write-back entry reused between lookup and commit, and to a refusal
       parked after its wake-up event has already fired.
     - Hang, data corruption
     - The commit decides. Each owner re-checks its entry at commit and a
       mismatch becomes a refusal. Free events seen since the lookup travel
       with the refusal, so the retry is immediate.
     - Test review_r3 (same-line read swept across the fill), and the pipeline-level model
   * - R4
     - A partial line sits in the write-back buffer because its partition has
       no candidate way. Another partition streams and reads are always
       waiting, so the entry is never sent, and a read of that line is refused
       for ever.
     - Hang
     - An entry that a refused request or a maintenance step waits on is
       marked urgent and sent ahead of reads.
     - Test review_r4, and the message-level model
   * - R5
     - A narrow WRAP burst of four 32-byte beats at 0x20 visits line 0, line 1
       and line 0 again. One request per line sends the beats as 0x20, 0x00,
       0x40, 0x60, out of beat order.
     - Protocol violation
     - A line request is one unbroken run of beats in beat order. A WRAP burst
       that returns to its first line makes a second request for it.
     - Test review_r5 and test bursts, and the axs unit test
   * - R6
     - Dirty line L takes a double-bit tag error. The way matches nothing, so
       a read of L misses and returns stale memory data with OKAY, and a later
       write creates a second dirty copy.
     - Data corruption
     - The way is marked lost, and every miss in its set is answered SLVERR
       until set/way maintenance clears it.
     - Test review_r6 (injected tag double-bit error)
   * - R7
     - A partial write hits a line with a latent double-bit data error. The
       read-modify-write re-encodes the corrupt word with valid check bits,
       and the line is evicted before the poison update arrives, so corrupt
       data reaches memory unpoisoned.
     - Data corruption
     - A word that decoded as uncorrectable is always written back with a
       reserved check pattern that decodes as uncorrectable.
     - Test review_r7 (injected data double-bit error, partial write, eviction)
   * - R8
     - A miss's tag write waits in the tag write buffer while another master's
       write hits keep reading the same tag bank. The buffer never drains, and
       a read blocked on that set waits thousands of cycles. At 4 sets each
       bank holds one set, so the proof cannot see it.
     - Hang (starvation)
     - An entry that has waited two cycles, or that blocks stage 1, forces a
       stage-1 bubble. The demand-grant property is also proved at 8 sets.
     - Test review_r8, the tag unit test, assertion a_twb_drains in the tag checker, and the pipeline-level model
   * - R9
     - With the MSHR pool saturated, as in the stream test, every refused miss
       costs another pass and a retry through one read-issue port while freed
       MSHRs sit idle. Throughput falls to 0.5 lines per cycle, and with a
       second port only to 96/113 = 0.849, below the 0.85 target.
     - Target missed
     - Pool-wide shortages wait at the commit stage and a freed MSHR goes to
       the waiting request at once. Only partition and line shortages are
       refused. The prefetcher stops probing at the demand reservation.
     - Test review_r9, tests perf_miss_random and perf_stream (large build), and the pipeline-level model
   * - R10
     - Partition A's 16-line bursts occupy the single read splitter 85% of
       the time. B's single-line hit waits about 7 cycles behind them, a 90%
       latency rise against a 15% limit.
     - Target missed
     - The read splitter takes lines round-robin from up to eight bursts of
       different IDs. The isolation test states each tenant's
       outstanding-read bound.
     - Tests review_r10 and perf_isolation (large build)
   * - S1
     - A no-allocate read finds its line as a full unsent entry of the
       write-back buffer and takes ownership as an allocating miss would. The
       entry is cancelled but the read installs nothing, so the only dirty copy
       is lost.
     - Data corruption
     - Only an allocating miss takes ownership. A no-allocate read copies the
       line and leaves the entry. A no-allocate write that finds a full entry
       is refused until the entry has been sent.
     - Test review_s1, and the message-level model
   * - S2
     - A demand read merges into a prefetch MSHR whose memory read has not
       been sent. Demand reads always go first, so that prefetch read, and the
       demand read waiting on it, can wait for ever.
     - Hang (starvation)
     - A demand merge into a prefetch MSHR, or a refusal caused by one,
       raises that memory read to demand priority.
     - Test review_s2, the msh unit test, and the message-level model
   * - S3
     - MAINT.DONE rises when the walk ends, while cleaned lines still sit in
       the write-back buffer. Firmware resets the block after DONE and the
       data is lost.
     - Data loss
     - DONE waits for the memory B of every write-back that was buffered or
       outstanding when the walk ended, and those write-backs are sent ahead
       of reads.
     - Test review_s3, the mnt unit test, and the message-level model
   * - S4
     - A data error on a read sends a poison update to the tag. Before it
       lands, a full-line write replaces the line with good data under the
       same tag, and the late update marks the good line poisoned.
     - False error
     - Poison is held only in the data array check bits. There is no tag
       poison update.
     - Test review_s4
   * - S5
     - One tenant's dirty evictions fill the write-back buffer. Every other
       tenant's miss with a dirty victim then waits for room, so one tenant
       stalls all of them.
     - Isolation broken
     - Each partition has a WB_MAX quota on write-backs in flight, and a
       request over the quota is refused and retried. The quotas of isolated
       partitions sum to at most the buffer size.
     - Test review_s5, and the message-level model
   * - S6
     - Poisoned lines are excluded from the candidates. A set whose mask ways
       all become poisoned has no candidate, so the partition can never
       allocate there again.
     - Loss of capacity
     - Poisoned lines are ordinary candidates. Poison is dropped with a clean
       victim and written back, logged and queued with a dirty one.
     - Test review_s6
   * - P1
     - Found by the message-level model. A request refused on its partition's
       write-back quota waits for a write-back of that partition to finish,
       but reads are always waiting and the buffer is below its high
       watermark, so that write-back is never sent.
     - Hang
     - A refusal on the write-back quota marks the partition's buffered
       entries urgent.
     - Message-level model, test review_s5
   * - P2
     - Found by the message-level model. An entry cancelled by an ownership
       transfer raises no free event, so a write refused on the quota is
       never woken.
     - Hang
     - A cancellation counts as a free event, as a send does.
     - Message-level model, the wbb unit test, and test review_p2 (memory
       write tracker held full)
   * - P3
     - Found by the message-level model. A clean-invalidate walk passes a
       full unsent entry, an allocating read then takes it over, and at the
       end of the walk nothing is left to wait for, so DONE rises while memory
       is stale.
     - Data loss
     - Entries pushed or found by maintenance are held. A miss that finds a
       held entry is refused and marks it urgent, and a no-allocate read may
       still copy it.
     - Message-level model, the wbb unit test, and test review_p3 (memory
       write tracker held full)
   * - T1
     - A read MERGE into MSHR M commits in the cycle in which the answer
       engine starts on M. The engine copies the old target count, answers
       only the older targets and releases M, so the new read is never
       answered. A write merged in that cycle misses the bank write.
     - Hang
     - No target is ever written into an entry in or after the cycle in which
       its answer starts. The filled flag is set in the cycle after the fill
       or forward enters the merge queue, the stage-5 re-check refuses a MERGE
       into a filled entry with ``NAK_LINE``, and answer-ready rises no
       earlier than two cycles later. No bypass of the RAM is needed.
     - Checker assertion ``a_tgt_write_idle``, unit proof
       ``p_target_write_early``, the msh unit test
   * - T2
     - With the slots in a RAM read only by the answer engine, the lookup and
       the stage-5 re-check can no longer form has-read from the slot type
       bits. A second write to a line then merges behind a read and the read
       returns the newer bytes.
     - Data corruption
     - A has-read flag is kept per entry in flops, set by an ALLOC or MERGE of
       a read and cleared at allocation.
     - The msh unit test, which checks has-read at every lookup against its
       own entry model
   * - T3
     - In the small build each per-pipe list array is 24 x 64 bits and stays
       in flops, so the two arrays double the flops of the lists.
     - Area
     - Accepted. The arrays are built alike in every build, and the RAMs
       table of the microarchitecture manual gives each build's cost.
     - Synthesis of the small build (``make synth BUILD=small``)
   * - T4
     - The change gave the row width as 64 bits and allowed two pipes to write
       one MSHR, which its own per-pipe rule excludes.
     - Documentation
     - Rows are ``TARGETS`` x 8 bits (16 in the formal build), and a row is
       written only by the pipe of its entry's set.
     - Microarchitecture manual, MSHRs
   * - H1
     - A clean leaves dirty line L in a held write-back entry and marks it
       clean, and a write hit makes L dirty again before the entry is sent.
       An eviction of L then pushes a second live entry, the buffer lookup
       ORs the indices of both, and a no-allocate read of L copies the older
       entry and returns data without the write.
     - Data corruption
     - A write that hits a line with a live buffer entry is refused with
       ``WAKE_WBB`` until the entry has left, whatever the MSHR answer. A line
       then never has two live entries.
     - Tests ``held_entry_write`` (every build) and ``reset_all_work``, tag
       checker assertions ``a_dirty_beside_entry`` and ``a_write_hit_waits``
   * - H2
     - The change called a write hit with a live MSHR beside a live entry
       unreachable. It is reachable: a partial write miss allocates L, reads
       merge, the fill is written and the MSHR waits on its targets, and a
       set/way clean then pushes L. A refusal keyed on the hit outcome would
       have missed it.
     - Documentation
     - The refusal and both assertions are keyed on the write, the tag hit
       and the buffer hit, ahead of the hit or merge choice.
     - Tag checker assertions ``a_dirty_beside_entry`` and
       ``a_write_hit_waits``
   * - H3
     - No proof reaches the rule. The slice proofs never start a clean, the
       write-back buffer's unit proof assumes the invariant, and the line
       model has no clean that leaves the line valid.
     - Verification gap
     - Partly fixed. The tag decision unit proof asserts that a write hit
       beside a live entry is refused with ``WAKE_WBB`` and changes nothing,
       and that a decision that sets the dirty bit beside a live entry takes
       or drops it. The message-level line model has a plain clean and
       asserts that a dirty line has no live entry and that a line has at
       most one. Without the refusal the proof fails in its first step and
       the model in 7,161 states. The slice proofs still start no clean.
     - The ``fl_tag_dec`` unit proof, the line model run ``line_msg_clean``
   * - M1
     - Each slice held the range only until its own done, while
       MAINT_STATUS.DONE is the AND over the slices. A stream started by a
       demand in a slice that had finished early prefetched into the range
       before DONE, so lines were valid at DONE with no demand to them.
     - Rule broken
     - ``fl_apb`` registers the AND of the slices' done flags, and every slice
       keeps its range until it is set. The window ends in the cycle after
       DONE first reads 1.
     - Test ``range_prefetch_race`` (two-slice round), checker assertion
       ``a_rng_end``, the mnt unit test
   * - M2
     - The test's window ended at the read of DONE, which can come several
       cycles after DONE rises, so legal prefetches were called errors.
     - Test
     - The check ends three cycles after the last read of DONE as 0.
     - Test ``range_prefetch_race``
   * - M3
     - A line of the range queued in the prefetcher in the last active cycle
       of the range was neither dropped nor marked, so it could be sent into
       the range after DONE.
     - Rule broken
     - The queue entry's dead bit is set at insertion from the inserted line.
     - None beyond the pfe unit test, which does not reach this cycle
   * - M4
     - The fixed start relied on a single initialization cycle in ``fl_mnt``
       that the manual did not state.
     - Documentation
     - The cycle is stated in the specification and the manual and asserted.
     - Checker assertion ``a_rng_start`` in every simulation
   * - N1
     - With SCRUB.INTERVAL 1 a scrub step is due in every cycle and went
       ahead of every walk step, so a set/way, partition or whole-cache
       operation made almost no progress (clean all not done after 200,000
       cycles).
     - Hang
     - A due scrub step and the next walk step take turns when both can
       issue.
     - Tests ``scrub_walk_progress`` and ``scrub_errors``, mnt checker
       assertion ``a_walk_turn``, the mnt unit test
   * - N2
     - A prefetch line sent back for want of a token waited for its
       partition's next token. After PF_TOKENS.N was written 0 it stayed
       queued, held a queue slot and blocked every prefetch of its line.
     - Hang
     - A held line no longer blocks the lines behind it, and every held line
       of a partition that showed no token through a whole span of 65,536
       cycles is dropped in one cycle.
     - The pfe unit test (directed, with a reached check), pfe checker
       assertions ``a_hold_dry_drop`` and ``a_hold_dry_bound``
   * - N3
     - A lost way stays counted for its old owner, so once lost ways are
       cleared and refilled an occupancy count can pass the lines of the
       slice and wrap at the counter's width. The checker bounded the count
       by a limit the specification does not give.
     - Rule broken
     - The events of a cycle are netted and the count then saturates at
       2 x SETS x WAYS - 1. The checker follows the events exactly.
     - The qos unit test (saturation phase), qos checker assertion
       ``a_occupancy``
   * - N4
     - With a small nonzero PF_TOKENS.N, lines that a partition queues beyond
       its tokens come back and wait for its next window, so over several
       windows they can fill the shared 16-entry prefetch queue and pause the
       streams of every other partition.
     - Performance (isolation)
     - A waiting line of a partition without a token is dropped without a
       probe when a ready stream of another partition finds the queue full
       and nothing queued can be sent, and a stream's copy of a line that
       waits for a partition without a token takes over its entry. The
       specification gives the drop as a free outcome. Before the fix a
       partition's stream took 290 to 626 cycles beside such lines in
       ``pf_token_share`` against 174 alone, and after it 176 to 182.
     - ``pf_token_share`` (small build, seeds 11 to 13), the prefetcher's
       unit test (token share case), prefetcher checker ``a_share_drop``
   * - N5
     - With the fixed bound gone, the occupancy checker builds its count from
       the same events as the design, so a spurious or repeated allocation
       event is not caught by it.
     - Verification gap
     - Not fixed in the checker. The reference model catches it wherever a
       test reads OCCUPANCY, and the testbench bounds each slice's sum of
       OCCUPANCY counts by SETS x WAYS plus the UEs of its ERR_COUNT wherever
       it reads them with no traffic running. What stays unchecked is listed
       as a known issue.
     - The register check at the end of every top-level test, which reads
       OCCUPANCY
   * - N6
     - The first version of the N4 fix dropped on any full queue. A stream
       held back by the MSHRs keeps the queue full, so it took another
       partition's waiting lines with nothing gained.
     - Performance
     - The drop fires only when nothing queued can be sent.
     - The prefetcher's unit test (MSHR-bound case), ``a_share_drop``
   * - N7
     - A waiting line of a partition without a token suppresses another
       stream's copy of the same line as a duplicate and is then dropped, so
       neither partition prefetches the line.
     - Performance
     - The stream's copy takes over the waiting entry. The same case with
       the line already in flight as a probe remains and is listed as a known
       issue.
     - The prefetcher's unit test (takeover case), ``a_adopt_part``,
       ``a_adopt_send``
   * - N8
     - The specification still said that a paused stream loses nothing and
       that waiting lines count as duplicates until their partition's next
       token.
     - Documentation
     - Both sentences restate the drop as a free outcome.
     - None
   * - N9
     - That no queue entry is released twice in one cycle rested on timings
       of the dry drop and the hold pick that the manual did not state.
     - Documentation
     - The manual lists every way an entry leaves the queue, and dead held
       lines leave by the share drop. A unit case with a share drop in the
       cycle a dry span ends was not written.
     - The prefetcher's unit test (dead lines case), checker ``a_queue``
   * - Q1
     - A read burst of a partition with MSHR_MAX 1 has its lines refused on
       the quota. Every MSHR release wakes every parked request, but new
       demand misses and prefetches of the same partition reach their commit
       ahead of the woken retries and take the freed slot, so under steady
       traffic of the partition a line can wait without bound (one read
       waited about 20,800 cycles until a register write raised the quota).
     - Starvation
     - A demand line refused on MSHR_MAX is marked until it commits, and
       while a line of a partition is marked the slave offers none of the
       partition's new line requests to the tag pipes and the partition's
       prefetches allocate no MSHR (Quota wait in the specification). Before
       the fix ``quota_wait`` saw an old line wait 16,226 cycles against its
       bound of 3,866, and after it at most 1,008 (seeds 11 to 13).
     - ``random_config_c`` (small build, seed 11) and ``quota_wait``
   * - Q2
     - During a wait, a held partial write of the waiting partition and a
       younger write of another partition to the same line. The same-line
       rule keeps the younger write behind the held one, so the other
       partition's write waits for the whole quota wait.
     - Isolation
     - A held write is offered to its tag pipe when a younger write of
       another partition to its line waits behind it. Full-line writes, which
       need no MSHR, are never held.
     - The slave's unit test (quota section)
   * - Q3
     - Every MSHR release wakes every parked line, and retries were taken
       lowest reorder index first, one in four slots while new lines are
       ready. Lines of another partition at its quota circulate in the low
       entries, so a marked line in a higher entry is never retried, its
       partition's wait never ends, and every new line of that partition is
       held for good.
     - Hang
     - A line refused on the quota wakes only on a release of its own
       partition, also one in its commit cycle, and retries are picked
       round-robin, so a woken line is offered within one pass over the
       buffer.
     - ``quota_wait``, the slave's unit test, the slave checker
   * - Q4
     - The waiting partition's MSHRs are prefetches whose reads wait behind
       other partitions' demand reads at the memory read picker. No MSHR of
       the partition is released while memory is busy, so its wait has no
       bound.
     - Hang (isolation)
     - While a partition waits, its prefetch MSHRs are offered to memory in
       demand order.
     - The MSHR unit test, the MSHR checker
   * - Q5
     - Held read bursts stay in the eight split slots and block every other
       partition's AR, and held writes fill the write slots.
     - Isolation
     - A read burst of a waiting partition is split as usual and each held
       line waits in its reorder entry, so the split slots are free. Held
       partial writes still keep their write slots, which the specification
       states. That a waiting partition can fill the reorder buffer or the
       write slots is listed as a known issue.
     - ``quota_wait`` (the control partition's reads stay within their bound)
   * - Q6
     - The proposed text gave no window for the wait and left held hits of
       the partition inside the 2,000-cycle entry bound of Commit, which a
       wait can exceed. The commit monitor gives no refusal cause, so the
       reference model cannot check the wait.
     - Rule broken (documentation)
     - The specification states the window (from the third cycle after the
       refusing commit to the third cycle after the last marked line's
       commit) and takes held line requests out of the entry bound. The
       slave's checker checks the window. The monitor's refusal cause is not
       added and is listed as a known issue.
     - The slave checker, ``quota_wait``
   * - Q7
     - A miss whose dirty victim is refused on its partition's WB_MAX can be
       overtaken by the partition's newer misses in the same way as Q1.
     - Starvation
     - Fixed by the change of rows A1 to A17: a line refused on WB_MAX is
       marked and its partition waits as for MSHR_MAX.
     - ``wb_quota_wait``, the slave's unit test (quota section, WB_MAX run),
       the slave checker
   * - B1
     - ``fl_dat_bank`` and ``fl_axs_rob`` are laid out in place of their
       units but took none of their units' pairs. The bank's ``dop_go`` had
       the plain 550 ps, so its layout could pass about 1,670 ps from the fire
       to the macro enables where the slice leaves 372 ps.
     - Timing escape
     - Such blocks take their unit's pairs on ports of the same name, and
       ``fl_dat_bank`` has times of its own on the ports that ``fl_dat`` joins
       to the pairs. A pair whose port a unit lacks stops the constraints.
     - ``make synth-unit UNIT=fl_dat_bank BUILD=small``, where ``dop_go`` to
       the macro enables now misses by 166 ps
   * - B2
     - The run with the units as blocks does not check the crossings. Its unit
       ports carry shares that synthesis guesses and no wire allowance, so a
       pair given at one end only, or a split that leaves the wire short,
       passes.
     - False pass
     - ``make synth`` checks every net of ``fl_slice`` between two units: both
       ends take their times from the same pair or both from the plain budget,
       and the arrival is at least 300 ps after the valid time. A pair that
       joins no net fails. The block run is quoted for the slice and the wires
       only. No wire delay is annotated in the block run, because synthesis
       takes none from the constraints.
     - ``make synth``, and three planted faults (a renamed port, a short wire,
       a pair toward another unit) that the check failed
   * - B3
     - ``wbb_wb_inc`` and ``wbb_wb_inc_part`` were asked as a pair valid at
       1,650 ps, but they follow ``tag_bcmd_fire``, which reaches ``fl_wbb``
       at 1,850 ps, which leaves ``fl_qos`` about 42 ps.
     - Timing miss
     - Not granted. They are to leave flops in ``fl_wbb``, with the room
       correction of B4.
     - None yet
   * - B4
     - The proposed fix for a registered ``msh_alloc_evt``, in which
       ``fl_msh`` takes its allocations of the last cycle off
       ``qos_mshr_room``, refuses a demand miss with NAK_PART while 22 of an
       MSHR_MAX of 24 are held, because the room is capped at 2.
     - Wrong quota refusal
     - The rooms are to be sent capped at 4, and the reader takes the minimum
       of the room less its own allocations of the last cycle and 2. The same
       holds for the token and write-back rooms, and ``fl_qos`` counts a
       delayed event in the window in which it was made. Not built in this
       change.
     - None yet
   * - B5
     - The proposed fix for the register read, one APB wait state, breaks the
       zero wait states of the specification, and with the address taken in
       the first access cycle it still misses ``prdata``.
     - Protocol change not specified
     - Not made here. The read data gets no pair, so it must leave flops in
       ``fl_csr``, and the owner of ``fl_csr`` and ``fl_apb`` settles how,
       together with the interface specification. A wait state would need the
       specification, the APB driver and the reset check to change.
     - ``make synth-unit UNIT=fl_csr``, which misses on the read path of
       main's RTL
   * - B6
     - The pairs left out same-cycle answers: the data banks' acceptance of
       the stage-4 read, the slave's ready toward the data returns and
       ``dat_dop_ready``, and the free and release events that follow late
       inputs.
     - Timing miss
     - Pairs for ``dat_drd_ready``, ``axs_dret_ready``, ``dat_dop_ready`` and
       ``wbb_bcmd_nak``. The free and release events leave flops in their
       owners' change. The registered stage-5 commit later removed all four
       pairs, because ``fl_wbb`` answers from flops a cycle ahead, the bank
       queues return slot credits (``dat_dop_credit``, ``dat_drd_credit``) and
       ``axs_dret_ready`` comes from the count of a receive buffer.
     - ``make synth``
   * - B7
     - The slice ports toward ``fl_top`` were taken as registered at 550 ps,
       but ``fl_apb`` drives ``top_reg_*`` from the APB inputs in the cycle,
       so they arrive at 967 ps or later.
     - Timing escape
     - ``top_reg_*`` have their real times as a pair (767 ps and 1,067 ps).
     - ``make synth-unit UNIT=fl_csr``, ``make synth``
   * - B8
     - The rule's text gave ``s_*`` and ``m_*`` 667 ps and left out APB at
       ``fl_top``.
     - Documentation
     - The manual gives every port of ``fl_top`` 667 ps.
     - None
   * - B9
     - The top is synthesized with the slices as boxes whose pins are not
       timed, so ``fl_top``'s side of a pair is checked by no run.
     - Coverage gap
     - Stated in the manual. Not fixed.
     - None
   * - B10
     - Most units are laid out in the formal build, so the tight receiver
       shares (372 ps after the fire, 122 ps after ``tag_fupd_ready``) are met
       in layout only at that size.
     - Coverage gap
     - Stated in the manual. The large and small builds are checked in
       synthesis only.
     - ``make synth``
   * - B11
     - ``tag_rd_ready``, ``tag_wr_ready``, ``tag_prb_ready`` and
       ``tag_mreq_ready`` come from the same stage-1 grant as
       ``tag_fupd_ready``. At its 1,800 ps the slave, the prefetcher and the
       maintenance unit would keep 122 ps.
     - Timing miss
     - No pair given. They miss alone until their owners register them or ask
       for a split.
     - ``make synth-unit UNIT=fl_tag``
   * - B12
     - A room in ``fl_qos`` registered from the current count lets MSHR_MAX,
       WB_MAX or a token count be passed by 2, and the rule that a register
       write takes effect four cycles after the transfer must be counted
       again once ``fl_apb`` and ``fl_qos`` gain registers.
     - Wrong quota
     - Passed to the owners of ``fl_qos`` and ``fl_apb`` with B4. Not built in
       this change.
     - None yet
   * - B13
     - Nothing checks the skew between unit trees built apart or the alignment
       of their median registers, the skew has no figure inside the 300 ps
       wire, the OR of ``wbb_free_evt`` and ``mem_wb_done`` in ``fl_slice`` is
       in no layout, and a pair gives every bit of a bus the same time.
     - Coverage gap
     - Stated in the manual. Not fixed.
     - None
   * - V1
     - A demand miss D waits in stage 5 on an empty pool while its partition
       holds all 96 MSHRs at MSHR_MAX 96. An MSHR of the partition is freed
       and D's pool test passes in the next cycle, but the quota count falls
       only a cycle after the registered release, so D sees a room of zero, is
       refused with the quota bit and starts a quota wait that no request at
       MSHR_MAX caused.
     - Rule broken (quota), target missed
     - ``fl_msh`` adds its registered release back to the partition's room,
       so the room is as current as the free count and a waiting demand miss
       takes the freed MSHR in the same cycle as before. Since the answer
       terms are found a cycle ahead (row K1), the miss of this case takes it
       one cycle later.
     - Checker assertion ``a_part_after_release``, the msh unit test, test
       perf_stream (large build)
   * - V2
     - If ``wbb_wb_inc`` left a flop like the free event, a partition at
       WB_MAX 1 with a room of 1 could push a second victim in the cycle after
       the first, because the room is capped at 2 and lags the push by two
       cycles.
     - Rule broken (isolation)
     - Only ``wbb_free_evt`` was registered in ``fl_wbb`` by this change.
       ``wbb_wb_inc`` later left a flop too, with the room lowered by the
       buffer's own pushes of the last cycle (rows B3 and B4).
       ``msh_alloc_evt`` stays one gate after the commit fire and has no pair
       of its own, so ``fl_msh`` misses its output budget there (``[timing]``
       in the known issues).
     - The qos checker, test perf_isolation (large build)
   * - V3
     - The change cited a wake rule of the interface specification, which has
       none, and left out the manual's text on the commit order of free count
       and room, the MSHR occupancy table and the quota wait's release at the
       answer.
     - Documentation gap
     - The manual's sections Wake classes and carried events, Quota wait,
       Answer engine and MSHR occupancy were rewritten for the new timing. The
       specification is unchanged.
     - None (documentation)
   * - W1
     - The proposed write intake of the memory port took a write before the
       send policy was applied. Under a constant read stream of another
       partition, a non-urgent partial entry was taken, left the buffer and
       could no longer be found by lookups or turn urgent. A read of its line
       then waited behind it for as long as the stream lasted, as in R4 and
       P1.
     - Starvation
     - The policy is applied at the intake's ready, one cycle ahead:
       ``mem_mwr_ready`` is the registered AND of intake room and the
       policy. A write held back stays live in the buffer, and a taken write
       is sent as soon as the tracker and the channel registers allow.
     - The memory port unit test (policy checked at each take),
       ``review_r4``, ``review_p1``
   * - W2
     - A MAINT_STATUS read whose setup cycle directly follows an accepted
       MAINT_CMD write was said to sample DONE as 1, because ``mnt_done`` falls
       only in the second cycle after the write.
     - None (no fault)
     - No change. The start flag of ``fl_csr`` already clears DONE and sets
       SLICE_STATUS.MAINT_BUSY in the cycle after the write. The manual now
       states it.
     - The registers unit test (MAINT_STATUS read with its setup in the cycle
       after the command)
   * - W3
     - With the read data registered from the setup cycle, a PQ_POP read whose
       setup found the queue empty returned 0, but a report pushed in that
       cycle was popped at the access and never returned.
     - Lost error report
     - The pop acts only when the setup cycle saw an entry. Only pops remove
       entries, so the popped entry is the one returned.
     - The registers unit test (report in the setup cycle of an empty pop),
       ``a_pop_nonempty``
   * - W4
     - A write taken from the buffer in the cycle of ``mnt_snap`` leaves the
       buffer unflagged. Unless the intake flags it, ``mem_snap_busy`` stays
       low and DONE can rise with the write still queued.
     - Data loss
     - The intake flags a write taken in the snapshot cycle, and
       ``mem_snap_busy`` covers flagged intake entries.
     - ``a_snap_busy`` in the memory port checker, the memory port unit test
   * - W5
     - A plain register of ``mnt_rng_active`` would move the start of the
       range to the fourth cycle after the MAINT_CMD write, so that a probe
       committing then could allocate into the range.
     - Rule broken
     - The register is loaded from the next phase, so the range still starts
       with the walk. Only the end moves, one cycle later, and it still falls
       in the cycle after the access in which DONE first reads 1, because the
       read returns the value of its setup cycle.
     - ``a_rng_start``, ``a_rng_end``, the maintenance unit test
   * - W6
     - The change left unstated when a register write reaches the partition
       controls, what a read held through reset returns, the specification
       text for the read's sample cycle, and the timing reason for keeping
       ``mem_mrd_ready`` a same-cycle answer.
     - Rule unstated (documentation)
     - The manual states that a register write reaches the controls in the
       second cycle after its transfer, that the read register has no reset,
       and that a read returns the value of its setup cycle.
       ``mem_mrd_ready`` keeps its same-cycle answer, with a timing budget of
       its own for the tracker and intake match.
     - The partition controls unit test (controls and rooms one cycle after
       the register copy)
   * - W7
     - Found by ``review_p2`` after the W1 fix. With the write tracker held
       full by slow B responses, the intake still took the two writes behind
       it, so the buffer staged victim x itself. A staged entry cannot be
       taken over, and partition 0's read of x waited for the tracker, over
       2,000 cycles.
     - Hang (bounded by memory)
     - The intake's ready also needs room in the tracker for every write the
       intake will hold and no write stalled on AW or W, so such writes stay
       in the buffer as before the intake.
     - ``review_p2``, ``review_p3``
   * - W8
     - Found by ``registers_directed``. With reads sampled in the setup
       cycle, an LFSR_STATE read right after an LFSR_SEED write returned the
       old state, because the partition controls took the load strobe one
       cycle after ``fl_csr``.
     - Rule broken
     - The LFSRs load with the strobe of ``fl_csr``, in the same cycle as the
       seed register copy, so the new state is in place from the second cycle
       after the write's transfer, like the other controls.
     - ``registers_directed``, the partition controls unit test. The read
       set up in the cycle right after the write is row W9.
   * - W9
     - Found in a read of the change. With reads sampled in the setup cycle,
       a MAINT_STATUS read set up in the cycle right after an accepted
       MAINT_CMD write returned the last operation's WB_ERR, because
       ``fl_mnt`` clears its flag only at the end of that cycle, and an
       LFSR_STATE read set up there returned the old states, because the
       LFSRs load at its end. The testbench's APB driver idles a cycle
       between transfers, so no top-level test could see either.
     - Wrong register value
     - ``fl_csr`` masks WB_ERR with its start flag as it does DONE, and
       returns the seeds (a zero field as 1) while its load strobe is high.
       The specification states both reads.
     - The csr unit test (reads set up right after the writes, both failed
       before the fix), ``registers_back_to_back`` (small and formal
       builds, both reads failed with ``fl_csr`` before the fix)
   * - A1
     - A partial write miss of A is answered PENDING and its slot no longer
       counted, but the slot keeps its PENDING flag until A's fill. Soon
       every free slot carries A's flag, and B's next write waits in one of
       them for A's miss.
     - Isolation
     - A PENDING slot counts against its partition until ``msh_wdone``, and
       new writes go only to slots that owe no completion.
     - The slave's unit test (limits section), the slave checker (held slots
       against the design's counts)
   * - A2
     - Bursts answered with an error take one reorder entry counted against
       READS, but the interconnect rule did not count them, so a master
       within the rule could fill every split slot with them and stop AR.
     - Isolation
     - The specification counts each error burst as one line request in the
       interconnect rule and says that a master outside the rule can stop AR
       this way.
     - Specification (Slave entries)
   * - A3
     - One write offer register loaded only when empty or taken holds a write
       to a pipe whose stage 5 waits, and the writes of the other pipe cannot
       be offered.
     - Isolation
     - An offer that its pipe does not take in its cycle gives way to the
       next pick.
     - The slave's unit test, ``quota_wait_share``
   * - A4
     - Writes that a younger write of another partition waits behind go
       during the wait. If both partitions keep writing shared lines, such
       writes of the waiting partition take its write-back room ahead of a
       marked line without bound.
     - Starvation
     - Only a write made before the wait began goes for another partition's
       younger write. One made during the wait is held, and the younger write
       waits for the end of the wait, as the specification now says.
     - The slave's unit test (quota sections), the slave checker
       (``a_hold_write``, ``a_wait_commit_bound``)
   * - A5
     - A wait for write-back room raised the waiting partition's prefetch
       reads to demand order, which only delays other partitions' demand
       reads at the memory read picker.
     - Isolation
     - A second registered vector, ``axs_mshr_wait``, carries the marks that
       wait for an MSHR of their partition, and ``fl_msh`` promotes only on
       it.
     - The MSHR checker (``a_pf_waiting_raised`` on ``axs_mshr_wait``), the
       slave checker (``a_mshr_wait_reg``)
   * - A6
     - A claimed line whose probe is dropped at commit (for the quota wait,
       MSHR_MAX, WB_MAX or no candidate way) freed its entry and its claim,
       so neither partition prefetched it.
     - Target miss
     - A probe done without a send-back and without an allocation passes to a
       claimer and is held, whatever the cause. A probe of a line already
       cached costs one more dropped probe.
     - The prefetcher's unit test (claim case), the prefetcher checker
       (``a_claim_kept``), ``pfe_dup_sent``
   * - A7
     - The latest claim overwrote an earlier one, so a held line could stay
       with a claimer without a token while an earlier claimer with a token
       lost it to the share drop.
     - Target miss
     - A claim mask per entry, passing to the first claimer with a token
       after the entry's partition.
     - The prefetcher checker (``a_claim_pass``)
   * - A8
     - The read offer stayed combinational, so ``axs_rd_*`` left the slave
       from logic, and ``tag_rd_ready`` reached the splitter and the reorder
       buffer, against the boundary rule.
     - Target miss (timing)
     - A read offer register with a second register behind it. A line is
       taken whenever the second is free, and ``tag_rd_ready`` only moves the
       offer. A read hit takes 9 cycles from AR to R.
     - ``make synth BUILD=large``, ``test-perf_hit_latency``, the slave's
       unit test
   * - A9
     - A write picked in the cycle before the wait began was offered inside
       the wait and tripped the checker.
     - Rule broken
     - The specification states that a line request taken toward a pipe
       before the wait still enters it (Quota wait gives the count), and
       the checker tests the rule where a line is taken.
     - The slave checker (``a_hold_read``, ``a_hold_write``)
   * - A10
     - The proposed checks bounded held entries and commits by the current
       limits, which a legal lowering of ENTRIES under traffic breaks.
     - Verification
     - An allocation is checked against the largest limit of the last four
       cycles, and the commits of a wait against the entries and slots held
       when the wait began, which the specification now states.
     - The slave checker (``a_rob_limit``, ``a_wr_limit``,
       ``a_wait_commit_bound``)
   * - A11
     - The guarantee named only the partitions that must not disturb each
       other, but one left at its reset ENTRIES can take every entry.
     - Rule broken (documentation)
     - The sums cover every partition that sends to the slice.
     - Specification (Slave entries)
   * - A12
     - A partition that uses another's AXI ID waits for that partition's held
       or limited bursts in split order and on R and B.
     - Rule broken (documentation)
     - The specification asks for IDs of their own per partition at each
       slice.
     - Specification (Slave entries), ``quota_wait_share`` and
       ``quota_wait_isolation`` use disjoint IDs
   * - A13
     - The immediate retry of a WB_MAX refusal depends on when the write-back
       room shows a completion and on the event register.
     - Hang (unstated)
     - The room at a commit shows completions and cancels up to the cycle
       before, the event of the commit cycle reaches the answer-cycle
       register, and the slave keeps its event register after the free events
       are registered at their senders, as the microarchitecture manual
       states.
     - ``wb_quota_wait``, the slave's unit test (WB_MAX run)
   * - A14
     - Same-cycle operations on one queue entry (a takeover and a pass, a
       claim and a pass) were not defined.
     - Rule broken (documentation)
     - A takeover wins and clears the claims, and a claim is recorded against
       the partition before the pass.
     - The prefetcher checker
   * - A15
     - Whether a gathered run counts against WRITES, which answers free a
       slot, and whether the design's counts match the slots were not stated
       or checked.
     - Verification
     - A slot counts from its run's last beat until DONE or ``msh_wdone``, W
       stops before the run is made, and the checker compares the recomputed
       counts with the design's counters every cycle.
     - The slave checker (``a_rob_held``, ``a_wr_held``)
   * - A16
     - No slack was given after the change, and the separate port register of
       ``axs_quota_wait`` could be merged by synthesis.
     - Target miss (timing)
     - Both registers carry ``keep``, and the slack of the slave is measured
       by synthesis.
     - ``make synth BUILD=large``
   * - A17
     - The claim text left out the dry case and the case where the entry's
       own partition gets a token first, and the specification named no build
       register for the write-data entries.
     - Rule broken (documentation)
     - The specification lists the three cases of passing, keeps the probe
       for the own partition when it gets a token first, and gives the entry
       counts as the reset value of ENTRIES.
     - Specification (Token windows, Partition registers)
   * - K1
     - A partition holds all 96 MSHRs and its demand misses wait in stage 5 on
       the empty pool when its MSHR_MAX is written to 48. A release makes the
       pool test pass, and the room of zero plus the registered release gives
       one, so the waiting miss allocates while the partition still holds 95.
       Every later release is taken the same way, and the partition never
       falls to its new limit.
     - Rule broken (quota, isolation)
     - The registered release is added only to a room of one. A room of zero
       with a release of the same partition in the register is answered
       ``NAK_POOL``, so the request waits one cycle and is judged on the count
       that includes the release.
     - The msh unit test (MSHR_MAX lowered under a full pool), test
       perf_stream (large build). The checker assertion ``a_alloc_room`` that
       also covered it was written for the same-cycle answer and left with it.
   * - K2
     - The range flag of a waiting probe was loaded through a select by the
       stage-5 hold, which synthesis moved in front of one comparator shared
       by the entering and the held address. The path from an owner's answer
       to that flop then takes longer than the period leaves after the
       answer's arrival.
     - Timing miss
     - The stage-4, parked and held addresses are compared apart into flops,
       and the registered load of stage 5 selects among the results.
     - make synth-unit UNIT=fl_tag (large build)
   * - R11
     - MSHR 12 waits for line L. In c0 the owner promises a partial write W a
       merge slot, and in c1 the fill of MSHR 12 starts and reads the merge
       buffer while stage 5 fires W's merge. W is lost but completes OKAY
       (with a read target instead, the target is never answered).
     - Data corruption, hang
     - A promise freezes what it promised. An MSHR with a merge promise
       outstanding starts no fill and frees nothing until the promised request
       commits or leaves, and the fill waits in the owner's input buffer.
     - The MSHR unit test (fills and forwards swept from three cycles before
       to three after the merge answer, for read and write merges),
       ``fill_merge_sweep``, ``same_line_masters``, checker assertions
       ``a_answer_no_fill`` and ``a_frozen_no_fill``
   * - R12
     - X leaves stage 5 refused by the write-back buffer while ``fl_msh`` had
       promised it MSHR 7. Seeing only that X did not commit, ``fl_msh`` keeps
       the promise, and Y, which follows X into stage 5, uses MSHR 7 for a line
       that already has an MSHR (or MSHR 7 leaks).
     - One MSHR per line broken, leak
     - ``fl_tag`` tells every owner whether each pipe's stage 5 commits, holds
       or leaves (``tag_s5_commit``, ``tag_s5_hold``, ``tag_s5_leave``), and a
       promise is released on leave.
     - The MSHR and write-back unit tests (commit, hold and leave in every
       order), the MSHR unit proofs (``make formal``, one MSHR per line and
       the answers)
   * - R13
     - Partition 2 has MSHR_MAX = 1. A probe of partition 2 is promised the
       MSHR while a demand of partition 2 in the other pipe is refused on the
       quota. The probe is dropped and the promise returned, and no free event
       ever wakes the demand.
     - Hang
     - A promise released without a commit raises the wake event of the pool
       and of its partition, and an MSHR_MAX, PF_TOKENS or ENTRIES write raises
       its partition's.
     - ``mshr_max_one_probe``, the MSHR unit test (full pool with MSHR_MAX of
       one)
   * - R14
     - One free write-back entry. Pipe 0's stage-4 victim may be dirty and pipe
       1 has a dirty victim, so a registered answer would depend on the victim
       choice, the dirty bit, the wire and the pipe grant in one cycle. The
       same holds for the victim read's bank queue slot.
     - Timing miss
     - Needs known only after victim selection are per-pipe credits granted
       ahead by ``fl_wbb`` and by each bank queue. Stage 5 spends its credit
       only when it needs it and waits as for a pool without one.
     - ``make synth-unit`` of ``fl_tag``, ``fl_wbb`` and ``fl_dat`` (small
       build), the write-back and data unit tests (credit spend and refill
       under backpressure)
   * - R15
     - One prefetch token is left in partition 3's window, and probes of
       partition 3 in both pipes check the same registered count and both
       commit: nine prefetches in 64 cycles against a limit of eight.
     - Isolation limit broken
     - Tokens are reserved with a probe's MSHR promise by the owner that
       answers both pipes together, and returned when the probe leaves
       without committing.
     - ``token_one_window``, whose model spends tokens in commit order
   * - C1
     - A stage-4 read hit of set S waits in its bank's read queue. A later
       write to S commits in stage 5, and its bank write in the other queue of
       the bank is served first, so the read returns the new data (a fill into
       the way can overtake the read the same way).
     - Data corruption
     - Stage 1 grants no request of a set while a stage-4 read of it is queued
       in a bank (``tag_drd_wait_*``), and a bank serves its two queues in
       issue order.
     - Checker assertion ``a_read_not_passed``, the tag unit test with the
       stage-1 block switched off as a check, the data unit test (issue order)
   * - C2
     - Partition 2 has room for one MSHR. The owner promises it in c-1 and the
       allocation reaches the count of ``fl_qos`` two cycles after the commit,
       so in c the owner sees the room again and promises it to another
       request, and the partition exceeds MSHR_MAX.
     - Rule broken (quota)
     - An answer subtracts from the room the promises that stay and the
       allocation events not yet counted.
     - The MSHR unit test (one partition on both pipes, promises judged
       against the model's room while two allocations are uncounted),
       checker assertion ``a_rooms`` (the room against MSHR_MAX),
       ``quota_wait``, ``mshr_max_one_probe``
   * - C3
     - A promise given back without a commit raised the release event to
       ``fl_qos``, which lowered the partition's count for an entry it had
       never counted.
     - Rule broken (quota)
     - A released promise and a write of MSHR_MAX, PF_TOKENS or ENTRIES raise
       only the wake events (``msh_wake_evt``, ``msh_wake_part``), which
       replace the release partition at the slave. The count events follow
       committed entries only.
     - The slave's unit test (several partitions woken at once, a line refused
       on MSHR_MAX retried only on a wake of its own partition), the
       partition-control unit test
   * - C4
     - Both pipes present misses of partition 2, which has one unit of
       write-back room, and pipe 0's victim will be clean. Without a flag the
       owners cannot tell which candidates may allocate or push, and a
       refusal on room caused only by a promise sends a demand round the
       quota wait although the partition has room.
     - Performance, isolation
     - Candidate flags ``tag_cand_alloc`` and ``tag_cand_push``. A shortage
       caused by promises still outstanding answers ``NAK_POOL``, a wait.
     - The tag unit test (answers for commands stage 5 does not present
       neither hold nor refuse it), the write-back unit test (push flag)
   * - C5
     - The owner answers a merge into MSHR 5 in c-1 while the fill of MSHR 5 is
       taken into the merge queue in the same cycle, so the merge commits in c
       into an entry whose line is already merged.
     - Data corruption, hang
     - A fill or forward does not enter the merge queue in a cycle in which a
       merge into its entry is answered, or while such a promise stands. It
       enters in the commit or leave cycle, behind the merge's write.
     - The MSHR unit test (fill and forward sweep), checker assertions
       ``a_answer_no_fill`` and ``a_frozen_no_fill``
   * - C6
     - A demand of partition 1 refused ``NAK_PART`` leaves stage 5 in c, and
       ``axs_quota_wait`` of partition 1 shows from c+3. A probe of partition 1
       answered in between allocates the MSHR that the demand waits for.
     - Rule broken (quota wait)
     - ``fl_msh`` counts the partition as waiting from the leave of a demand
       that it or ``fl_wbb`` refused ``NAK_PART`` until the wait shows.
     - ``quota_wait``, ``mshr_max_one_probe``
   * - C7
     - The MSHR occupancy budget assumed a same-cycle answer. With the answer
       registered a waiting stage 5 could commit a cycle later, which leaves
       the stream target a thin margin.
     - Target miss (performance)
     - The budget is counted through the RTL (Budgets, MSHR occupancy). The
       answer of the freeing cycle counts the freed entry, so reuse stays at
       L + 9 cycles and L + 10 at a full partition.
     - ``perf_stream`` and ``perf_miss_random`` (large build)
   * - C8
     - The pair table, the constraints and the list of deviations still gave
       the same-cycle answers of the old commit.
     - Rule broken (documentation)
     - Rewritten. The stage-5 status and fires keep one pair of 1,000 and
       1,300 ps, and every other ready is registered.
     - ``make synth-unit`` of ``fl_tag``, ``fl_msh``, ``fl_wbb`` and
       ``fl_dat``, the budget check of ``make synth``
   * - D1
     - In ``review_r4`` a partition holds the whole pool. At every release the
       free count already counts the freed entry but the partition room does
       not, so the owner answers ``NAK_PART``. The partition's reads go round
       the quota wait, and its probes take the freed entries.
     - Performance, rule broken (demand before prefetch)
     - A demand allocation of a partition whose entry is freed in the answer
       cycle is answered ``NAK_POOL`` and waits in stage 5.
     - ``review_r4``, checker assertion ``a_part_not_released``
   * - D2
     - In ``review_p3`` the two-entry write-back buffer of the formal build
       holds one entry that memory cannot take. The only free entry is
       credited to pipe 1, which has nothing to push, while pipe 0's push
       waits in stage 5 for 2,000 cycles.
     - Hang (ended only by unrelated traffic)
     - When no entry is free, an unused credit passes to a pipe whose stage 5
       holds a push without one.
     - ``review_p3``, checker assertion ``a_credit_passed``, the write-back
       unit test
   * - D3
     - The receive buffer of stage 1 takes every offer at once, so
       ``a_read_grant`` and ``p_read_grant``, which counted from that
       handshake, saw no blocking, and ``read_grant_probe`` never reached its
       case.
     - Verification
     - The grant bound is derived from the structure and stated once in the
       interface specification (nine cycles from the AR handshake), and the
       checks count from the head of the read buffer.
     - ``read_grant_probe``, ``a_read_grant``, ``p_read_grant`` (``make
       formal``)
   * - D4
     - A read hits a way whose fill is in flight, so ``tag_cand_miss`` is low,
       and ``fl_msh`` answered only candidates that missed, so the merge
       waited one cycle in stage 5 (or was refused beside a fill-side update).
     - Performance
     - ``fl_msh`` answers a merge whether or not the tags hit.
     - The MSHR unit test (merges with ``tag_cand_miss`` low)
   * - D5
     - A single partition streams misses. ``fl_qos`` reports its MSHR room
       saturated at 2, and the owner subtracts the allocations not yet
       counted and the promises that stay, up to four, so the partition is
       answered yes at most twice in three cycles: 0.667 lines per cycle in
       ``perf_stream`` and ``perf_miss_random`` against 0.85 and 0.75, with
       72 of the 96 MSHRs live.
     - Target miss (performance)
     - The MSHR and token rooms are 3 bits wide and saturate at 7, and the
       answer subtracts the pending units from the wider room.
     - ``perf_stream`` and ``perf_miss_random`` (large build), the MSHR unit
       test (one partition on both pipes) and the partition-control unit test
       (room against MSHR_MAX)
   * - D6
     - An adoption candidate commits in the cycle of the LFSR_SEED load
       strobe. It is tested against the old state, but its step reaches
       ``fl_qos`` after the load and is applied to the new seed, both there and
       in stage 5, so every later adoption of the pipe runs one step ahead.
     - Rule broken (adoption sequence)
     - ``fl_qos`` drops a step that arrives in the cycle after a load and
       registers the load strobe (``qos_lfsr_loaded``), which keeps stage 5
       from applying that step.
     - ``random_config_b``, ``random_config_c``, the partition-control unit
       test
   * - D7
     - The slice checker's ``a_s5_alloc_promised`` and the write-back
       checker's ``a_push_slot`` indexed an array with ``$past`` inside a
       delayed consequent, which the coverage build's simulator evaluates
       differently, so both fired on correct allocations and pushes there.
     - Verification
     - The fire and its index are taken into flops at the fire and checked a
       cycle later against them.
     - ``make coverage`` (the coverage runs of ``maintenance``,
       ``line_collisions`` and ``scrub_errors``)
   * - D8
     - A probe is answered ``NAK_PART`` while its partition's controls have
       changed since stage 4. Stage 5 sent it back to the prefetcher for the
       changed controls, although a probe of a partition at its MSHR_MAX or in
       a quota wait is to be dropped, and the tag checker's
       ``a_prb_part_dropped`` fired in the coverage run of
       ``random_config_a``.
     - Rule broken (quota wait)
     - A probe refused ``NAK_PART`` is dropped, also when its controls
       changed.
     - Checker assertion ``a_prb_part_dropped``, ``make coverage``
       (``random_config_a``)
   * - E1
     - A write miss of partition P at WB_MAX 1, whose victim is dirty, commits
       in the cycle after ``mem_wb_done`` of P's only write-back. Its answer
       was formed before P's room rose, so it is refused with ``WAKE_WBB``, and
       the slave had taken the wake in the commit cycle. The write parks, no
       later event comes, and P's quota wait holds its lines for good. A TAKE
       or DROP of P's unsent write-back entry leaves the same gap.
     - Hang
     - The slave's answer check takes the ``WAKE_WBB`` events of the commit
       cycle and the cycle before it (``wbb_prev_q``).
     - ``wake_wbb_gap``, ``quota_hot``, ``a_rob_wbb_not_parked``,
       ``a_wr_wbb_not_parked``
   * - E2
     - The test proposed for E1 formed the gap at a memory B only, and left
       out the TAKE and DROP, whose room rises a cycle later.
     - Verification
     - The test sweeps the write around a TAKE and a DROP of the entry too.
     - ``wake_wbb_gap``
   * - E3
     - A write of P is refused on WB_MAX and parks while P has no write-back
       in flight, and WB_MAX is then raised. A WB_MAX write raised no
       ``WAKE_WBB`` event, so nothing wakes the write.
     - Hang
     - ``fl_qos`` raises ``qos_wb_free`` from a flop after a change of any
       WB_MAX value, and ``fl_slice`` ORs it into the ``WAKE_WBB`` event.
     - The partition-control unit test. No top-level test forms this case.
   * - E4
     - The manual said that the rooms at a commit show every older event, so
       no wake is missed, and that a WB_MAX write raises the free event of its
       partition. Neither held for ``WAKE_WBB``.
     - Rule broken (documentation)
     - Quota wait gives the cycle of every event that raises a write-back room
       and the answer check that covers them.
     - Manual
   * - J1
     - Two write misses of P at MSHR_MAX 0 and WB_MAX 1 load both stage 5s.
       ``fl_wbb`` promises P's unit of room to pipe 0 and ``fl_msh`` P's one
       MSHR to pipe 1, each owner by its own alternating priority. Each held
       stage 5 keeps its promise and waits for the other's.
     - Hang
     - Both owners keep a copy of a senior pipe, which changes only when that
       pipe's stage 5 commits or leaves, and judge it first. An MSHR, merge or
       room promise lasts one cycle, and a held request is judged again in
       every cycle.
     - ``hold_wait_pair``, ``quota_hot``, ``a_senior_first``,
       ``a_senior_room``, ``a_senior_same``
   * - J2
     - The change for J1 kept the senior's promise across a hold, so a held
       MSHR promise still allocated many cycles after MSHR_MAX was lowered,
       against Register changes under traffic. The same held for WB_MAX and
       PF_TOKENS.
     - Rule broken (register changes)
     - The senior's held request is judged again in every cycle, its own
       promise given back first.
     - ``held_promise_lower``, ``held_write_lower``, ``a_alloc_room``
   * - J3
     - The slice check proposed for J1 (no senior hold while the junior holds
       any promise) fires when the junior's promise is of a unit that the
       senior does not need.
     - Verification
     - The checks name the unit: a senior allocation or charged push does not
       hold a second cycle on ``NAK_POOL`` while the junior holds a promise of
       the same partition, nor a senior push without credit while the junior
       keeps a credit it cannot use.
     - ``a_senior_first``, ``a_senior_room``, ``a_senior_credit``
   * - J4
     - The proposed credit pass took the junior's credit whenever the senior
       held a push without one, also from a junior about to commit its own
       push.
     - Performance
     - The junior passes its credit only while it holds an owner's
       ``NAK_POOL`` answer. The senior passes one that it holds no push for.
     - ``hold_wait_pair``, ``a_senior_credit``, the write-back buffer unit
       test
   * - F1
     - Partition 0 has one token and way 0 alone. Three probes of its stream
       enter the pipe on the registered token flag. The second finds way 0
       busy with the first's fill and is dropped for want of a candidate way,
       so its line is never prefetched.
     - Rule broken (token windows)
     - Stage 4 marks a probe left without a way (``P_BARE``), and stage 5 sends
       it back on the ``NAK_TOKEN`` answer made as it loaded.
     - ``pf_token_drop``, ``a_prb_bare_back``
   * - F2
     - The same stream with MSHR_MAX 1 and memory at 100 cycles: the second
       probe is answered ``NAK_PART`` on the room before its token is looked
       at, and is dropped.
     - Rule broken (token windows)
     - ``fl_msh`` judges a probe's quota wait, then its token, then the pool
       and the room, and answers ``NAK_TOKEN`` when only the other pipe's claim
       takes the last token.
     - ``pf_token_drop`` (second case), the MSHR unit test
   * - F3
     - The proposed change also sent back a probe without a way on
       ``NAK_POOL``, although such a probe needs no MSHR and may hold a token.
     - Rule broken (issue)
     - A probe without a way goes back on ``NAK_TOKEN`` only.
     - ``a_prb_bare_back``
   * - F4
     - A probe without a way that is held in stage 5 for tag write room is
       answered as a request without a command, ``NAK_POOL``, in the cycles
       after it loaded.
     - Rule broken (issue)
     - Only the answer made as the probe loaded counts.
     - ``a_prb_bare_back``
   * - F5
     - The checker took the new cause from the signal of the design that makes
       it.
     - Verification
     - The tag checker builds the cause from stage-5 state.
     - ``a_prb_back_cause``, ``a_prb_bare_back``
   * - F6
     - The interface specification said that a probe finding no candidate way
       or a lost way is dropped, without the token wait.
     - Rule broken (documentation)
     - Issue and Errors say that a probe without a token waits for the next
       one.
     - Interface specification
   * - L1
     - Partition A streams single-line reads back to back at the rate the
       slave takes while B reads its warm lines one cycle in four. B's mean
       read latency rises 22.9% (large build), against the limit of 15%.
     - Target miss (performance)
     - Neither attempt (L5, L6) was kept. Mended by four parts: a retry that
       takes the port without a split counts as its partition's split turn, a
       stage-4 read passes the one waiting fill of another row in its bank, a
       demand request short of its partition's MSHR room leaves stage 5 as a
       quota refusal when another partition's demand request is behind it, and
       a tag write buffer bubble holds back only its own tag bank (rows G1 to
       G3).
     - ``perf_isolation`` (large build)
   * - L2
     - The first proposal put partitions below half of their READS first. A
       partition at READS 0 or 1 could never be light, and two light
       partitions could take turns past it without end.
     - Hang
     - Light as twice the count below READS, and a counter of light grants
       in a row that only a grant of another partition clears. Built in the
       second attempt, which was not kept.
     - The slave unit test
   * - L3
     - The light priority at R removed the turn partition's priority whenever
       another partition was light as well, and a partition in a quota wait
       would get split priority for lines it only holds.
     - Performance
     - The turn partition keeps its place, and a waiting partition gets no
       light priority. Built in the second attempt, which was not kept.
     - ``perf_isolation``
   * - L4
     - The proposal named a register without reset, a divide on a signal and
       an unregistered retry term from a late input.
     - Rule broken (house style), performance (timing)
     - Every new flop reset, a shift in place of the divide, the retry's
       light bit registered. Built in the second attempt, which was not kept.
     - ``make lint``, ``make synth-unit`` of ``fl_axs``
   * - L5
     - First attempt, the simpler change the review proposed: the split turn
       moves only on a contested grant, and the retry competes in its own
       partition's turn. A's uncontested grants leave the turn on B, so B
       loses every other contest, and B's latency rose 42.7%.
     - Performance, rule broken (split fairness)
     - Not kept.
     - ``perf_isolation`` (large build), the slave unit test
   * - L6
     - Second attempt, the light order with L2 to L4 applied. B rose 14.0%
       over all slices (8.3% to 18.6% per slice), but the retry's yield to a
       light partition's new line let a fourth new line pass a waiting retry,
       against the manual's bound of three. Without the yield B rose 18.3%.
     - Rule broken (retry bound)
     - Not kept.
     - The slave unit test at ``SEED=11``, ``perf_isolation`` (large build)
   * - G1
     - The bank's fill ready depended on the stage-5 operation fired in the
       same cycle, which reaches ``fl_dat`` at 1,300 ps, while ``fl_dat_bank``
       laid out alone must drive the ready by 1,350 ps. The pass also added
       input-to-output paths of the block with no row in the constraints.
     - Rule broken (timing at unit boundaries)
     - The pass is decided without the fire, and the read also goes ahead of
       a stage-5 operation of its cycle, which is of another set. One for the
       read's own row holds the read. The inputs that reach the ready have
       block rows.
     - ``make synth-unit`` of ``fl_dat_bank``, the data unit test,
       ``a_fill_before_drd``, ``a_dop_before_read``
   * - G2
     - Partition A at MSHR_MAX 1. A's miss N commits and takes A's only MSHR
       in the cycle in which A's next miss R is answered, so R gets
       ``NAK_POOL`` and, with a read of B behind it, leaves stage 5 unmarked.
       A's newer lines go on, a newer miss is refused on ``NAK_PART`` and
       marked, and it can allocate before R when N frees.
     - Rule broken (interface specification, Quota wait)
     - ``fl_msh`` registers whether a ``NAK_POOL`` came from the partition's
       room alone (``msh_ans_room``). Only then does stage 5 give way, as a
       quota refusal that marks the line. Every other ``NAK_POOL`` waits in
       stage 5 as before.
     - The MSHR and tag unit tests, ``a_quota_cause``, ``a_room_yield``,
       ``quota_wait``, ``quota_hot``
   * - G3
     - The first build of G2 also marked a line whose partition's room was
       zero with a release in flight. The partition was then below its
       MSHR_MAX, the release's wake could pass before the marked line parked,
       and ``quota_hot`` hung at seed 11 with 12 bursts open and nothing at
       memory.
     - Hang
     - A room of zero that waits for a release leaves ``msh_ans_room`` clear,
       so such a request waits in stage 5 as before.
     - ``quota_hot``, the MSHR unit test
   * - G4
     - A partition's WB_MAX wait begins while three of its reads wait toward
       pipe 0, two in the slave's offer registers and one or more in the
       pipe's read receive buffer. All three enter the pipe during the wait,
       against the interface specification's count of at most two reads
       taken before the wait.
     - Rule broken (interface specification, Quota wait)
     - The specification counts the lines in the receive buffers, at
       most six reads and five writes per partition in a slice. The design
       is unchanged.
     - ``slave_rules``
   * - X1
     - Small build, partitions B=1, A=2 and P=3. Partition 0's writes leave
       pipe 0 room for a read only in every other cycle, A streams reads to
       pipe 0 and B to pipe 1. In each pipe-0 room cycle the history is
       [B, A, B], so B goes last and A, the partition after B, beats P. In the
       next cycle only B can go. P's read for pipe 0 is never taken while A and
       B stream.
     - Starvation
     - The split rank has three keys: two of the last three turns goes last, a
       line for the pipe that took the last ranked turn goes after lines for
       the other pipe, and then the partition after the last one served toward
       the line's own pipe goes first. A held split waits for room in its
       pipe. A line waits for at most 2 x PARTS + 1 ranked turns of other
       partitions over the cycles in which its pipe has room.
     - The axs unit test's saturated-pipe case (the line waited 182 turns
       before the fix, none after) and its retry check
   * - X2
     - A retry for pipe 0 waits while pipe 0 has no room, and its partition's
       lines for pipe 1 go on. The manual's bound of three new lines ahead of a
       retry does not say whether these count.
     - Rule unclear
     - Only new lines of the retry's partition taken in cycles in which the
       retry's pipe has room count, the count restarts on every retry, and a
       retry is never taken beside a new line or a held split.
     - The axs unit test's retry check, ``fl_axs_chk``
   * - X3
     - One retry register serves both pipes. A retry whose pipe has no room,
       for instance while stage 5 waits 100 cycles on the MSHR pool, holds the
       retries of every partition, also those for the other pipe.
     - Note
     - Not changed. Before the change a full shared offer stopped every line
       in that case. Listed as ``[retry-one-register]``.
     - None
   * - X4
     - Two reads of one set in different partitions wait in stage 1's read
       slots, and the younger one is granted first because its partition is
       not that of the last grant. The manual said reads of one set keep their
       order.
     - Documentation
     - The manual states that reads of one set, line or ID in different
       partitions can be granted in either order, which the interface
       specification allows (Ordering and hazards).
     - ``fl_tag_chk`` (order within a partition)
   * - X5
     - A read blocked by its set in stage 1 is passed by reads of another
       partition, so the read-grant proofs, which counted from the head of the
       read buffer, no longer bound one read.
     - Verification
     - The proofs' document and ``[formal-scope]`` state that
       ``p_read_ready`` and ``p_read_first`` bound the read source of stage 1.
       ``make formal`` passed on the change.
     - ``make formal``
   * - X6
     - Large build. A streams and is dominant, B's lines are out for long (a
       quota wait or misses), and C reads a warm line every 4 cycles. The R
       turn skips A, lands on B and stays there, so C's hits rank with A's
       backlog and wait at R for several lines of A.
     - Isolation
     - While a partition is dominant, the lines of every other partition take
       the place of the turn partition's lines at R and at the data RAM's
       write port, and the turn no longer skips the dominant partition.
     - The axs unit test's three-partition case (6 to 17 lines of A before the
       fix, 1 after), ``a_r_dominant_last``
   * - X7
     - A streams alone to a count of 15 and stops. B then streams while A reads
       now and then, and A's reads wait behind B's lines until 7 of them have
       left R.
     - Note
     - The count is cleared once the counted partition holds no reorder
       entry.
     - The axs unit test's role-change case, ``a_dominant_held``
   * - X8
     - The read that goes ahead of a fill taken in did not state that both
       queues of its bank are empty, and the block-time table lacked the new
       port.
     - Documentation
     - The manual states both conditions and the bank's port times.
     - ``fl_dat_bank_chk``
   * - X9
     - A miss of P waits in stage 5 on its partition's MSHR room while a write
       of B waits in the write receive buffer. Only demand requests in the
       stages, the parking slot, the skid register and the read slots count as
       behind, so P does not give way and B's write waits for P's room.
     - Note
     - Not changed. Listed as ``[room-yield-writes]``.
     - None
   * - X10
     - The change gave no reset values for the new history, pointers, read
       slots and dominance count.
     - Documentation
     - The manual gives them.
     - ``reset_mid_traffic``
   * - X11
     - Row G4 still gives six reads for the quota wait count.
     - Documentation
     - G4 stays as the record of its time. The interface specification gives
       eight reads, as each pipe now has its own two read offer registers.
     - ``slave_rules``
   * - Y1
     - Small build. Partitions Q1 and Q2 are in a quota wait with held splits
       for pipe 0 and woken refused lines for pipe 1, and the retry register
       is reloaded with their lines back to back. Each retry goes in its own
       partition's turn in place of the held split for pipe 0, moves only pipe
       1's rotation, and P's read for pipe 0 waits as long as the retries come.
     - Starvation
     - A retry goes in its partition's turn only when the partition's first
       slot is for the retry's own pipe. Otherwise it needs its own rank.
     - The axs unit test's retry check and its case of retries for the other
       pipe
   * - Y2
     - A and P stream to pipe 0 and B to pipe 1, with room in both pipes. The
       pipe key alternates the pipes, so B takes half of the port and A and P
       a quarter each, where the rank before the fix gave a third each.
     - Fairness
     - Not changed. Two streaming partitions still share the port evenly,
       and ``stream_share`` checks that. Listed as ``[split-pipe-share]``.
     - None
   * - Y3
     - No partition is dominant, two partitions stream, a third has lines
       outstanding for long with nothing ready (a quota wait or misses), and a
       fourth reads now and then. The R turn waits on the third partition, and
       the fourth's hits rank with the streams' backlog.
     - Isolation
     - Not changed. The turn has waited on a partition with lines outstanding
       since it was built. Listed as ``[r-turn-outstanding]``.
     - None
   * - Y4
     - A tenant that streamed to a count of 15 hands over to another without
       a pause while it still holds an entry. It stays dominant, and its own
       next reads wait for up to 8 lines of the new stream.
     - Note
     - Not changed. The manual states that the count clears once the counted
       partition holds no entry, which is what holds.
     - None
   * - Y5
     - Large build, 16 partitions streaming. The retry register waits for its
       partition's turn, about every 16 cycles, and up to four of them when
       its partition has new lines, so a woken entry behind many others waits
       thousands of cycles for the one register.
     - Note
     - Not changed. Listed with X3 as ``[retry-one-register]``.
     - None
   * - Y6
     - Error splits count in the three-turn history but not in the bound of
       2 x PARTS + 1 ranked turns, so a partition that alternates error splits
       with its line keeps two of the last three turns.
     - Note
     - Not changed. Listed as ``[split-error-turns]``.
     - None
   * - Y7
     - While one partition is dominant, the other partitions share R by one
       round-robin pointer over their entries, without the partition turn, so
       a light partition's hit can wait for several lines of another
       non-dominant partition's backlog.
     - Note
     - Not changed. The manual states the one-line bound for the dominant
       partition's lines only.
     - None
   * - Z1
     - The manual said that R registers the entry behind its line when it
       loads the line, but not that an allocation of the same ARID while the
       line is in R and still its tail sets the register too.
     - Note
     - The manual states both (Read split and reorder buffer).
     - None
   * - Z2
     - Synthesis may join equal or complementary registers, and the second
       pair of maintenance status flops, which holds the same values as the
       first, is kept only if synthesis keeps it.
     - Note
     - Checked in the netlists of ``make synth``: all four status flops stand
       in the unit and the slice runs.
     - ``make synth``
   * - Z3
     - The order proof of the reorder buffer assumes that a split slot's ID
       changes only when the slot takes a burst, and no check stated that of
       the design.
     - Low
     - A bound assertion checks it in every simulation
       (``a_slot_ids_kept``).
     - ``make unit-axs``
   * - Z4
     - ARID now feeds a compare with every reorder entry and the match flops
       of the slot that takes the burst, where it fed only the slot's flops
       before, so the AR input path is longer.
     - Note
     - Measured in synthesis of the large slice with its units as blocks,
       where the path from ``s_arid`` to the match flops meets by 75.8 ps.
     - ``make synth``
   * - Z5
     - The manual said that a match flop holds whether a slot's and an
       entry's IDs are equal, which holds for valid entries only, and did not
       say how the head and R-line tests find the granted slot's ID.
     - Note
     - The manual states both.
     - None
