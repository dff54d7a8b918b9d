================================
Furlong-LLC microarchitecture
================================

This manual describes how one slice of Furlong-LLC is built. Behaviour at the
ports and registers is specified in the Furlong-LLC interface specification and
is not repeated here. Names of units, signals and parameters are those of the
RTL in ``rtl/``, and widths follow ``rtl/include/fl_params.vh``.


Slice organisation
==================

``fl_top`` holds a two-flop reset synchronizer (``fl_reset_sync``), the APB
decode (``fl_apb``) and ``SLICES`` instances of ``fl_slice``. With
``FL_SYNTH_MACROS`` defined, the synchronizer's stages are ASAP7 flip-flops
(``DFFASRHQNx1_ASAP7_75t_R``), whose simulation model is in ``rtl/macros``.
Per-slice buses are flattened vectors. Every slice keeps its own copy of the
global and partition registers, and a maintenance command reaches every slice as
a register write.

Each unit is in ``rtl/fl_<unit>.v``, with its submodules in
``rtl/fl_<unit>_*.v``. The shared units accept one command per pipe per cycle.

==========  =====  ==============================================================
Unit        Count  Function
==========  =====  ==============================================================
``fl_axs``  1      AXI4 slave, read splitter, reorder buffer, write splitter and
                   write-data buffer, B tracking, retry of refused requests
``fl_tag``  2      Five-stage tag pipe for the sets with ``set[0] == PIPE``
``fl_dat``  1      Four data banks with (72,64) SECDED, read-modify-write,
                   corrected-error write-back
``fl_msh``  1      MSHRs, merge buffer, memory read picker, fill answer engine
``fl_wbb``  1      Write-back buffer with forwarding and send ordering
``fl_mem``  1      AXI4 master, memory write tracker, drain policy
``fl_qos``  1      Way masks, retention controls, MSHR, token and write-back
                   rooms, occupancy, adoption LFSRs
``fl_thr``  1      Interval counters and the shared sequential divider
``fl_pfe``  1      Stream prefetcher and its probe queue
``fl_mnt``  1      Initialization start, maintenance walks, scrub steps, done
``fl_csr``  1      Register copy, error log, poisoned-address queue,
                   statistics, interrupts
==========  =====  ==============================================================

A line address (LA) is PA[PA_W-1:6]. Its set comes from ``fl_set_hash``, and
the set fixes every array position of the line:

==========================  =================================================
Item                        Derived from the set
==========================  =================================================
Tag pipe                    ``set[0]``
Tag bank within the pipe    ``set[1]``
Tag bank row                ``set[SET_W-1:2]``
Replacement-state row       ``set[SET_W-1:1]`` (per pipe)
Data bank                   ``set[1:0]`` (banks 0 and 2 serve pipe 0)
Data bank row               ``{set[SET_W-1:2], way}``
==========================  =================================================

A tag entry holds ``{valid, dirty, retained, reserved, owner, tag}`` with
``TCHK_W`` Hsiao check bits. The reserved bit is always written 0, because
poison is kept only in the data check bits.


Request flow
============

Every request passes the tag pipe of its set once and takes effect at stage 5,
its commit. The table gives what each kind of request does at its commit. The
data bank operation is the one presented with the commit, except for the read
hit, whose bank read leaves from stage 4.

===================================  =====================  ========================================
Request                              Answer                 Commit
===================================  =====================  ========================================
Read hit                             ACCEPT                 RRPV 0, accessed set, prefetched
                                                            cleared. Bank read from stage 4.
Read or write hit, fill in flight    ACCEPT, PENDING        MERGE target into the line's MSHR. A
                                                            write also sets dirty.
Read miss, candidate way             ACCEPT                 Tag valid and clean, MSHR ALLOC with the
                                                            way. A dirty victim is read and pushed
                                                            (PUSH_VICTIM).
Miss, full unsent buffer entry       ACCEPT, PENDING, DONE  Tag valid and dirty, MSHR ALLOC with
                                                            ``from_wbb`` and TAKE. A full-line write
                                                            takes DROP and writes the bank instead.
Read miss, no candidate              ACCEPT                 No-allocate MSHR, with COPY when a full
                                                            entry holds the line.
Write hit, no MSHR                   DONE                   Bank write under strobe. Tag write when
                                                            the line was clean.
Write hit, live buffer entry         REFUSE                 Refused with ``WAKE_WBB`` until the
                                                            entry leaves, whatever the MSHR answer.
                                                            Only an entry pushed by a clean can meet
                                                            a hit of its own line.
Partial write miss, candidate way    PENDING                Tag valid and dirty, MSHR ALLOC with the
                                                            write target, victim as above.
Full-line write miss, candidate way  DONE                   Tag valid and dirty, full bank write,
                                                            preceded by the victim read of a dirty
                                                            victim.
Write miss, no candidate             DONE                   PUSH_PARTIAL with the write's data and
                                                            strobes.
Probe, miss with candidate           ``tag_prb_done``       Tag valid and clean, RRPV 3 or 2 (NEAR),
                                                            prefetch MSHR ALLOC, victim as for a
                                                            read miss. Any hit, MSHR, buffer entry
                                                            or lost way drops it.
Probe, miss, no candidate            ``tag_prb_done``       Dropped, or sent back on ``NAK_TOKEN``
                                                            (see Stage-5 decision).
Miss, buffer entry it cannot take    REFUSE                 Refused with ``WAKE_WBB``. This is a
                                                            partial entry, a held entry, or a full
                                                            entry when the victim is dirty (see
                                                            Deviations).
Maintenance request                  ``tag_mans_valid``     One line or way (see Maintenance
                                                            requests).
===================================  =====================  ========================================

A fill arrives from memory (``mem_mrsp``) or from the write-back buffer
(``wbb_fwd``). ``fl_msh`` merges it under the byte mask of the merged writes,
writes the data bank unless the MSHR is a no-allocate one, answers the targets
in order and then releases the MSHR. A write-back leaves through ``fl_wbb`` and
``fl_mem`` as one single-line AXI write.

The slave
---------

The read splitter holds up to ``SPLIT_BURSTS`` accepted ARs in slots. A slot
waits until every older slot of the same ARID has finished splitting. Among the
slots that may split, partitions take turns, one line request per cycle, and
slots of one partition for the same pipe are served round-robin. A turn is a
split, with or without a line request, or a retry. Misrouted and unsupported
bursts are answered from one reorder-buffer entry covering the whole burst,
without a line request. Both splitters answer SLVERR for an INCR burst that
crosses 4 KiB and for a WRAP whose start is not aligned to the beat size.

The turns are decided by a rank with three keys, taken in order:

1. A partition that had two of the last three turns at the port goes after
   every other partition.
2. A line for the pipe that took the last ranked turn goes after the lines for
   the other pipe.
3. The partition that follows the last one served toward the line's own pipe
   (``last_part_q``, one per pipe) goes first.

A partition that reads now and then therefore does not wait behind one that
streams, even for its second line in a row, while two partitions that both
stream still share the port evenly. The last two keys keep a partition whose
pipe has room only now and then from being passed in each such cycle by the
partitions of the other pipe. A ranked turn is a line request or a held split
(see Quota wait). A held split waits for room in its pipe as a line request
does, so every ranked turn toward a pipe falls in a cycle in which all lines for
that pipe compete. Error splits are not ranked. They share the split
arbiter's round-robin with the slots that rank first, and they move neither
the pipe nor the per-pipe partition.

A line that can go in every cycle in which its pipe has room waits, counted
over those cycles and without error splits, for at most 2 x PARTS + 1 ranked
turns of other partitions before its partition has a turn. These are at most
two while its partition still had two of the last three turns, then at most
PARTS - 1 toward its own pipe, one toward the other pipe after each of them, and
one more toward the other pipe.

The history keeps turns however far apart they came. A partition that reads a
line now and then while no other partition reads therefore has two of the last
three turns, and when a burst of another partition starts beside its next line,
that line waits for one line of the burst. Reset clears the history, so no partition goes
last, and sets ``last_pipe_q`` and both ``last_part_q`` to 0.

A refused read waits in its reorder-buffer entry, parked on its wake class or
ready for retry. The entries ready for retry are picked round-robin by
``u_retry_arb``, so a woken entry is issued within one pass over the buffer,
and the picked entry's address is read back from a small address RAM into the
retry register. The retry register is a candidate of its partition in the
turns, ranked by the same keys toward its own pipe, so the retries of a
partition come out of that partition's share of the port and never delay the
line of a partition whose turn it is. The bound above holds for the retry as
well. The retry can go only in a cycle in which its pipe has room. It goes when
it ranks ahead of every slot of the other partitions, held splits included.
When a slot of its own partition for the retry's pipe ranks first, it goes if
no new line of that partition is ready, or if three new lines of that partition
have been taken ahead of it since it last went. When the first slot of its
partition is for the other pipe, the retry goes in that turn only after three
new lines, because a retry taken in such a turn leaves that pipe's rotation
where it was. Held splits do not count toward the three, so the retries of
partitions in a quota wait cannot keep a line for that pipe waiting. Only lines taken in cycles in which the retry's
pipe had room count toward the three, whichever pipe they are for. Lines of the
partition taken while the retry's pipe is full do not count, and the count is
kept until the retry goes. An even share would hand half of the partition's
turns to retries at its MSHR quota, which are mostly refused again.

The retry's partition and pipe come late from the address RAM. The splitter
therefore finds from flops, for every partition and pipe, whether a slot of
another partition ranks ahead, and for every partition whether one of its slots
ranks first and whether one of its new lines is ready, and the retry only
selects. The retry decision then only stops the take of a granted new line or
held split and stays out of the split arbitration. A retry is never taken in
the same cycle as a new line or a held split, for either pipe. An error split
can go beside it, and the turn is then the retry's.

Each pipe has its own offer register (``offer_q`` in ``g_offer``), which
drives that pipe's ``axs_rd_valid`` bit and its slice of ``axs_rd_addr``,
``axs_rd_part`` and ``axs_rd_rob`` straight from flops. A second register per
pipe (``spare_q``) fills while the offer waits for its pipe. A line request,
new or retried, is taken only toward a pipe whose second register is free
(``pipe_room``), so a line for one pipe never waits behind a line for the
other, and a slot, held or not, or a retry whose line is for a pipe without room
is left out of the turns. Stage 1 of the pipe takes the offer into a receive buffer, and
``tag_rd_ready`` is high while that buffer has room, so it comes from flops in
``fl_tag``. It only decides whether the offer moves on, and the splitter, the
retry register and the reorder buffer never see it. Both pipes can take a line
in the same cycle. The offer register costs one cycle on every read, so a read
hit takes 9 cycles from AR to the first R beat (see Budgets).

Each partition holds at most READS reorder-buffer entries (``ENTRIES``).
``fl_axs_rob`` counts the valid entries of each partition (``rob_count_q``) and
gives, per partition, whether it will hold READS entries next cycle with and
without an allocation of its own. Each split slot registers the bit of its own
partition (``slot_full_q``), with the allocation of the cycle as the last
select, so no partition lookup stands in the split arbitration. A split slot
whose partition is full takes no line request and no error entry, so the
partition turn moves on to slots of other partitions.

The reorder buffer links the entries of one ARID in arrival order. Each entry
holds the index of the entry behind it (``ent_next``), which is written in the
cycle after that entry is allocated. A new entry follows the valid entry of
its ARID that has none behind it (``ent_tail``). A flop per split slot and
entry (``slot_match_q``) holds whether their IDs are equal, for valid entries
only, since the bits of a free entry are stale and are masked by its valid
bit. A slot's row is written when the slot takes a burst, from a compare of
ARID with every entry, and an entry's column is written when it is allocated,
from compares among the slots' IDs. A slot's ID changes only when it takes a
burst. The split grant then only selects among the slots' rows, so no ID
compare follows the split choice. The tests of both return heads and of the
line in R for an allocation behind them compare their IDs with every slot's ID
and take the granted slot's result in the same way. R registers the index of
the entry behind its line when it loads the line (``r_succ_idx_q``), and sets
it when an entry of the same ARID is allocated while the line is in R and
still its ARID's tail, so that entry can be granted in the cycle in which the
last beat of the line is sent. An entry is
sent only after its commit answer, because a stage-4 bank read can return while
its commit is held in stage 5. R serves one line request at a time, and the R
turn (``r_turn_q``) stays with one partition until one of its lines is loaded
into R. It then moves to the next partition that has lines outstanding. While a
partition is dominant, the turn does not order R, and the lines of every other
partition are treated as lines of the turn partition.

The dominant partition is found by a majority count (``dom_part_q``,
``dom_count_q``) over the lines that leave R while another line follows them.
A line of the counted partition adds one, up to 15, and a line of another
partition takes one away. At zero, such a line of another partition becomes the
counted one with a count of one. A line that leaves R idle while no other
partition has lines outstanding also takes one away, so a tenant that had R to
itself is not dominant when another one starts. The count is cleared in the
cycle after the counted partition holds no reorder entry, so a tenant that has
stopped is not dominant when it reads again. A count of 8 or more makes the
counted partition dominant (``dom_q``, registered). A streaming tenant thus
takes most of a busy R and becomes dominant, and the lines of all other
tenants pass its backlog, also while one of them waits long for its own lines
(in a quota wait or on misses). Once the other partitions take more lines than
the dominant one, it loses the count within 8 of their lines and the turn
orders R again. The registers of the turn and of the count reset as follows.

================  ===========  ====================================
Register          Reset value  Meaning
================  ===========  ====================================
``r_turn_q``      0            The turn is with partition 0
``dom_part_q``    0            Partition 0 is the counted partition
``dom_count_q``   0            Count of the counted partition
``dom_q``         0            No partition is dominant
================  ===========  ====================================

In each cycle in which R is free it takes the first of the following: a ready
entry of the turn partition, a returning line of the turn partition, the
returning line that the data RAM's write port leaves (see below), a ready entry
of another partition, and the returning line at the write port. A ready entry
holds its data in the data RAM, has its answer and heads its ID.
``fl_axs_turn_arb`` grants among the turn partition's ready entries and among
all ready entries at once, round-robin with one pointer, and picks between them
last. A returning line loaded into R from its receive buffer reaches RVALID in
the next cycle, as a line granted from the data RAM does.

Returns from ``fl_dat`` and ``fl_msh`` each enter a receive buffer of two
entries (``u_dret_buf``, ``u_mret_buf``), and ``axs_dret_ready`` and
``axs_mret_ready`` are high while the buffer has room. An empty buffer passes
its return straight through, so a hit still bypasses into R in the cycle it
arrives. The two buffer heads share the data RAM write port, which takes one of
them in every cycle in which either is valid. A line at the head of its ID in
the turn partition goes first, and otherwise the two sources alternate. When R
takes the head that the port leaves, that line leaves its buffer without a data
RAM write, and two lines leave the buffers in the cycle. This is why that head
goes ahead of the ready entries of other partitions. A backlog then waits in
the data RAM, where lines of the turn partition pass it, and not in the buffers
and the return queues in front of them. Of two returning lines of the turn
partition the one that the port leaves goes to R, for the same reason. While a
partition is dominant, a line of any other partition that heads its ID and has
its answer waits between its entry into a receive buffer and R for at most the
one line of the dominant partition that is ahead of it in its buffer.

The write side keeps two AWs in a queue and takes W beats for the head AW only.
Strobes are masked to the active byte lanes of each beat. Beats are gathered
into one line run and written, data and strobes together, to a write-data
buffer slot. The slot can be issued to its pipe once its run is complete and no
older write of the same line waits for its commit answer. ``u_iss_arb`` picks
one such slot per cycle into the write offer register, which drives
``axs_wr_valid``, ``axs_wr_addr``, ``axs_wr_part``, ``axs_wr_wdb`` and
``axs_wr_full`` from flops. The pipe takes writes into a receive buffer of two
entries while it has room, and ``tag_wr_ready`` comes from its count. An offer
to a pipe whose buffer is full gives way to the next pick, so a pipe whose
stage 5 waits does not hold the writes of the other pipe, and
``tag_wr_ready`` only updates the offered slot. A
slot is freed by the DONE answer. A PENDING slot stays with its partition until
``msh_wdone`` arrives, and new writes go only to slots that owe no completion.
Each partition holds at most WRITES slots, counted in ``wr_count_q`` with the
owed ones, and W stops at the next line run of a partition that holds them all.
A burst's B is sent when all its line requests are complete and the previous B
of the same AWID has been sent. The burst table and the B register are in
``fl_axs_burst``.

Quota wait
~~~~~~~~~~

A refusal answer carries ``tag_rans_quota`` or ``tag_wans_quota`` when stage 5
refused a demand line because ``fl_msh`` or ``fl_wbb`` answered ``NAK_PART``,
which for a demand request means that the partition's MSHR room or write-back
room is zero, or because the line gave way on its partition's MSHR room (see
Stage-5 decision). The answer's wake class tells the two apart (``WAKE_MSHR`` for
the MSHR quota, ``WAKE_WBB`` for the write-back quota, both when both refused).
The slave then sets the line's mark (``ent_mark`` in the reorder buffer,
``sl_mark`` in the write line slots). A later refusal for any cause leaves the
mark, and the line's commit answer clears it. The marks are ORed per partition
in ``fl_axs_rob`` and ``fl_axs_wr`` and registered once in ``fl_axs`` as
``quota_wait_q``, which holds the partition's new lines in the slave. It is
registered because the OR of up to 160 marks per partition feeds every split
slot, write slot and reorder-buffer entry. The ports have registers of their
own, loaded from the same OR (``quota_port_q`` drives ``axs_quota_wait`` to
``fl_msh`` and both pipes), and both copies carry ``keep`` so that synthesis
does not merge them. The hold therefore starts two cycles after the refusal
answer and ends two cycles after the last commit answer.

``axs_mshr_wait`` is the registered OR of the marks that wait for an MSHR of
their own partition. ``fl_msh`` raises the partition's prefetch reads to demand
order only on it, because a line that waits for write-back room gains nothing
from them. ``axs_quota_wait`` covers both quotas, so no probe of a waiting
partition allocates during either wait.

The read splitter still serves a waiting partition in its partition turn, but
a line of it takes a reorder-buffer entry in state ``ST_HELD`` and is not
offered to a pipe (``alloc_held``). The burst thus leaves its split slot at
the usual rate. A held entry joins the retry candidates once its partition no longer waits. The retry
register keeps whether its entry was held and registers a block bit from the
next value of ``quota_wait_q``. A held entry picked in the cycle before its
partition starts to wait is put back to ``ST_HELD`` instead of being offered.
Both outcomes of the block bit are formed from the retry pick and from the
retry register, and the pick enable, which comes late from the offer register,
only selects between them.

A write line slot records whether it has been issued (``sl_sent``). A write
that has not been issued is not picked while its partition waits, full-line
writes included. A slot made before the wait began (``sl_early``, set when its
partition did not wait in some cycle of its life) that a newer write of another
partition to the same line waits behind (``sl_xsucc``) is not held, because
that write can only be issued after it commits. A slot made during the wait is
held even then, so that the writes that can overtake a marked line all held
slots when the wait began.

A refusal with the quota bit parks on a wake event of its own partition when
its wake class is ``WAKE_MSHR``, rather than on any wake, and on the
``WAKE_WBB`` event when its class is ``WAKE_WBB``. ``fl_msh`` raises
``msh_wake_evt`` with ``msh_wake_part``, a vector of the partitions whose room
grew: a freed MSHR, a promise given back without a commit, or a change of the
partition's MSHR_MAX, PF_TOKENS or ENTRIES. ``fl_axs`` registers
``msh_wake_part`` beside the event, and a marked entry or slot wakes when the
registered vector holds its partition. The answer's ``now`` is ignored for
these refusals, because the room was judged at the commit. The answer is
retried at once on the registered event of its own class in the answer cycle.
``msh_wake_part`` leaves a flop one cycle after its raw event, so an MSHR freed
in the cycle before the commit is seen with the answer and one freed in the
commit cycle wakes the parked line. The MSHR rooms of ``fl_qos`` at a commit
show every older release.

A write-back room can rise up to one cycle after its ``WAKE_WBB`` event reaches
``fl_axs``, as the table shows for an event in cycle t. The answer formed in a
cycle is used by the commit in the next one.

=============================================  ===============  ==================
Event in cycle t                               Event at         First answer
                                               ``fl_axs``       with the room
=============================================  ===============  ==================
``mem_wb_done``                                t                t+1
TAKE or DROP fires (``wbb_wb_dec`` in t+1)     t+1              t+2
Room promise given back without a push         t+1              t
WB_MAX value reaches ``fl_qos``                t+1              t+1
=============================================  ===============  ==================

A commit in cycle c that is refused for want of write-back room was answered in
c-1, before the room rose, so the event came in c-1 or later. ``fl_axs`` keeps
the registered ``WAKE_WBB`` event one cycle longer (``wbb_prev_q``) for the
answer check, which therefore takes the events of c-1 and c (``wbb_free_q`` or
``wbb_prev_q`` in the answer cycle c+1). A parked line wakes on ``wbb_free_q``
alone, which carries every event from c+1 on. No event of either class is
missed, and releases of other partitions no longer send a partition's refused
lines round the pipes. ``fl_axs_chk`` asserts that a refusal on WB_MAX does not
park after an event of c-1 or c (``a_rob_wbb_not_parked``,
``a_wr_wbb_not_parked``).


Tag pipe
========

Each pipe takes one request per cycle. Stage 1 is the arbitration cycle, and
every later stage is one register stage.

=====  ========================================================================
Stage  Work
=====  ========================================================================
1      Receive buffer of every source, with the set from ``fl_set_hash``.
       Blocking test of the buffer heads, and ``fl_tag_arb`` grants one
       head. The grant is registered into stage 2, or into the skid register
       when the pipe is stalled.
2      Read of the tag bank row and the replacement-state row. MSHR lookup
       (``tag_mlk``), write-back buffer lookup (``tag_blk``) and, for a write,
       the write-data buffer read. All answers are registered by their owners.
3      SECDED decode of every way, tag compare, hit and lost vectors,
       replacement-state parity check. The results are captured in a
       register when stage 3 is stalled, because the RAM outputs and lookup
       answers they come from are valid for one cycle only. The compare does
       not wait for the correction (see Tag compare).
4      ``fl_tag_dec`` decides the outcome, the edit of the tag row, the new
       replacement-state row and the owner commands, and ``fl_tag_victim``
       picks the victim and the aged RRPVs. The edit names one way (the
       decision's way) with a mask of the entry bits it keeps and the bits it
       sets. A read hit sends its data-bank read from here when its bank
       select has a read slot (see Credits). The decision uses the way mask,
       retention quota and near bit of the request's partition from
       registers loaded one cycle earlier. A merge already
       ruled out by the stage-3 MSHR answer (filling, targets full, or a write
       behind a waiting read) becomes a refusal here, as does a write hit
       whose line has a live write-back buffer entry.
5      Commit (see Commit protocol). The edit is applied to the stage-4 row
       here, and adoption is decided with the pipe's LFSR as it stands at the
       commit. The row is pushed into the tag write buffer and the replacement
       state is written. A probe whose line lies in the range of a running
       maintenance operation is dropped here (``tag_rng_s5``, see
       Prefetcher). Answers, events, triggers, error reports and the
       monitor record are registered and appear one cycle later.
=====  ========================================================================

``fl_tag`` holds the tag banks, the replacement-state array, the stage-2
lookups and the tag write buffer, and places one module per stage around them.
A tag bank of the large build is two macro rows deep. Every 16 bits of its read
data take the row-tile select from a register copy of their own
(``SEL_GROUP`` of ``fl_ram_1rw``), and stage 3 picks the row of either bank or
of the stage-2 hold register with one copy of its selects per 16 bits
(``tag_pick_q``). No select then needs a buffer tree in front of the decode.

====================  ========================================================
Module                Contents
====================  ========================================================
``fl_tag_s1``         Receive buffers, set hashes, blocking test,
                      ``fl_tag_arb``, request record
``fl_tag_ctl``        Initialization, skid register, valid bits, request
                      records and event history of stages 2 to 5, advance and
                      hold
``fl_tag_s3``         Stall capture, SECDED decode, compare, parity check
``fl_tag_s4``         Stage-4 registers, ``fl_tag_dec``, data-bank read, its
                      slot counters and the record of queued reads
``fl_tag_s5``         The four stage-5 modules below and the owner commands
``fl_tag_s5_reg``     Stage-5 payload, parking slot, candidate register
``fl_tag_s5_commit``  Data-bank slot counters, checks made a cycle ahead,
                      commit, hold and leave
``fl_tag_s5_row``     Row edit and encode, replacement-state write, adoption
``fl_tag_s5_ans``     Answers, events, errors and the commit monitor
====================  ========================================================

The stage-5 payload is one vector whose fields are named in
``rtl/include/fl_tag_s5.vh`` (``P_*``). Stage 4 builds it once, and the parking
slot and stage 5 hold copies of the same vector.

Every source offers into a receive buffer of two entries in ``fl_tag_s1``
(``fl_rx_buf``, or two read slots for reads). Its ready is high while the buffer
holds fewer than two requests, so it comes from flops and never from the
arbitration. An empty buffer passes its offer straight through, so a request
offered to an idle pipe is granted in the cycle of the offer. The set of an
address is hashed on the way in and kept in the buffer. Each source other than
reads keeps its own order, and stage 1 arbitrates among the buffer heads:

==================  =======================  ================  ====================
Source              Buffer                   Offer             Ready
==================  =======================  ================  ====================
Read                ``tag_rd_slot_q``        ``axs_rd_*``      ``tag_rd_ready``
Write               ``u_wr_buf``             ``axs_wr_*``      ``tag_wr_ready``
Fill-side update    ``u_fupd_buf``           ``msh_fupd_*``    ``tag_fupd_ready``
Maintenance         ``u_mnt_buf``            ``mnt_req_*``     ``tag_mreq_ready``
Prefetch probe      ``u_prb_buf``            ``pfe_prb_*``     ``tag_prb_ready``
==================  =======================  ================  ====================

The two read slots and the read offer, when a slot is free to take it, are all
candidates for the read grant. A read is a head while no older read of its
partition waits, so the reads of one partition enter the pipe in the order in
which they were offered. Reads of one set, one line or one ID in different
partitions can be granted in either order, which the interface specification
allows (Ordering and hazards, two reads of one line), and the blocking below
keeps two of them out of the pipe at once. Among the heads that are not
blocked, the oldest one of a partition other than that of the last read grant
(``tag_rd_last_part_q``) is granted, and otherwise the oldest one. Reset
empties both slots and sets ``tag_rd_last_part_q`` to partition 0. A stream of
one partition therefore does not queue another partition's reads in front of the
pipe, and a read blocked by its set does not hold a read of another partition
behind it. ``fl_tag_chk`` models the reads in arrival order and asserts the
partition order and the turn.

Arbitration order is demand first, then fill-side updates, maintenance and
prefetch probes. Reads and writes alternate when both heads are ready. A source
whose head has been valid and not granted for 32 cycles becomes urgent and is
granted ahead of all others, the lowest source number first among urgent ones.
The wait is counted from the cycle in which the request became the head of its
buffer, so a request that waited behind another one of its source starts at
zero. For reads it is counted from the last read grant, or from the offer that
found the read slots empty. A head is blocked when its set is in the skid
register, in stages 2 to 5, in the parking slot, in the tag write buffer, or in
the set of a stage-4 read still queued in the data banks
(``tag_drd_wait_valid``, ``tag_drd_wait_set``, ``DRD_SLOTS`` per bank select),
so that no later commit to its row overtakes the queued read. No grant is made
before initialization has finished or while the skid register is full, and a
request is held back in a bubble cycle of the tag write buffer when its set lies
in the tag bank of the entry being drained. ``tag_fupd_wait`` is high while a
fill-side update is held in its buffer, and is what stage 5 takes as a fill-side
update waiting. An update that is granted in the cycle of its offer never waits,
so it does not count.

``fl_msh`` frees an MSHR once its fill-side update is taken, so a buffered
update no longer has an MSHR behind it. While an update waits in its buffer
every other source is blocked, because a request to its line that passed it
would miss in the MSHRs and the tags and allocate the line again. Updates come
only from fills answered with an error, so the hold is rare and lasts until
the update's set is free.

The pipe stalls in two places. A stage 5 that waits holds only itself in the
cycle of the wait. The request that enters from stage 4 in that cycle goes to
the parking slot, a copy of the stage-5 payload with a valid bit
(``tag_park_valid_q``), and stages 2 to 4 and the skid register hold from the
next cycle while the slot is full. Stage 5 loads from the slot when it is full
and from stage 4 otherwise. The owners' answers therefore reach only the
stage-5 registers, the slot's valid bit and the commit outputs, and the
enables of stages 2 to 4 come from the slot's valid bit and the read slot
counters below. The number of advances is the same as with a hold in the cycle
of the wait, so no commit moves. The slot loads its copy in every cycle in which
it is empty and carries the events seen since stage 2, as every held stage
does. A stage-4 read hit whose bank select has no read slot holds stages 2 to
4, decided from the slot counters, while stage 5 may still drain. A grant never
depends on owner answers, so at most one grant is taken during a
stall and parked in the skid register.

=================================  =======================  ==============================
Cycle                              Stage 5                  Parking slot and stages 2 to 4
=================================  =======================  ==============================
Request A waits in stage 5         A holds                  B enters the slot from stage 4,
                                                            the pipe advances
A commits                          A leaves, B loads from   Slot full, stages 2 to 4 hold
                                   the slot
B in stage 5                       B commits                Slot empty, the pipe advances
=================================  =======================  ==============================

A held stage 2 keeps its tag row in a hold register and does not read the bank
again, because the tag write buffer that a waiting stage 5 may need drains only
into a bank that stage 2 is not reading.

Tag compare
-----------

A way hits when its corrected entry is valid, not lost and holds the request's
tag. Stage 3 finds this from the stored entry and the syndrome in parallel with
the correction. Let the difference be the stored tag XOR the request's tag. The
corrected tag matches when the difference is zero and the syndrome names no tag
bit, or when the difference has exactly one bit set and the syndrome equals the
check bits of the difference, which is the syndrome of that single bit.

Maintenance requests
--------------------

Address operations look up the line and set/way operations name the way. An
address operation is answered with retry when the line has a live MSHR or an
unsent partial buffer entry, a set/way operation when the way is busy, and
either one on a ``NAK_PART`` or ``NAK_LINE`` at commit or on a pool shortage
while a fill-side update waits. When a retry decided in stage 4 is caused by
the MSHR of a prefetch that owns the way, ``tag_mcmd_promote`` asks ``fl_msh``
to raise its memory read to demand priority, so the step is not held behind a
stream of demand reads. A clean of a dirty line pushes a victim, reads
the row and clears the dirty bit. An invalidate writes the entry to zero.
Set/way invalidate and clean-invalidate without the partition filter rewrite a
lost way, which is the only way out of the lost state. ``MOP_RELEASE_WAY``
clears the retained bit of a line owned by ``mnt_req_part``. A busy way does
not hold it back. The release leaves the data alone, and the only tag write a
fill can cause is the invalidation after a fill error, which clears the
retained bit as well. Its monitor record can therefore show the way busy, and
a release step on a prefetch line in flight is a record with no change.

Lookups of address operations (``tag_blk_mnt``) and maintenance pushes
(``tag_bcmd_mnt``) are marked for ``fl_wbb`` (see Write-back buffer).

``MOP_SCRUB_SET`` rewrites a row with a correctable tag error and a
replacement-state row with a parity error, as every pass does, and scrubs the
data row of one way, kept in ``tag_scrub_way_q`` and moved on after the pipe's
last set. A valid way that is not busy gets a data-bank write with no strobes,
a read-modify-write that writes the row back only when a word had an error.


Commit protocol
===============

Stage 5 decides from registers alone. Every owner of a resource that a commit
may use (``fl_msh`` for MSHRs, merges and prefetch tokens, ``fl_wbb`` for
write-back entries, partition write-back room and the entries named by a
lookup, ``fl_dat`` for bank queue slots) answers one cycle ahead, for the
request that will stand in stage 5 in the next cycle, and registers its answer.
The commit, the stage-5 hold and every fire then leave ``fl_tag`` from flops
with a gate or two, and no answer crosses a unit border in the cycle in which
it is used.

Candidates and stage-5 status
-----------------------------

In every cycle ``fl_tag`` presents two candidates to the owners of each pipe.
The *next* candidate (``tag_cand_*``) is the request that loads stage 5 at the
end of the cycle when stage 5 does not hold: the parked request when the
parking slot is full, the stage-4 request otherwise. Its fields come from the
stage-4 and parking registers, which hold the results of stages 2 and 3, and
never from the stage-4 decision. They leave a candidate register loaded with
what the slot or stage 4 holds in the next cycle, and ``tag_cand_valid`` is low
in a cycle in which a stage-4 read hit waits for a read slot. Because stage 4 has
not yet chosen a victim or applied the way mask, ``tag_cand_alloc`` and
``tag_cand_push`` may ask for more than the request takes. An owner then
promises an entry or room that stage 5 does not use, and the commit or leave
gives it back:

=====================  ===============================================================
Field                  Meaning
=====================  ===============================================================
``tag_cand_valid``     A request loads stage 5 at the end of the cycle if stage 5 does
                       not hold
``tag_cand_src``       Source (read, write, probe, maintenance)
``tag_cand_addr``      Line address
``tag_cand_part``      Partition
``tag_cand_miss``      No valid way of the set hit (a possible allocation or bypass)
``tag_cand_alloc``     The source is a read, write or probe, so the request allocates
                       an MSHR if it misses without an MSHR hit
``tag_cand_push``      ``tag_cand_miss`` and ``tag_cand_alloc``: the request may push
                       a dirty victim or a write that does not allocate
``tag_cand_mhit``      The stage-2 MSHR lookup hit, with ``tag_cand_midx``
``tag_cand_bhit``      The stage-2 write-back lookup hit, with ``tag_cand_bidx`` and
                       ``tag_cand_bfull``
=====================  ===============================================================

The *held* candidate is the request in stage 5, whose command fields
(``tag_mcmd_*``, ``tag_bcmd_*``, ``tag_dop_*``) are registers. ``fl_tag`` also
drives, from flops and at most a gate or two, the status of each pipe's stage 5
in the cycle:

==================  ===========================================================
Signal              Meaning
==================  ===========================================================
``tag_s5_commit``   Stage 5 commits. Every command it presents fires.
``tag_s5_leave``    Stage 5 leaves without committing (refused, dropped, retry)
``tag_s5_hold``     Stage 5 holds its request for another cycle
==================  ===========================================================

Exactly one of the three is high while stage 5 is valid. Each owner prepares an
answer for the next candidate and one for the held candidate and registers the
held one when ``tag_s5_hold`` is high, the next one when ``tag_cand_valid`` is
high and stage 5 does not hold, and none otherwise. Both pipes are answered in
the same cycle by the same logic, so one entry, token or unit of room is never
promised to two requests.

``fl_msh`` and ``fl_wbb`` each keep a copy of the senior pipe (``senior_q``),
which resets to pipe 0 and passes to the other pipe in the cycle after the
senior pipe's stage 5 commits or leaves. A senior pipe whose stage 5 holds or
is empty stays senior. The two copies change on the same status signals and
are always equal, which ``fl_slice_prop_chk`` asserts (``a_senior_same``).

Answers and promises
--------------------

An answer either accepts, with the entry it will use, or refuses, with its
cause. The cause travels with the refusal, and ``fl_tag`` never infers it from
other state.

=================  ============================================================
Cause              Meaning
=================  ============================================================
``NAK_NONE``       Accepted. The entry is promised.
``NAK_POOL``       No free entry in the pool (MSHRs, write-back entries), or the
                   demand reservation for a prefetch, or merge-queue room
``NAK_PART``       The partition's MSHR_MAX or WB_MAX room is zero
``NAK_TOKEN``      The partition holds no prefetch token
``NAK_LINE``       The named MSHR or write-back entry no longer serves the line:
                   not live for it, filling, targets full, a write behind a
                   waiting read, staged for memory, forwarding, or held
=================  ============================================================

``fl_msh`` answers every candidate that hit an MSHR in the stage-2 lookup, and
every candidate with ``tag_cand_alloc`` that missed in the tags. A tag hit on a
line whose fill is in flight is a merge with ``tag_cand_miss`` low. With
``tag_cand_mhit`` the answer is for a merge into ``tag_cand_midx``, otherwise
for an allocation, which also covers a probe's prefetch token and the demand
reservation. ``fl_wbb`` answers with ``tag_cand_bhit`` for a TAKE, COPY or DROP
of ``tag_cand_bidx``, and with the partition's write-back room for a candidate
with ``tag_cand_push`` that is not a maintenance request. Both flags are set
before stage 4 has chosen the victim, so an owner may promise more than the
request takes. For a TAKE or COPY, ``fl_wbb`` takes the destination MSHR
from ``fl_msh``'s registered answer (``msh_ans_idx``), not through ``fl_tag``.
A read hit needs no answer. Stage 5 uses an answer only for a
command that the stage-4 decision gave it, so a full-line write miss that
needs no MSHR is never refused on an MSHR answer, and a miss with a clean
victim never waits for write-back room. The one exception is the token answer
of a probe that stage 4 dropped without a candidate way (see Stage-5 decision). A promise that the decision does not use
is released when the request commits or leaves.

A promise freezes what it promised while it lasts:

* A promised MSHR or write-back entry is taken off the free list, and the
  promise counts against the partition's MSHR or write-back room and, for a
  probe, against its prefetch tokens. The commit takes the promised entry
  without a second check.
* An MSHR with a merge promise outstanding is not freed until the promised
  request commits or leaves, and it starts no fill in a cycle in which a merge
  into it is answered. A held merge that presents its command is answered in
  every cycle, so its fill or forward waits in ``fl_msh``'s input buffer until
  the request commits or leaves.
* A write-back entry named by a TAKE, COPY or DROP promise is neither offered
  to memory nor reclaimed until the request commits or leaves.
* A promise that ends without a commit (``tag_s5_leave``, a hold, or a commit
  whose decision did not use the command) is released. A released allocation
  raises the same pool and partition free events as a freed entry, so a request
  refused against the promised entry is woken. A change of MSHR_MAX, PF_TOKENS
  or ENTRIES raises the MSHR free event of its partition, and a change of any
  WB_MAX value raises the ``WAKE_WBB`` event.

An MSHR, merge or write-back room promise lasts one cycle. While stage 5
holds, its promise is given back and the held candidate is answered again on
the owner's state after the cycle's own events, as if it had none. A promise
that the same held candidate takes again in that cycle raises no free event.
A lowered MSHR_MAX, WB_MAX or PF_TOKENS therefore applies to a held request at
its next answer. Only a promise of a named write-back entry lives on while
stage 5 holds (see Write-back buffer).

The owners judge the two pipes in one order. A held candidate goes ahead of a
next candidate, and between two held or two next candidates the senior pipe
goes first. The second pipe is judged on what the first leaves, and a shortage
caused only by the first pipe's promise in the same cycle is answered
``NAK_POOL``. A freed MSHR or unit of room therefore goes to a waiting stage 5
before any new candidate of either pipe, and two waiting stage 5s cannot each
hold a unit that the other needs, because the senior one is answered first on
every unit in every cycle until it commits or leaves.

Beside each pipe's answer, ``fl_msh`` registers ``msh_ans_room``. It is set
when an allocation is answered ``NAK_POOL`` on the partition's MSHR room alone,
either because a room that is not zero is used up by uncounted allocation
events and promises, or because the other pipe's claim in the same partition
took its last unit. It is clear when the pool, the demand reservation or the
merge-queue room is short as well, and for every other answer. A room of zero
that waits for a release in flight leaves it clear, because the partition is
then below its MSHR_MAX and the release's wake can pass before a marked line
parks in the slave.

Credits
-------

Two needs are known only late in stage 4, after victim selection: a write-back
entry for a dirty victim, a write that cannot allocate or a maintenance clean,
and the bank queue slot of a stage-5 data operation. These are credits held in
``fl_tag`` and spent by stage 5 only when the decision needs them.

* ``fl_wbb`` keeps one free entry pre-granted to each pipe
  (``wbb_credit_valid``, ``wbb_credit_idx``). A push spends it, and the buffer
  grants the next free entry from its flops at the earliest one cycle later.
  The victim read's destination in ``fl_dat`` is the credited index, which
  ``fl_dat`` takes from ``fl_wbb`` directly. The partition's write-back room
  for a push is part of ``fl_wbb``'s registered answer.
* ``fl_dat`` keeps a queue of ``DOP_SLOTS`` data operations for each pipe and
  bank. ``fl_tag`` counts the free slots of each from the fires it made and
  ``dat_dop_credit`` pulses, which ``fl_dat`` raises from a flop when a slot
  issues into its bank. The stage-4 bank read of a read hit is credited the same
  way (``DRD_SLOTS`` and ``dat_drd_credit``), and a queue that is empty passes
  its operation straight into the bank, so the hit latency holds.

A pipe without the credit it needs waits in stage 5 as for a pool. A single
free entry wanted by both pipes is granted to the senior pipe, and a credit
passes between the pipes as described under Write-back buffer, Credits.

Stage-5 decision
----------------

Stage 5 combines the registered answers, the credits, the tag write buffer room
and the partition-control checks it owns (the stale way mask, retention quota
and prefetch insertion, the maintenance range of a probe). The outcome of a
request that cannot commit depends on its source and on the cause:

==============================================  ===============  ==========  ===============
Cause                                           Demand           Probe       Maintenance
==============================================  ===============  ==========  ===============
``NAK_POOL`` from ``fl_msh``                    Wait in stage 5  Back        Wait in stage 5
``NAK_POOL`` from ``fl_wbb``                    Wait in stage 5  Dropped     Wait in stage 5
No write-back credit                            Wait in stage 5  Wait        Wait in stage 5
No data-bank slot or tag write room             Wait in stage 5  Wait        Wait in stage 5
Pool or credit wait, fill-side update waiting   Refused          (as above)  Retry
MSHR room short, other partition behind         Quota refusal    (as above)  (as above)
``NAK_PART`` or ``NAK_LINE``                    Refused          Dropped     Retry
``NAK_TOKEN``                                   (none)           Back        (none)
``NAK_TOKEN``, probe without a candidate way    (none)           Back        (none)
Partition controls changed since stage 4        Refused          Back        (none)
Maintenance range, quota wait at commit         (none)           Dropped     (none)
Refusal decided in stage 4                      Refused          Dropped     Retry
==============================================  ===============  ==========  ===============

A probe answered ``NAK_POOL`` by ``fl_msh`` or ``NAK_TOKEN`` goes back to the
prefetcher. A probe that missed in the tags, the MSHRs and the write-back buffer
but found no candidate way is marked in its stage-5 payload (``P_BARE``) and
also goes back on ``NAK_TOKEN``, so it waits for the next token. Stage 5 reads
that answer only in the probe's first cycle there, because ``fl_msh`` answers a
held request without a command as ``NAK_POOL``. Any other answer drops it as
stage 4 decided. A probe that lacks a write-back credit, a data-bank slot or tag write
room waits in stage 5, as a demand request does. A probe short of any other
resource is dropped. ``NAK_PART`` for a probe means its partition is at
MSHR_MAX, or that its partition's lines wait on the quota, and the probe is
dropped, also when its partition controls have changed since stage 4. Stage 5
also drops a probe that allocates while ``axs_quota_wait`` of
its partition is set in the cycle before the commit, because the answer it
commits on was made a cycle earlier, possibly before the wait began.

A demand request answered ``NAK_POOL`` with ``msh_ans_room`` is refused instead
of waiting when a demand request of another partition is in the parking slot, in
stages 2 to 4, in the skid register or in a read slot of stage 1. Its partition
then holds MSHR_MAX misses once the counts catch up, unless the other pipe's
claim that took the last unit leaves without a commit, so the refusal is made as
for ``NAK_PART``: the MSHR wake class and the quota bit are set, the slave marks
the line, and the partition's quota wait begins. This keeps one partition at its
MSHR_MAX from holding another partition's hits, while the marked line is still
retried ahead of its partition's newer lines. A ``NAK_POOL`` without
``msh_ans_room`` (the pool, the demand reservation, the merge-queue room or a
room of zero that waits for a release) waits in stage 5 as the table gives, and
takes the next freed MSHR first. The partitions behind stage 5 are decoded from
the stage registers and the read slots, so the owners' registered answers remain
the only inputs of the cycle. ``fl_msh`` counts the partition as waiting from
such a leave, as it does for a ``NAK_PART`` leave, to keep its probes from
allocating before ``axs_quota_wait`` shows the wait. ``fl_tag_chk`` asserts that
every quota refusal has one of these causes (``a_quota_cause``) and that a room
answer with another partition behind leaves at once (``a_room_yield``).

A demand or maintenance request without its write-back credit waits as for a
pool and, like one, is refused (or retried) with ``WAKE_WBB`` and ``now`` when
a fill-side update waits. A ``NAK_PART`` or ``NAK_LINE`` from either owner
refuses at once, also when the other owner answered ``NAK_POOL``. A request
refused or retried in stage 4 raises ``tag_s5_leave`` in its first cycle in
stage 5. It presents no command, so no promise stands for it.

A write of the row or a fill into the way must not overtake a stage-4 read hit
that is still queued in ``fl_dat``. ``fl_tag`` keeps the sets of the queued
reads per bank select in the order they were sent, and removes the oldest on
each ``dat_drd_credit`` pulse. Stage 1 grants no request of such a set (see Tag
pipe), and the read hit itself presents no bank operation or MSHR command in
stage 5, so stage 5 never waits for a queued read. The checker asserts that no
bank operation or MSHR command commits while a read of its set is queued
(``a_read_not_passed``).

Every check of stage 5 that ``fl_tag`` owns is a flop when the cycle starts.
The way mask, retention quota and near bit of the request's partition are
registered for stage 4, and a commit in cycle c is checked against the controls
that ``fl_qos`` drove in cycle c-1. In c-1 the stage-4, parked and held
requests each compare their decision's controls with the live ``qos_*`` inputs,
the maintenance range and ``axs_quota_wait`` into flops (``tag_stale_*_q``,
``tag_rng_*_q``, ``tag_qwait_*_q``), and the load of stage 5 picks one of
them. A change of a control in cycle c is seen by the commits from c+1 on. The retention mode is
registered in the same way, and the adoption test applies the LFSR step of a
commit in the cycle before, which ``fl_qos`` takes one cycle late from the
registered ``tag_lfsr_step``. That step is left out when ``qos_lfsr_loaded``
shows a seed load in the cycle before (see Partition controls). The data-bank slot counters, the tag write buffer
room and ``tag_fupd_wait`` are flops as well. Only the owners' registered
answers (``msh_ans_nak``, ``wbb_ans_nak``, ``wbb_push_nak``,
``wbb_credit_valid``) reach ``tag_s5_commit``, ``tag_s5_leave``,
``tag_s5_hold`` and the fires in the cycle, through a few gates. These are the
only paths of ``fl_tag`` from an input to an output in the same cycle. The
line of the bank operation (``tag_dop_addr``) is selected when stage 5 loads
and leaves a register of its own. ``tag_mcmd_promote`` leaves a stage-5
register, because a promoting maintenance step has no command and leaves in
its first cycle there.

Timing of a commit
------------------

==========  ==============================================================  ================================
Cycle       ``fl_tag``                                                      Owner
==========  ==============================================================  ================================
c-1         Request R in stage 4 (or parked) is the next candidate          Answers R, registers the answer
                                                                            and promise at the end of c-1
c           R in stage 5. Commit, hold or leave from the registered         Takes the fire (commit) or
            answers and credits. The next candidate is presented.           releases the promise (leave),
                                                                            and answers the next candidate
                                                                            or, on hold, R again
c+1         Answer, events and monitor record of R leave ``fl_tag``         Allocation events to ``fl_qos``
==========  ==============================================================  ================================

A request that waits in stage 5 for a pool commits one cycle after the
owner's state first allows it, one cycle later than with a same-cycle answer.

The commit monitor (``tag_mon_*``) reports every request that leaves stage 5,
one cycle later, with its outcome, the victim, the set and the busy ways that
the decision saw. For a set/way maintenance step the line address is that of
the line in the way.

Wake classes and carried events
-------------------------------

A refusal carries a wake class: ``WAKE_MSHR`` for ``fl_msh`` (including the
stage-4 merge refusal) and ``WAKE_WBB`` for ``fl_wbb`` (including the stage-4
refusals on a buffer entry). ``msh_free_evt`` is raised in the cycle after an
MSHR is released. The ``WAKE_WBB`` event is ``wbb_free_evt`` (see Write-back
buffer, Counts and events), ORed in ``fl_slice`` with ``mem_wb_done`` and with
``qos_wb_free``. A request refused on its partition's write-back room therefore
also wakes when one of the partition's write-backs completes at memory, and
when a WB_MAX value changes (``qos_wb_free`` leaves a flop of ``fl_qos`` in the
cycle after the new value arrives). Both owners register their event because it follows late handshakes and
the commit fire, while the owner's own state changes at once. Every stage
register keeps the events seen since the request entered stage 2. The answer
carries ``now`` when an event of its class was seen up to and including the
commit cycle, which covers entries freed from the cycle before stage 2 to the
cycle before the commit, and also when the request gave way to a fill-side
update. ``fl_axs`` takes both events through a further register, because they
reach every parked entry. It retries at once on ``now`` or on an event of the
cycle before the answer (for ``WAKE_WBB`` of either of the two cycles before
it, see Quota wait), and otherwise parks the request. A parked request
wakes on an event of its class from the previous cycle, so an entry freed in
the commit cycle wakes the request two cycles after the answer.


Tag write buffer
================

``fl_tag_twb`` holds two rows, each with its set and an age count. A commit that
writes the tag pushes the whole re-encoded row, every way included, into the
free slot. Stage 5 waits while both slots are full. An entry drains into its
bank in a cycle when stage 2 does not start a read of that bank, and when both
entries target one bank the older drains first. Two entries of different banks
drain in the same cycle.

A set held in the buffer blocks stage 1 for that set. Stage 1 inserts a bubble
for an entry when a head other than a prefetch probe is blocked by it or when it
has waited two cycles. A probe that the entry holds up waits for the two cycles,
so that a probe never holds back a demand request of the entry's bank. In a
bubble cycle no request of that entry's tag bank (``set[1]``) is granted, and a
request of the other tag bank may still be. Stage 2 then leaves the entry's bank
free in the next cycle, so traffic that keeps reading one bank cannot hold a tag
write back, and a read of the other bank loses no cycle.

A lost way is re-encoded with two check bits inverted (``TCHK_LOST``), so it
stays uncorrectable through any rewrite of its row.


Replacement-state array
=======================

Each pipe has one ``fl_ram_1r1w`` of ``SETS/2`` rows. A row holds, per way, a
2-bit RRPV, an accessed bit and a prefetched bit, and one even-parity bit for
the row. Stage 2 reads the row, and stage 5 writes it at every hit and
allocation and after a parity error. A parity error replaces the row with
RRPV 3 and both bits clear before stage 4 uses it.

Victim selection in ``fl_tag_victim`` works on the candidate vector (mask of the
partition, not retained, not busy, not lost). It takes the lowest invalid
candidate, or else the lowest candidate of the highest RRPV class present, and
ages every candidate by the distance of that class from 3. The adoption test
(quota and a second non-retained way of the mask) is made in stage 4 and the
LFSR test in stage 5, where ``tag_lfsr_step`` is raised for every adoption
candidate that commits.


Data banks
==========

``fl_dat`` has four ``fl_dat_bank`` instances. Bank ``b`` serves pipe ``b % 2``,
and the pipe's bank select is ``b / 2``. Each bank holds one ``fl_ram_1rw`` of
``DBANK_ROWS`` rows of eight 72-bit words and performs one array access per
cycle. A read is checked two cycles after the array access. The syndromes are
formed from the array output and registered with it, and the next cycle
corrects the words (``fl_ecc_fix``). The queues of a bank, their order against
the fills, the issue of fills and queued operations and the slot credits are kept
in ``fl_dat_bank_queue``.

Bank queues and credits
-----------------------

Each bank has a queue of ``DOP_SLOTS`` stage-5 operations and a queue of
``DRD_SLOTS`` stage-4 read hits of its pipe. ``fl_tag`` counts the free slots of
each queue, starting at the queue size. A fire to the bank spends one slot, and
the bank returns one with a pulse on ``dat_dop_credit[pipe*2+select]`` or
``dat_drd_credit[pipe*2+select]`` in the cycle after every issue from the
queue into the array. The pulses come from flops. A fire therefore always finds
a free slot, even when the pulse of the same cycle is counted at once.

An operation that reaches an empty queue while the bank is free goes into the
array in the cycle it arrives, so a read hit keeps the latency of Budgets. In
any other case it waits in the queue. A victim read takes its write-back
destination from ``wbb_credit_idx`` of its pipe in the cycle of the fire and
keeps it in the queue entry.

Bank arbitration, highest first:

=====  ===============================================================
Rank   Operation
=====  ===============================================================
1      Second half of a pending write (read-modify-write, corrected
       write-back, victim read followed by a full write)
2      Locked read-correct-write from the bank's queue
3      Fill write from ``fl_msh``
4      The older of the heads of the stage-5 queue and the stage-4
       queue
=====  ===============================================================

A fill and a queued operation start only when the bank is open (no lock, no
pending write, empty correction queue). The stage-5 operations and stage-4
reads of a bank issue in the order in which they were fired, and an operation
fired by stage 5 is older than a stage-4 read of the same cycle. A read
therefore never waits behind a younger operation.

Fills enter through a two-entry receive buffer (``fl_rx_buf``), whose ready
(``dat_fill_ready``) comes from its count alone. The order of a fill against
the pipe operations of its bank is the order in which they reach ``fl_dat``,
and a fill taken into the buffer is older than a pipe operation of the same
cycle. A pipe operation waits for every older fill of its bank, which the bank
counts, and a fill at the head of the buffer waits for the older queue entries
of its own row. A victim read is thus always done before the fill of its way,
and a read hit that the tags allowed after a fill's acceptance reads the filled
line. A fill that waits holds the buffer, and the fills behind it wait as well.

A stage-4 read that arrives while both queues of its bank are empty goes into
the array ahead of a fill when that fill is the only one of its bank still
waiting and is for another row, because such a fill cannot change what the
read returns. A fill is passed at most once in a row, so a stream of reads
cannot hold it back. The fill's ready does not depend on the stage-5 fire,
which reaches ``fl_dat`` too late for it, so the read also goes ahead of a
stage-5 operation fired to the bank in the same cycle. This is the one case in
which a read issues before an older pipe operation. Stage 1 grants no set that
is in stages 2 to 5, so that operation belongs to another set and row, and it
waits in its queue behind the fill. A stage-5 operation for the read's own row
would hold the read as well, and the bank would then stay unused for that
cycle.

A stage-4 read that arrives while both queues of its bank are empty, with no
fill of its bank waiting and the bank open, also goes into the array ahead of a
fill of its bank taken in the same cycle, when that fill lies behind the head of
the fill buffer and is for another row. Such a fill cannot
issue before the next cycle, so the read does not delay it, and it does not
count as passed. The read takes this path only when no stage-5 operation of the
bank is queued or fired in that cycle. The bank checker accepts no other read
ahead of an older fill or operation.

A victim read needs a free entry in its pipe's victim queue and a read hit one
in the return queue. Each of those queues takes one entry per cycle, so when
both banks of a pipe have such a read ready, they take turns on a bit that
toggles every cycle. A bank with no competing read of the other bank uses the
queue in every cycle.

Operations
----------

===============================  ======  =============================================
Operation                        Cycles  Notes
===============================  ======  =============================================
Read hit                         1       Result to the pipe's return queue
Full write, fill write           1       A fill may carry poisoned words
Victim read                      1       Data and poison mask to ``fl_wbb``
Victim read then full write      2       Full-line write miss, dirty victim
Partial write                    4       Read, correct, merge, write, bank locked
Scrub (write with no strobes)    3 or 4  Writes only if a word had an error
Read-correct-write               3 or 4  Writes only if the error is still there
===============================  ======  =============================================

A read hit or a victim read that is not overwritten next cycle queues its row
for a read-correct-write when any word was correctable. The queue holds three
rows per bank, and the bank is locked from the re-read to the write, so the
correction never overwrites a newer write. Every read-correct-write loads the
write-back registers, and only one that still finds an error makes them valid.
This keeps the error decision off the enables of the 512 data bits. For the
same reason a write at the head of the stage-5 queue loads them whenever the
bank is open, before its issue is decided. A word that decoded as
uncorrectable is rewritten with the reserved check pattern of ``fl_ecc_enc``
(all check bits inverted), which always decodes as uncorrectable. A full write
clears it. A fill is encoded by an encoder of its own, so its issue selects
only finished code words.

Results
-------

Each pipe has a four-entry return queue and a two-entry victim queue. Their
room counts the entries held and the reads past their array cycle, and a read
in its array cycle is counted through the bank's flight flag, so the room seen
by a bank covers every earlier read of the pipe. The return data
(``dat_rret_*``) and the victim data (``dat_vic_*``) leave output registers.
A result goes straight into its register when its queue is empty and the
register is free, so the queues add no cycle. The two return queues are served
round-robin toward ``fl_axs`` while ``axs_dret_ready`` allows it, and the
register holds while the slave is not ready. Victim data has no back-pressure
and is written into the buffer in the cycle it appears.

Each bank registers its error report, so a data error reaches the error log one
cycle after the check (see Errors).


MSHRs
=====

``fl_msh`` holds ``MSHRS`` entries. The entry table (``fl_msh_ent``) keeps in
flops the line address, set, way, partition, target count, the no-allocate
flag, the current and the allocating prefetch flag, a promoted flag, a
memory-read-pending flag, a has-read flag, filled, written and answer-ready
flags, and the fill response and poison mask. The target list of an entry has
``TARGETS`` slots of 8 bits, each a read (ROB index) or a write (write-data
buffer index) with its type bit, kept in arrival order in ``fl_msh_tgt``.

Lookup is a parallel compare over every live entry, one per pipe per cycle,
answered in the next cycle with hit, index, filling, prefetch, has-read, full
and no-allocate. The busy vector of the set is built from the entries that own
a way and whose bank write (or fill-side update) has not yet been accepted.

A target is written in its commit cycle, into slot 0 by an ALLOC and into the
slot named by the count by a MERGE. The lists sit in two ``fl_ram_1r1w``
arrays of ``MSHRS`` rows of ``TARGETS`` x 8 bits, one per tag pipe, each
written one slot at a time through the write mask. A line belongs to the pipe
of ``set[0]``, so a row is written only by the pipe of its entry, and the other
array's row of that index is never used. The filled flag is set in the cycle
after the fill or forward enters the merge queue. From then on a merge into the
entry is answered ``NAK_LINE``. Answer-ready is raised no earlier
than two cycles later, so no target is written into an entry in or after the
cycle in which the answer engine starts on it. The checker asserts this
(``a_tgt_write_idle``) and the unit proof proves it
(``p_target_write_early``).

Answers
-------

``fl_msh`` answers a candidate with ``tag_cand_mhit`` as a merge into
``tag_cand_midx`` whether or not ``tag_cand_miss`` is set, because a line whose
fill is in flight already hits in the tags. A candidate that missed, has
``tag_cand_alloc`` and no MSHR hit is answered as an allocation. Any other
candidate, and a probe that hit an MSHR, gets no promise. A merge is refused
with ``NAK_LINE`` when the entry no longer holds the line, is filled, has
``TARGETS`` targets, or when a write would follow a read, and with
``NAK_POOL`` when a write finds no merge-queue room.

An allocation is judged against the partition's MSHR room and, for a probe,
its token room. The count in ``fl_qos`` sees an allocation two cycles after
its commit, so the room is reduced by the registered allocation events of the
partition and by its allocation promises that fire in the cycle, up to
four in all. The request needs one unit of what is left, and the pipe judged
after the other pipe's claim in the same partition needs two. A shortage caused
only by that claim is answered ``NAK_POOL``, or ``NAK_TOKEN`` when the claim
takes a probe's last token. A room that is not zero but is
used up by events and promises is answered ``NAK_POOL`` as well, so the request
waits in stage 5 for the count, unless a demand request of another partition is
behind it (see Stage-5 decision). A room of zero is treated as described for
releases below.

A fill or forward does not enter the merge queue in a cycle in which a merge
into its entry is answered, which a held merge is in every cycle. It
waits in the memory receive buffer or in a parking slot, and it may enter in the
cycle of the commit or leave, behind the merge's own write, which the queue
takes first. Each pipe therefore holds back at most one entry in a cycle, and
the answer never depends on the cycle's fills. The merge-queue room of a
promised write is counted from the queue less the entry retiring in the cycle,
every write still promised, and one slot each for a memory fill and a forward
if either is offered.

An allocation promise that ends without its command firing puts the entry back
on the free list in the same cycle. It raises ``msh_free_evt``, ``msh_wake_evt``
and the partition's bit of ``msh_wake_part`` in the next cycle, as a freed entry
does, and no count event. ``msh_alloc_evt``, ``msh_alloc_part`` and
``msh_alloc_pf`` leave flops one cycle after a fire and take the partition and
class of the promise that fired. ``msh_rel_evt``, ``msh_rel_part`` and
``msh_rel_pf`` follow freed entries only. A promise made for a conservative
``tag_cand_alloc``, such as a write that pushes to the write-back buffer
instead, is therefore never counted against the partition in ``fl_qos``.

The senior pipe is judged alone when both pipes present a held candidate or
both a next candidate (see Answers and promises), and the unit test follows its
changes. ``fl_msh_chk`` asserts that a senior demand allocation never holds a
second cycle on ``NAK_POOL`` while the junior pipe holds an allocation promise
of the same partition (``a_senior_first``). A senior write answered while the
merge queue had no room for a write is left out when the junior's promise is
for a read, because a read does not need that room.

A probe's allocation is judged on the quota wait first, then on its token, and
only then on the pool and the partition's MSHR room. While ``axs_quota_wait``
is set for a partition, ``fl_msh`` answers a prefetch allocation of that
partition with ``NAK_PART``, also when the pool is at ``MSHR_RSV``, and stage 5
drops the probe. A probe of a partition without a token is answered
``NAK_TOKEN`` whatever else it lacks, so it goes back and is never dropped for
MSHR_MAX before its partition has a token. The checker asserts that no prefetch
of a waiting partition allocates (``a_pf_waiting_no_alloc``).

Merge buffer
------------

Write data merged into an MSHR, fills from memory and forwards from the
write-back buffer all pass one four-entry merge queue in ``fl_msh_buf``, in the
order pipe 0, pipe 1, memory fill, forward within a cycle. The queue feeds a
two-stage merge pipeline on one ``fl_ram_1r1w`` row per MSHR (512 data bits and
a 64-bit byte mask). The first stage reads the old row when a write has already
merged into that MSHR, or takes it from the previous merge. The second stage
writes the merged row. A write overrides older bytes and a fill fills only the
bytes no write has set. A fill raises answer-ready for its MSHR. Promised writes
count as used. The entry that retires in a cycle frees its slot for a forward
in that cycle, so a forward always finds room. A memory fill is taken while
fewer than three entries are used, and a pipe write is promised only the room
left after both. A forward for an entry held back by a merge waits in one of
two parking slots while other forwards pass it. At most two entries are held
back and each has one forward, so the slots never overflow (``p_park_room`` of
the unit proof).

Answer engine
-------------

One MSHR is answered at a time, chosen round-robin among the answer-ready
entries. The pick is made one cycle ahead into a next-entry register, which
holds the index, the entry's fields, its target row and its merged line, so a
start copies flops into flops and the late readies only enable it. The register
is loaded when it is empty or its entry starts, from the entries ready in that
cycle other than its own, rotating upward from the index it last held. When no
other entry is ready, it takes the entry whose fill finishes merging in that
cycle together with the merged line from the merge stage, so the pick costs no
cycle on a miss. Otherwise the line is read from the merge buffer in the cycle
of the pick, or in a later cycle when merges hold the read port, and kept when
it returns. The target-list rows of both pipes are read with every pick, and
the row of the entry's pipe (stored ``set[0]``) is kept. The fields of an
answer-ready entry no longer change: the response and poison are written when
the fill enters the merge queue, at least two cycles earlier, and no target is
written after that.

The engine starts when the register holds its line or the read of the line
returns in that cycle. The first answer comes one cycle after the start. The
target count is copied from the entry table at the start. The engine answers
the targets in order: a read target on ``msh_rret`` with valid/ready, a write
target on ``msh_wdone`` in one cycle. Every output of the engine leaves a
register: the line, the current target, the responses and the valids of
``msh_rret`` and ``msh_wdone``, the bank write, the fill-side update and the
error report. Outputs that the owner also reads itself (``msh_ans_idx``,
``msh_free_cnt``, ``msh_mrd_valid``, ``msh_mrd_idx`` and the allocation
events) have registers of their own, and no input reaches an output in the
cycle. In parallel it presents the bank
write, or after a fill error the fill-side update to the pipe of the set. The
MSHR is freed in the cycle in which the last target is answered and the bank
write has been accepted, and one cycle after an update was accepted, so that
``tag_fupd_ready`` only loads two flops. The free count and the entry's live
bit change at the end of that cycle, and ``msh_free_evt``, ``msh_rel_evt`` and
``msh_rel_part`` follow from flops in the next one. Because ``fl_qos`` lowers
the partition's MSHR count only at the end of that next cycle, the commit
answers add the registered release to a partition room of one or more, which
raises it by one. A room of zero is not raised, because the partition may hold
more than a lowered MSHR_MAX. A request that finds a room of zero and a release
of its partition in the register, or in the cycle of the answer, is answered
``NAK_POOL`` instead, so a demand miss waits in stage 5 and is judged again on
a count that includes the release. The free count already includes an entry
freed in the cycle of the answer, so without the second case a partition that
holds the whole pool would be refused on its quota at every release. A read answer carries the fill's error response, or SLVERR when the forwarded line had poisoned words.

Memory read picker
------------------

Entries with a read pending are offered on ``msh_mrd`` through one offer
register. The pick prefers demand entries and rotates upward from the last
offered index. The entry on offer is left out of the next pick, so a read that
``fl_mem`` holds back is replaced by another one in the next cycle. A demand
MERGE clears the current prefetch flag, which promotes an unsent prefetch read
to demand priority. ``tag_mcmd_promote`` sets the promoted flag of a busy
prefetch entry on the named set and way, which gives its read demand priority
while the entry stays a prefetch for lookups and events. Every live prefetch
entry of a partition with ``axs_quota_wait`` set is promoted in the same way,
because the partition's marked lines wait for its releases. Entries allocated
with ``from_wbb`` send no read.


Write-back buffer
=================

``fl_wbb`` has ``WBBS`` entries. Flags per entry are occupied, live (unsent and
visible to lookups), full, data present, urgent, forward pending, held, charged
and snapshot, plus the line address, the partition, the target MSHR of a
forward, the poison mask, a grace count and an age matrix. Data and strobes
sit in one ``fl_ram_1r1w`` of ``WBBS`` x 576 bits. The answers, the promises
and the credits are kept in ``fl_wbb_ans``, and the send picker, the RAM, the
offer register and the forwards in ``fl_wbb_send``. Lookup is a parallel
compare over live entries, answered next cycle with hit, index and full.
The index is the OR of the indices of the matching entries. This is exact
because a line has at most one live entry: a line that is dirty in the tags has
none, since every commit that sets the dirty bit beside a live entry of its line
takes or drops that entry, and a write hit beside one is refused. A line clean
in the tags can meet a live entry only after a clean pushed it. ``fl_wbb_chk``
asserts one live entry per line and ``fl_tag_chk`` the commit rule
(``a_dirty_beside_entry``, ``a_write_hit_waits``).

================  ==============================================================
Command           Effect
================  ==============================================================
PUSH_VICTIM       New full entry in the pipe's credited entry, data and poison
                  mask follow from the victim read
PUSH_PARTIAL      New partial entry in the pipe's credited entry, data held per
                  pipe until the RAM write port is free
TAKE              Entry leaves unsent, its data is forwarded to the MSHR in
                  ``msh_ans_idx``
COPY              Data forwarded to the MSHR in ``msh_ans_idx``, entry stays live
                  and is sent afterwards
DROP              Entry leaves unsent (a full-line write replaced it)
================  ==============================================================

Answers and promises
--------------------

The buffer answers each pipe in the cycle before the commit and registers the
answers, as the commit protocol describes. It answers the held stage-5 request
when ``tag_s5_hold`` is high, with the command that stands in ``tag_bcmd_*``,
and otherwise the next candidate. The registered answers and the promises are
per pipe:

====================  =====================================================================
Register              Content
====================  =====================================================================
``wbb_ans_nak``       ``NAK_NONE`` or ``NAK_LINE`` for a TAKE, COPY or DROP of the entry
                      named by the lookup (``tag_cand_bidx`` with ``tag_cand_bhit``)
``wbb_push_nak``      ``NAK_NONE``, ``NAK_POOL`` or ``NAK_PART`` for a push
``prm_ent_q``         The named entry (``prm_idx_q``) is promised to stage 5
``prm_room_q``        One unit of the write-back room of ``prm_part_q`` is promised
====================  =====================================================================

A named entry is accepted when it is live for the request's line, not in the
offer register, not forwarding, not promised to a stage 5 that keeps its
promise in the cycle, and not held. A TAKE or COPY also needs a full entry. The
next candidate's command is not known yet, so it is refused a partial or held
entry, and while ``mnt_hold`` is high every entry. A held stage 5 is answered
on its own command, so a COPY of a held entry is accepted and a DROP of a
partial entry is accepted there. A maintenance lookup of the same cycle counts
as a hold. A promise made before a hold starts is kept. This is safe because
every walk step of the maintenance operation enters the pipe after the
promised request.

A promised entry is not offered to memory, does not enter the offer register
and is not reclaimed. The promise ends when its request commits or leaves. A
commit with a TAKE, COPY or DROP uses the entry, and a commit without a buffer
command gives it back. While stage 5 holds, its promise stays. Only requests of
the entry's own line, which share one tag pipe, can want the entry, and a
request with a TAKE, COPY or DROP needs no credit or room, so such a promise is
never held against the other pipe.

Write-back room is promised to a candidate with ``tag_cand_push`` that is not a
maintenance request, and to a held stage 5 with a charged push, for one cycle.
The answer is ``NAK_PART`` when ``qos_wb_room`` of the partition is zero and
``NAK_POOL`` when the room does not cover the units taken outside ``fl_qos``,
which are the charged pushes of the cycle before (``wbb_wb_inc``), the room
promises charged in this cycle, and the promise given to the other pipe in the
same cycle. A held stage 5 gives its room promise back in every cycle and is
answered again. A maintenance push is charged to no partition and is never
refused on room. A room promise counts against the room until its push reaches
``fl_qos``, and a promise that ends without a charged push gives the unit back
and raises ``wbb_free_evt``, unless the same held stage 5 takes the unit again
in that cycle. ``fl_wbb_chk`` asserts that the units taken never exceed the
reported room when a unit is promised (``a_room_kept``).

The pipes are judged in the order of Answers and promises: a held stage 5
first, and between two held requests or two candidates the senior pipe. The
second pipe is answered after the first pipe's promise, so the two pipes are
never promised the same entry or the same unit of room. ``fl_wbb_chk`` asserts
that a senior charged push never holds a second cycle on ``NAK_POOL`` while the
junior pipe holds a room promise of the same partition (``a_senior_room``).

Credits
-------

Each pipe holds one credited entry (``wbb_credit_valid``, ``wbb_credit_idx``),
which is free and not live and serves no other purpose. A push uses it, and
``fl_dat`` writes the victim data to it. Credits are granted from the flops of
the cycle, pipe 0 the lowest free entry and pipe 1 the highest, in the cycle in
which a pipe holds none or spends its credit, so the next credit is seen one
cycle after the spend. A single free entry wanted by both pipes goes to the
senior pipe. A pipe whose partial-push hold register will be busy in the next
cycle is given no credit, so that every credit can take either kind of push.

When no entry is free and one pipe's stage 5 holds a push without a credit, the
other pipe's credit passes to it in the next cycle if that pipe fires no push
and one of these holds:

* The other pipe is senior and holds no push. Otherwise the last free entry
  could stay with an idle senior pipe until some other entry leaves the buffer.
* The other pipe is junior and holds a ``NAK_POOL`` answer of ``fl_msh``
  (``msh_ans_nak``) or a push answer ``NAK_POOL``, so it cannot commit in the
  cycle. An idle pipe holds ``NAK_POOL`` from ``fl_msh``.

A junior that could commit keeps its credit. ``fl_wbb_chk`` asserts that the
senior stage 5 gets the junior's credit in these conditions
(``a_senior_credit``).

Urgency and holds
-----------------

An entry becomes urgent when a lookup hits it while it is partial or staged
for memory, when a maintenance request finds or pushes it, when a stage-5 push
of its partition holds a ``NAK_PART`` answer, when a TAKE or DROP is answered
under ``mnt_hold`` for it, and while ``mnt_drain`` is high. A full, unstaged
entry found by any other lookup starts a grace count and turns urgent seven
cycles later, which leaves the request that found it time to take, copy or drop
it. A request refused because of the entry then waits only for its send.

An entry pushed or found by maintenance is held until it is sent, and every
entry is held while ``mnt_hold`` is high. A held entry refuses TAKE and DROP, so
no miss can take a line over while a clean runs. A maintenance push needs no
write-back room, raises no ``wbb_wb_inc``, and its B raises no
``mem_wb_done``. ``mnt_snap`` flags every live entry, ``wbb_snap_busy`` is high
while a flagged entry is live, and the flag goes to ``fl_mem`` with the write
(``wbb_mwr_snap``).

Sending
-------

The send picker takes, among live entries with data present, not forwarding,
not in the offer register and not promised, the oldest urgent entry, or else
the oldest entry. Forwards have the RAM read port first. The picked row is read
in every cycle in which the port is free, one cycle ahead of the offer. In the
next cycle the row moves from the RAM output into the offer register, together
with the entry's address, partition, charge and snapshot flags, when the
offer register is empty or is taken in that cycle. A row that cannot move is
dropped and the entry is picked again, so a write can be offered in every cycle
without a second row register. The picker leaves out the entry being read only
when that row moves on. A promise made for the entry in the cycle of the move
keeps the offer register empty, and the row is read again later.

The offer holds until ``fl_mem`` takes it, and every ``wbb_mwr_*`` output
leaves a flop. A write reaches the offer register two cycles after its entry
becomes sendable. A slot is reclaimed once it is not live, its data has arrived
and any forward has been made. A poisoned entry is reported on ``wbb_perr`` when
it is sent. ``wbb_mwr_urgent`` is registered and shows whether the offered entry
or any sendable entry was urgent in the cycle before.

Counts and events
-----------------

``wbb_wb_inc`` (charged pushes) and ``wbb_wb_dec`` (committed TAKE and DROP)
keep the partition's write-back count in ``fl_qos``, which also counts down at
each ``mem_wb_done``. Both are registered, and a released promise raises
neither. A TAKE or DROP returns its room one cycle later than the count would.

``wbb_count`` is the number of occupied entries, registered from the next
occupancy. Credited entries are free and are not counted. ``wbb_free_evt``
leaves a flop and is high in the cycle after any of these events:

* ``fl_mem`` takes the offered write (``wbb_mwr_valid`` and ``mem_mwr_ready``).
* A TAKE or DROP fires.
* A room promise ends without a charged push (its stage 5 leaves, or commits
  without a push).

A named-entry promise that ends without its command raises no event, because
the entry stays live and is still sent.


Memory port
===========

``fl_mem`` issues one line per transaction. ARID is the MSHR index and AWID the
write-tracker index. AR, AW and W each have one output register, and AW and W
are handshaken independently.

Writes from the buffer enter a two-entry intake. ``mem_mwr_ready`` is a flop,
set when the intake will hold at most one entry after the cycle's take and send,
the tracker has room for every write that the intake will hold, neither AW nor W
is stalled by memory, and the send policy below allowed a write in that cycle.
A write that memory cannot take soon therefore stays in the buffer, where a
miss can still take it over, as it could before the intake. The policy is thus
judged one cycle ahead of the take, and a write that it holds back stays live in
the buffer, where lookups still find it and can make it urgent. A write in the
intake is sent as soon as the tracker and the AW and W registers allow, without
waiting for reads. It reaches AW and W one cycle later than a write taken
straight into those registers would, so the B and ``mem_wb_done`` come one
cycle later too. The write rate stays one per cycle.

The write tracker has ``MWRS`` flop entries with the line address, partition,
charged flag and snapshot flag of every write between its send and its
B. A read whose line matches a tracker or intake entry is not sent (see below).
The intake head is not sent while
its line matches a tracker entry, so writes of one line reach memory in buffer
order. A write is also held while the tracker is full. Every B frees its entry, pulses
``mem_wb_done`` with the partition when the write was charged and, for SLVERR
or DECERR, reports ``ERR_MEM_WRITE`` with the line address. ``mnt_snap`` flags
every write in the intake or the tracker in that cycle, including one taken in
it, and ``mem_snap_busy`` stays high while a flagged write waits for its B.
``m_bready`` is always high. Read data passes a two-entry response buffer to
``fl_msh``.

A write is taken from the buffer when, in the cycle before, one of these held:

* the offered entry, or any sendable entry, is urgent,
* ``mnt_drain`` is high,
* the buffer and the intake together hold at least DRAIN.HIGH entries, or the
  drain state is on (it turns on at DRAIN.HIGH and off at DRAIN.LOW or fewer).
  Both fields are used as written, zero included,
* no read is waiting. A read held by a tracker or intake match does not count
  as waiting.

Reads from the MSHR picker enter a receive buffer of two entries
(``u_rd_buf``), and ``mem_mrd_ready`` is high while it has room, so it comes
from flops. An empty buffer passes its read straight on, so an idle port loads
AR in the cycle of the offer. The head is sent when AR is free and no write of
its line is in the intake or the tracker. A head whose line has such a write
moves to one of two held slots (``held_valid_q``) and waits there for the
write's B, while the reads behind it go on. A read held for the B of a write,
about 100 cycles, therefore holds no unrelated read. The head stays in the
buffer only while both held slots are in use. A held read is compared with the
intake and the tracker in every cycle. A write of its line cannot arrive after
it, because a line with an MSHR is neither dirty in the tags nor live in the
write-back buffer, so no read or write passes a write of its line.

AR takes, in this order, a held demand read whose line is free, the head if it
is a demand read, a held prefetch read, then the head. The held slots go first
within their kind because their reads are older. The MSHR picker offers demand
reads first, so a demand read can wait behind at most the two reads that the
buffer took while AR was stalled.


Partition controls
==================

``fl_qos`` turns the partition registers into the controls that the pipes and
owners read. Every control and room is a register. The rooms are loaded from the
counts' next values, so an event moves them in the next cycle, as the count
does. A register write reaches them one cycle after the register copy in
``fl_csr``, that is in the second cycle after the write's transfer, and commits
from then on use the new values. The stage-5 stale check of the way mask,
retention quota and NEAR bit covers the cycles in between. Way masks, retention quota and mode (3 read as 2) and the NEAR bit
go to the tag pipes. The rooms go to ``fl_msh`` and ``fl_wbb`` per partition:

===================  ========  =============================
Room                 Width     Value
===================  ========  =============================
``qos_mshr_room``    ROOM_W    ``min(limit - count, 7)``
``qos_pf_room``      ROOM_W    ``min(tokens, 7)``
``qos_wb_room``      2         ``min(limit - count, 2)``
===================  ========  =============================

ROOM_W is 3 in every build. An MSHR room must cover two allocation events that
the count has not seen, two promises that fire and the two answers of a cycle,
so one partition can allocate on both pipes in every cycle. A room below 0 reads
as 0. The MSHR count rises with
``msh_alloc_evt`` (demand and prefetch) and falls with ``msh_rel_evt``, against
MSHR_MAX (0 as 1, above MSHRS as MSHRS). The write-back count rises with
``wbb_wb_inc`` and falls with ``wbb_wb_dec`` and ``mem_wb_done``, against
WB_MAX (0 as 1). Occupancy rises at an allocation by the partition and falls
when a line it owns is evicted or invalidated. The events of one cycle are
netted first, and the count is then held between 0 and 2 x SETS x WAYS - 1,
so a count raised by refilled lost ways saturates instead of wrapping.

A token window is a position counter from 0 to P - 1 (P = 0 gives one cycle).
The token count is reloaded with N in the last cycle of a window and falls by
one per prefetch allocation. A changed PF_TOKENS value is seen in the cycle
after the write and restarts the window with the new N, and ``qos_pf_room`` and
``qos_pf_token`` show the restarted count one cycle later, and a write of the same
value restarts nothing. ``qos_pf_token`` (tokens left) gates the streams of
``fl_pfe``.

The adoption LFSRs are 16-bit Fibonacci LFSRs with taps 16, 14, 13 and 11,
reset to 0xACE1 and 0x1D2B and stepped by ``tag_lfsr_step`` of their pipe. A
write to LFSR_SEED loads them with the load strobe of ``fl_csr``, so the new
state is in place from the second cycle after the write's transfer, like the
other controls. A commit in the cycle of the load strobe was tested
against the old state, so its step belongs before the load. That step reaches
``fl_qos`` in the first cycle of the new state and is dropped there, and the
registered load strobe (``qos_lfsr_loaded``) keeps stage 5 from applying it as
well. A read set up in the cycle between returns the seeds from
``fl_csr``'s own copy while the load strobe is high, so every read after the
write sees the new state. A zero seed loads 1. MAINT_STATUS.WB_ERR is masked
in that cycle after a MAINT_CMD write like DONE, because ``fl_mnt`` clears its
flag only at the end of it.


Throttle
========

``fl_thr`` keeps five saturating 16-bit interval counters per partition
(replacements, hits, touched, issued, used), fed by ``tag_ev_*`` of both pipes.
An interval closes in the cycle in which the replacement count, that cycle's
events included, reaches ``max(INTERVAL, 64 * PARTS)``. The counts are latched
as a pending close and the counters restart at 0.

One divider per slice takes the pending close of the lowest partition and
needs 20 cycles: a load, which saturates a zero touched count or a quotient of
256 or more, 16 restoring steps of ``hits * 256 / touched``, then average,
scale by 100 (shifts by 6, 5 and 2) and decide. The two percentage products
are formed bit-serially in the first seven steps. The decide cycle writes
level, ``prev`` and ``max``, and ``thr_mon_*`` reports it one cycle later. A
change of PF.POLICY or PF.LEVEL restarts the partition: the level is loaded
from PF.LEVEL (above 5 as 5), ``prev``, ``max`` and the counters are cleared,
and a pending or running computation for it is discarded.


Prefetcher
==========

``fl_pfe`` registers each pipe's trigger with its page, line, partition and
target, ``min(line + depth, 63)`` at the partition's level. The stream table
has ``STREAMS`` flop entries of page, next line, target, partition and a
recency rank. Pipe 0's trigger is applied first and pipe 1's on the updated
table. A matching stream raises its next line to at least ``line + 1`` and
takes the new target and partition. Otherwise the lowest free entry, or else
the least recent one, is allocated.

A stream is ready while its next line is at or below its target and its
partition has a token. Ready streams are granted round-robin, one line per
cycle, while ``msh_free_cnt`` is above ``MSHR_RSV`` and the probe queue has
room. A line already queued is dropped, unless its entry is idle (see below).
The queue has 16 entries (4 in the formal build), sent in arrival order through
one probe register toward the pipe of the set, and an entry is freed by
``tag_prb_done`` for its address. A line
in the range of a running maintenance operation is dropped at the queue head or
withdrawn from the probe register. Each queue entry has a dead bit, set at
insertion or while the range is active for a line in the range, and a dead
entry is dropped at the head or at the hold pick, also after DONE. Streams whose
page overlaps the range of a starting operation are killed from the table of
the start cycle, and a trigger in the start cycle or the two after it whose page
overlaps the range leaves its entry invalid (the trigger's write wins over the
kill bit).

A probe may have entered the pipe before the range became active. Stage 5
therefore drops any probe whose line lies in the running range, from a
flag (``tag_rng_s5``) that compares the line with the range of the previous
cycle. The stage-4, parked and stage-5 addresses are compared apart into
flops, and the registered load of stage 5 selects among the results, so the
late hold of stage 5 never sits in front of the comparators. The probe leaves
through the drop path and is never sent back. With the start in the third cycle after the accepted
MAINT_CMD write, every probe that commits four or more cycles after the write
is dropped.

A probe is loaded only while its partition holds a token and the free MSHRs
exceed ``MSHR_RSV`` plus the probes already in flight. A probe that the commit
still refuses for want of a token, also one without a candidate way, or of an
MSHR above the reservation comes back with ``tag_prb_retry``. Its queue entry is
held and is sent again, ahead of new lines, once the partition has a token. A
head whose partition has no token is held in the same way, so it lets the lines
behind it go. A probe over the partition's MSHR_MAX that has its token is
dropped, as the specification requires. ``qos_pf_token`` does not see the token
promise of a probe held in stage 5, so a line sent back on ``NAK_TOKEN`` may be
sent again several times until that promise commits or ends. The commit
monitor records a sent-back probe as REFUSE.

``fl_pfe`` keeps a free-running 16-bit span counter and per partition a
token-seen bit and a dry bit. The dry bit is written at the end of a span in
which the partition showed no token, is used from the next cycle and is cleared
by any token, so only N = 0 makes a partition dry. Every held entry of a
partition whose dry bit is set and which shows no token is freed in one cycle
without a probe.

A partition with a small N takes more lines from its streams than its tokens
allow, because the token count falls only at the commit. Those lines leave about
N per window, so over a few windows they would fill the queue and stall the
streams of every other partition. An entry is therefore idle while it is waiting
or held, its partition shows no token and its partition's dry bit is clear. Idle
entries give way in two ways.

* Share drop. The lowest held idle entry is freed without a probe in a cycle in
  which a stream is ready, ``msh_free_cnt`` is above ``MSHR_RSV``, the queue has
  no room (counting the candidate register), the send order is empty and no
  held entry has a token. The entry of the candidate's line is not taken. A
  dead entry is taken like any other, because the hold pick that would drop it
  waits for a token. A ready stream's partition has a token, so the dropped
  line is always of another partition. A stream that is bound by the MSHRs
  keeps lines in the send order and causes no drop.
* Takeover. A candidate whose line is in an idle entry that is neither dead nor
  in the running range is not dropped as a duplicate. It takes the entry over
  with its own partition, and a held entry becomes waiting and is pushed to
  the send order. Without this the line would be lost to both partitions if
  the share drop took the entry next.
* Claim. A candidate dropped as the duplicate of an entry of another
  partition that it does not take over sets its partition's bit in the
  entry's claim mask (``pq_claim_q``, ``PARTS`` bits per entry). A held entry
  whose partition shows no token passes to a claimer that shows one
  (``pq_shift``), and so does a held entry of a dry partition, which is then
  left out of the dry drop. A probe done without ``tag_prb_retry`` and without
  ``tag_prb_alloc`` passes to a claimer and is held (``pq_keep``), whatever
  the reason the pipe dropped it. The claimer is the first after the entry's
  partition in number order, among those with a token if any has one, and its
  bit is cleared. A takeover of the entry in the same cycle wins and clears the
  mask, and an allocation clears it. A passing entry is left out of the share
  drop in that cycle.

A pause therefore loses no line while no stream of another partition with a
token is ready. An entry leaves the queue by one of the following paths, and
their conditions on state and token make them exclusive in any one cycle. The
pfe checker compares ``pq_count_q`` with the entries in every cycle.

================  ============================  ====================================
Path              Entry                         Condition
================  ============================  ====================================
Head drop         Waiting, at the head          Dead or in the running range
Withdraw          Sent, in the probe register   Not taken and in the running range
Hold pick drop    Held, lowest with a token     Dead or in the running range
Probe done        Sent                          ``tag_prb_done`` for its address
                                                without ``tag_prb_retry``, and
                                                with ``tag_prb_alloc`` or no
                                                claim
Dry drop          Held                          Dry bit set, no token and no
                                                claim
Share drop        Held, lowest idle             Those of the share drop above
================  ============================  ====================================

The tag pipe keeps the partition controls that its stage-4 decision used: the
way mask, RETAIN.QUOTA and PF.NEAR. A demand miss (ALLOC, FULLWRITE or
NOALLOC) whose partition has changed any of them before it commits is refused
and retried at once, and a probe is sent back. Every commit four or more
cycles after such a write therefore uses the new values, even when stage 5 has
waited for an owner. Stage 5 reads RETAIN.MODE and the LFSR itself.


Maintenance unit
================

``fl_mnt`` pulses ``mnt_init_start`` in the second cycle after reset and raises
``mnt_ready`` when both pipes report ``tag_init_done``. A range operation uses
the address request types, set/way, partition and whole-cache operations the
way types, and release ``MOP_RELEASE_WAY``, with ``mnt_req_part_only`` for the
partition scope. A range is walked line by line to its last line, clipped at
the top of the address space, and a page of another slice is skipped in one
cycle. Partition and whole-cache operations walk every set of way 0, then of
way 1, and so on.

The start cycle registers the first line, the span (SIZE - 1 with its six
offset bits dropped) and the first line's bits above the span's width plus
one. Every command then spends at least one cycle in the initialization phase,
where the last line is the sum of the first line and the span, so that no
carry chain runs from the registers into the walk. Only the low 26 bits are
added in that cycle, and their carry picks the upper bits or the registered
increment of them, because a carry chain over all 42 bits of a line address
does not fit the cycle in the timing of the whole slice. The walk starts in the
second cycle after ``csr_mnt_start``, which is the third after the accepted
MAINT_CMD write, and ``mnt_rng_active`` rises with it (asserted by
``a_rng_start``).

One issue register sends one request per cycle into the pipe of its set, a
retry first (the pipes alternate). A due scrub step and the next walk step take
turns when both can issue. ``mnt_walk_turn_q`` is set by an issued scrub step
and cleared by an issued walk step (reset 0, retries leave it alone), and the
walk step goes while it is set, so a scrub step due in every cycle cannot
starve a walk. A pipe may have four requests issued and not finally answered, and at
most 15 walk steps may be unfinished.

When the walk has ended and every walk step has been finally answered,
``mnt_snap`` pulses in the next cycle and ``mnt_drain`` rises. The operation is
done when neither ``wbb_snap_busy`` nor ``mem_snap_busy`` is high, never in the
snapshot cycle itself, because the flags are set at its end. DONE thus waits
for the write-backs made by the walk and those buffered or outstanding when it
ended, and not for later traffic. MAINT_STATUS.WB_ERR is set by any
``ERR_MEM_WRITE`` while an operation runs.

``mnt_hold`` is high from the start to DONE of a clean or clean-invalidate by
set/way, partition or whole cache, because these find buffered lines by no
lookup. ``mnt_rng_active`` shows a non-empty range to ``fl_pfe`` and the tag
pipes until the second cycle after every slice is done, not only this slice,
so that no slice prefetches into the range before MAINT_STATUS.DONE reads 1.
It is a register, and it takes ``top_maint_done`` (itself a register of
``fl_apb``) one cycle late. A read returns the value of its setup cycle, so the
range still ends in the cycle after the access in which DONE first reads 1.
``mnt_busy``, ``mnt_done``, ``mnt_drain`` and ``mnt_hold`` are registers loaded
from the next phase. Busy and done have a second pair of registers that drive
``fl_csr`` alone (``mnt_csr_busy``, ``mnt_csr_done``), with the same values in
every cycle, so that neither long wire carries the load of the other. The busy
and done registers hold the complement, because the flops of the library have
an inverted output only, so each output leaves its flop with no gate behind
it.
The scrub timer makes a ``MOP_SCRUB_SET`` step due every SCRUB[23:0] cycles,
for the next set in order.


Registers and APB
=================

``fl_apb`` sends writes to the global and partition windows to every slice, and
a slice window to its slice. A read of the global or partition window returns
slice 0's value, except STATUS.INIT_DONE and MAINT_STATUS.DONE (AND over the
slices), MAINT_STATUS.WB_ERR (OR) and INT_STATUS (OR, MAINT_DONE as the AND). A
refused MAINT_CMD write is answered PSLVERR and carries
``FL_MAINT_CMD_REFUSED_BIT`` so that no slice starts. ``fl_apb`` also registers
the AND of the slices' done flags and returns it to every slice as
``top_maint_done``.

``fl_csr`` registers its read mux in every cycle, without reset, and returns
the register in the access cycle. The address is stable from the APB setup
cycle, so a read returns the value selected in its setup cycle, and PREADY
stays high with no wait state. A read with side effects (PQ_POP) acts in the
access cycle, and pops only when the setup cycle saw an entry, so a report that
arrives in the setup cycle of a read of an empty queue waits for the next pop.
``fl_csr`` starts ``fl_mnt`` one cycle after an accepted MAINT_CMD write. In
that cycle the start flag already clears MAINT_STATUS.DONE and sets
SLICE_STATUS.MAINT_BUSY in the read mux, so a read whose setup cycle follows the
write at once reads the operation as running. ``csr_part_ways`` and
``csr_part_pf_tokens`` come from copies of their registers that the read mux does
not load. The error log, the error counts and
the poisoned-address queue are in ``fl_csr_err``, and the per-partition
statistics in ``fl_csr_stat``. The error log takes up to six records per cycle
(both tag pipes, ``fl_dat``, fill errors, memory write errors, poisoned
write-backs). ERR_COUNT adds the CE and UE counts of each record. When VALID is
clear the record with the highest code is captured, and OVERFLOW is set by
another record in the capture cycle or any record while VALID is set.


RAMs
====

Every array goes through ``fl_ram_1rw`` or ``fl_ram_1r1w``, which give read
data one cycle after the read enable. The behavioural model returns unknown
data for a write cycle (one-port) or a same-row read and write (two-port).
With ``FL_SYNTH_MACROS`` defined, an array over 4,096 bits is tiled from
macros, ``fakeram7_64x256``, ``fakeram7_128x64`` or ``fakeram7_256x256`` for
one port and ``fakeregfile_32x46``, ``fakeregfile_64x64`` or
``fakeregfile_128x64`` for two ports, the smallest depth that holds the array
first. Smaller arrays stay in flops.

Per slice, each entry gives count x depth x width, then the macros per slice
under synthesis:

==============================  ===========================  ===========================  ===================
Array                           Large                        Small                        Formal
==============================  ===========================  ===========================  ===================
Tag banks, 1RW                  4 x 512 x 736, 24 256x256    4 x 256 x 360, 8 256x256     4 x 2 x 38, flops
Replacement state, 1R1W         2 x 1024 x 65, 32 128x64     2 x 512 x 33, 8 128x64       2 x 2 x 9, flops
Data banks, 1RW                 4 x 8192 x 576, 384 256x256  4 x 2048 x 576, 96 256x256   4 x 2 x 576, flops
Reorder data, 1R1W              128 x 512, 8 128x64          128 x 512, 8 128x64          4 x 512, flops
Reorder address, 1R1W           128 x 47, 1 128x64           128 x 45, 1 128x64           4 x 12, flops
Write-data buffer, 1R1W         2 x 32 x 576, 26 32x46       2 x 32 x 576, 26 32x46       2 x 4 x 576, flops
MSHR merge buffer, 1R1W         96 x 576, 9 128x64           24 x 576, 13 32x46           4 x 576, flops
MSHR target lists, 1R1W         2 x 96 x 64, 2 128x64        2 x 24 x 64, flops           2 x 4 x 16, flops
Write-back buffer, 1R1W         16 x 576, 13 32x46           16 x 576, 13 32x46           2 x 576, flops
==============================  ===========================  ===========================  ===================

The write-data buffer has one copy per pipe. Tag rows are
``WAYS * (TENT_W + TCHK_W)`` bits (46 bits per way in the large build, 45 in
the small, 19 in the formal). The formal tag bank has one row and
is padded to two. A data bank row of 576 bits fills three 256-bit columns, so a
quarter of the data macros' width is unused.

Several tables stay in flops by design because they are compared in parallel:
the MSHR addresses and flags, the write-back buffer entries, the write tracker,
the reorder-buffer entry state and the prefetch stream table.

``fl_ram_1r1w`` takes a write mask when its ``MASK_W`` parameter is set. The
mask then rides above the row in ``wdata``, one enable bit per group of
``WIDTH / MASK_W`` bits, and reaches the macros' bit mask (``wmask_in``). Only
the MSHR target lists use it. They have one array per pipe because each pipe
can commit a target in the same cycle. In the large build the two macros hold
at most 6,144 live bits in 12,288. In the small build the two arrays stay in
flops, 3,072 bits against 1,536 for a single list.


Reset and initialization
========================

``rst_n`` clears every control flop of every unit asynchronously through the
synchronizer in ``fl_top``. Data-path registers (payload fields, RAM contents)
are not reset and are never used before they are written.

After reset ``fl_mnt`` starts tag initialization. Each pipe then writes one
replacement-state row per cycle (every way at RRPV 3 with both bits clear and
correct parity). In the same cycle it writes an all-zero tag row, which is a
valid code word, to tag bank ``i[0]`` at row ``i/2``, where ``i`` is the
replacement-state row. Both pipes finish after ``SETS/2`` cycles (1024,
512 and 2 in the large, small and formal builds) and raise ``tag_init_done``.
The tag pipe grants nothing before that. ``fl_axs`` keeps AWREADY, WREADY and
ARREADY low until ``mnt_ready`` has been high for a cycle. The three readies
follow a flop of ``mnt_ready`` alone, which is correct because ``mnt_ready``
falls only in reset. Data rows are never
initialized. Their first read happens only after a fill or full write of the
row, because the data scrub is off after reset and reads only valid ways.


Errors
======

============================  ===========================  ========================================
Error                         Detected in                  Action
============================  ===========================  ========================================
Tag correctable               ``fl_tag`` stage 3           Corrected for the decision, row
                                                           rewritten at a commit that is not
                                                           refused. ``ERR_TAG_CE``.
Tag uncorrectable             ``fl_tag`` stage 3           Way lost. A demand miss in the set is
                                                           answered SLVERR (ERROR) and a read so
                                                           answered still triggers ``fl_pfe``. A
                                                           probe is dropped, or sent back on
                                                           ``NAK_TOKEN``. The way stays lost
                                                           through rewrites. ``ERR_TAG_UE``.
Replacement-state parity      ``fl_tag`` stage 3           Row reset to RRPV 3, bits clear, written
                                                           at the commit. ``ERR_RSTATE``.
Data correctable              ``fl_dat_bank``              Corrected data used, row queued for a
                                                           read-correct-write. ``ERR_DATA_CE``.
Data uncorrectable            ``fl_dat_bank``              SLVERR on a read hit. The word keeps or
                                                           gets the poison pattern whenever its row
                                                           is rewritten. ``ERR_DATA_UE``.
Poisoned victim               ``fl_dat_bank``, ``fl_wbb``  Entry carries the poison mask and is
                                                           written back as read. The victim read
                                                           logs nothing, ``wbb_perr`` reports
                                                           ``ERR_POISON_WB`` at the send. A forward
                                                           fills the MSHR with its poison.
Fill SLVERR or DECERR         ``fl_msh``                   Targets fail with the response, no bank
                                                           write, fill-side update invalidates the
                                                           way if its tag still matches.
                                                           ``ERR_FILL``.
Memory write error            ``fl_mem``                   ``ERR_MEM_WRITE`` with the line address.
                                                           Not retried.
Misrouted, unsupported burst  ``fl_axs``                   DECERR or SLVERR for the whole burst.
                                                           ``axs_misroute_evt``.
============================  ===========================  ========================================

Each tag pipe reports at most one record per commit, with the highest code
present (replacement-state parity, then tag UE, then tag CE) and the set and
way. The record also carries ``tag_err_ce_cnt`` and ``tag_err_ue_cnt``: every
way with a correctable error and the parity error count as CE, every way with
an uncorrectable error as UE. ``fl_dat`` holds one pending record per bank and
takes them round-robin. A bank that reports again while its record is pending
adds to that record's CE and UE counts (``dat_err_ce_cnt``, ``dat_err_ue_cnt``)
and keeps the first record's code and place. Data records carry the line
address and the way, the scrub's included.

Both scrubs run as ``MOP_SCRUB_SET`` steps through the tag pipe, paced by the
SCRUB interval of ``fl_mnt`` (see Maintenance requests and Maintenance unit).


Budgets
=======

Read hit latency
----------------

Counted through the RTL for a read hit with an idle R channel, a free reorder
entry, no refused read waiting, no stall and an open bank:

=====  ==============  ========================================================
Cycle  Unit            Event
=====  ==============  ========================================================
0      ``fl_axs``      AR handshake, burst written into a split slot
1      ``fl_axs``      Line request taken into the offer register, reorder
                       entry taken
2      ``fl_tag``      Offer passes the empty receive buffer, stage 1 grant
3      ``fl_tag``      Stage 2, tag bank and replacement-state reads
4      ``fl_tag``      Stage 3, SECDED and compare
5      ``fl_tag``      Stage 4, bank read sent on a slot credit, passes the
                       empty bank queue, array accessed
6      ``fl_tag``      Stage 5, commit
6      ``fl_dat``      Array output registered
7      ``fl_axs``      Commit answer arrives, entry marked answered
7      ``fl_dat``      Check and correct, loaded into the return register
8      ``fl_axs``      Return passes the empty receive buffer and bypasses
                       into the R register
9      ``fl_axs``      RVALID with the first beat
=====  ==============  ========================================================

The first R beat leaves 9 cycles after the AR handshake, within the limit of
10. The commit answer arrives one cycle before the data, so the wait for it
costs nothing unless stage 5 waits, in which case the line waits in the
reorder-buffer RAM. When R is busy the line goes through that RAM, which adds
one cycle after the R grant.

Tag pipe passes
---------------

A slice commits at most two requests per cycle. A read hit takes one pass. A
write hit on a clean line, a miss and an allocating probe take one pass and one
tag-bank write. A prefetched line used by demand takes two passes, and a
refusal costs one more pass. The tag write buffer takes a stage-2 slot only in
a bubble cycle, and only from requests of its own tag bank. Read hits are limited to one line request per cycle per slice
by the read splitter and the R channel.

Data bank operations
--------------------

The four banks perform up to four operations per cycle, at the costs of the
operation table in Data banks. A partial write hit holds its bank for four
cycles, three more than a read hit.

MSHR occupancy
--------------

Counted for a demand miss with one target, an accepted AR, an idle answer
engine and a ready bank, with ``L`` the cycles from the AR handshake to the R
handshake:

==========  ===========================================================
Cycle       Event
==========  ===========================================================
c           Commit, MSHR allocated
c+2         Read offered to ``fl_mem``
c+3         AR handshake
c+3+L       R handshake into the response buffer
c+4+L       Taken into the merge queue
c+6+L       Fill merged and written to the merge buffer
c+7+L       Answer engine starts
c+8+L       Line answered, bank write accepted, MSHR freed. The owner's
            answer to a waiting stage 5 counts the freed entry and is
            registered with its promise
c+9+L       The waiting stage 5 commits on that answer and allocates the
            entry, free count updated, release event to the pipes and
            ``fl_qos``
c+10+L      A waiting stage 5 whose partition had no room allocates
==========  ===========================================================

An MSHR is thus held ``L + 9`` cycles from commit to reuse, one cycle more than
the planned eight. The answer registered a cycle ahead costs no cycle here,
because it counts the entry freed in its own cycle. With ``L = 100`` the 96
MSHRs of the large build sustain 96 / 109 = 0.88 lines per cycle. When the
partition holds its whole MSHR_MAX, as a single stream at the reset value does
once the pool is full, the answer in ``c+8+L`` is ``NAK_POOL``, because the
partition room of ``fl_qos`` shows the release only later, and the waiting miss
allocates in ``c+10+L``, so the figure is 96 / 110 = 0.87. Each extra target
adds one cycle. The reorder buffer holds 128 line requests.


Timing at unit boundaries
=========================

Every signal from one unit of the slice to another leaves a flop, with at most
a gate or two behind it. Each unit can then be synthesized and laid out alone
against port budgets that add up to the period of 2,222 ps (450 MHz at the
slow corner). The slice ports toward ``fl_top`` (``top_*``, ``csr_reg_*``,
``csr_irq_*``, ``mnt_busy`` and ``mnt_done``) follow the same rule, with
``fl_top`` as the unit on the far side. Such a port lies on the wire between a
unit and ``fl_top``, so the slice takes half of the wire allowance on each side
of its edge: a registered output of the slice is valid at 400 ps, and an input
arrives 150 ps before it reaches the unit. The ports of ``fl_top`` itself are
the chip's: the AXI slave (``s_*``), the AXI master (``m_*``), APB and the
interrupts.

A budget counts from the clock edge at the unit's own registers. The units sit
on one balanced clock tree, so both ends of a crossing see the same edge. The
skew between the trees of two units is taken from the wire allowance, which
gives it no figure of its own.

============================  ==========  ==================================================
Budget                        Value (ps)  Reason
============================  ==========  ==================================================
Registered output valid       250         A flop, its polarity inverter and the output
                                          buffer take about 200 ps at the slow corner, which
                                          leaves one or two gates
Wire between units            300
Input arrival                 550         The receiver keeps 1,672 ps
Ports of ``fl_top``, and      667         The interconnect, the memory network and the APB
``s_*`` and ``m_*`` of the                bridge register each channel at their own edge
slice and its units
Input hold, output hold       50, -50     Clock-to-output at the fast corner with a short
                                          wire; hold of the capturing flop plus skew
============================  ==========  ==================================================

Every ready between units is registered. The receiver keeps a two-entry
buffer (``fl_rx_buf``) whose ready comes from its count and which passes an
offer straight through when it is empty, or the sender keeps credits that cover
the loop (the data-bank slots and the write-back credit of the tag pipe). The
owners of stage 5 answer a cycle ahead from their flops. An output that follows
an input in the same cycle is allowed only where a pair below gives it a split
of its own. The sender's output is valid at V, the receiver's input arrives at
A, at least 300 ps later, and the receiver keeps 2,222 - A. The pairs are kept
in ``syn/fl.sdc``.

==================================================  ====  ====  ==============================================
Pair (sender to receiver)                           V     A     Reason
==================================================  ====  ====  ==============================================
``tag_s5_commit``, ``tag_s5_leave``,                1000  1300  Stage-5 status, decided from the owners'
``tag_s5_hold``, ``fl_tag`` to ``fl_msh`` and                   registered answers in the cycle (Stage-5
``fl_wbb``                                                      decision). The owners pick among their
                                                                prepared answers with it.
``tag_mcmd_fire``, ``fl_tag`` to ``fl_msh``         1000  1300  Fires of the commit, from the same decision
``tag_bcmd_fire``, ``fl_tag`` to ``fl_wbb``
``tag_dop_fire``, ``fl_tag`` to ``fl_dat``
``top_reg_*``, ``fl_top`` to ``fl_csr``             767   1067  APB access decoded from the APB inputs in the
                                                                cycle, with zero wait states
==================================================  ====  ====  ==============================================

The answers themselves (``msh_ans_nak``, ``wbb_ans_nak``, ``wbb_push_nak``,
``wbb_credit_valid``) leave flops and take the plain budget. The decision in
``fl_tag`` is a few gates deep, and the stage-5 register enables inside
``fl_tag`` come from the same decision.

The register read data (``csr_reg_rdata``, ``csr_reg_err``) has no pair, so it
must leave flops in ``fl_csr``. The decode and read multiplexer start from
``top_reg_addr`` at 1,067 ps, so they end at the flops of the setup cycle, and
the access cycle only carries those flops to ``prdata``.

``fl_dat_bank`` and ``fl_axs_rob`` are laid out in place of their units. They
take their unit's pairs on ports of the same name, and times of their own on
the ports that pass logic of their unit. In ``fl_dat`` the head of the fill
buffer reaches a bank through the bank decode, and the results pass the bank
multiplexer and the queue bypass into the return and victim registers. The
times of ``fl_axs_rob`` lie between the arrival and required times at its pins
in ``fl_axs`` synthesized with the block kept apart:

==========================================================  =========  =====
Port                                                        Direction  Time
==========================================================  =========  =====
``fl_dat_bank``: ``fill_ready``                             output     1350
``fl_dat_bank``: ``fill_valid``, ``fill_row``,              input      650
``fill_data``, ``fill_poison``, ``fill_arrive``,
``drd_arrive``
``fl_dat_bank``: ``fill_arrive_row``, ``drd_row``           input      600
``fl_dat_bank``: ``turn``                                   input      550
``fl_dat_bank``: ``peer_drd_want``, ``ret_room``            input      700
``fl_dat_bank``: ``ret_*``, ``vic_*``                       output     1700
``fl_axs_rob``: ``rob_free_valid``                          output     350
``fl_axs_rob``: ``retry_valid``                             output     400
``fl_axs_rob``: ``retry_addr``, ``retry_part``,             output     700
``retry_pipe``
``fl_axs_rob``: ``rob_quota_part``, ``rob_mshr_part``       output     1200
``fl_axs_rob``: ``rob_full_kept``                           output     1700
``fl_axs_rob``: ``rob_full_grown``                          output     1750
``fl_axs_rob``: ``quota_wait``                              input      300
``fl_axs_rob``: ``read_limit``                              input      1250
``fl_axs_rob``: ``retry_fire``, ``quota_wait_next``         input      1300
``fl_axs_rob``: ``alloc_id``                                input      1350
``fl_axs_rob``: ``alloc_fire``                              input      1400
``fl_axs_rob``: ``alloc_last``, ``alloc_part``,             input      1500
``alloc_pipe``, ``alloc_held``
``fl_axs_rob``: ``alloc_resp``                              input      1550
``fl_axs_rob``: ``alloc_addr``                              input      1600
``fl_axs_rob``: ``alloc_beats``                             input      1700
==========================================================  =========  =====

``make synth`` synthesizes every unit alone under these budgets, the slice
with its units as blocks, and the flat slice, and checks that both ends of
every net between units take their times from the same pair, or both from the
plain budget, with at least 300 ps between them. It also lists every
combinational path from an input port to an output port of each unit and of
``fl_dat_bank`` and ``fl_axs_rob``, and fails on one whose output has no pair
or block row. The run with the units as
blocks gives the slice's slack and the wires between the units, but its unit
ports carry shares that synthesis guesses from the whole slice, not these
budgets. The top is synthesized with the slices as boxes, whose pins are not
timed. A unit's layout uses the same constraints and counts its setup port
delays from the register of median clock arrival, and its hold port delays
from the earliest register for inputs and the latest for outputs. Most units
are laid out in the formal build, so the tight receiver shares are met in
layout only at that size.


Deviations from the architecture plan
=====================================

The RTL differs from the architecture plan in the points below. Items marked
*inferred* follow from reading the RTL and have not been shown by a test.

* One write-back command per commit. A miss that would TAKE a full entry (or a
  full-line write that would DROP it) and also evict a dirty victim is refused
  with ``WAKE_WBB`` until the entry leaves. The lookup starts the entry's grace
  count, so the entry turns urgent and is sent even under a constant read
  stream.
* Answers, events and monitor records appear one cycle after the commit. Free
  events leave their owners one cycle after the entry is freed.
* Stage 5 also waits for a data-bank slot and tag write buffer room. The memory
  write tracker is not a stage-5 resource. A full tracker holds the entry in
  the write-back buffer instead.
* ``NAK_POOL`` is also used for merge-queue room, for a shortage caused by the
  other pipe's promise in the same cycle and for one caused by promises still
  outstanding.
* The plan allows no same-cycle pair between units inside the slice. The
  stage-5 status and fires still follow the owners' registered answers through
  the commit decision of ``fl_tag`` in the cycle in which the owners use them,
  so they keep a pair of 1,000 and 1,300 ps (Timing at unit boundaries). The
  answers leave flops, the decision is a few gates deep, and no owner logic
  stands between an answer and the status, so the pair is short.
* The candidate flags ``tag_cand_alloc`` and ``tag_cand_push`` are taken before
  stage 4 has chosen a victim, so an owner may promise an entry or room that
  the request does not take. The promise is given back at the commit or leave.
* A way stops being busy when its bank write is accepted, before the remaining
  targets are answered.
* No poison update goes to the tag pipe. Poison lives only in the data check
  bits.
* The write-data buffer has one RAM copy per pipe.
* The data scrub has no port of its own on the banks. It is part of each
  ``MOP_SCRUB_SET`` step in the tag pipe, one way of one set per step, and
  skips ways that are invalid or busy.
* The correction queue holds three rows per bank. A fourth correctable read
  before the queue drains is not written back (*inferred*).
* Tag initialization writes one replacement-state row per cycle and alternates
  the tag banks, so it takes ``SETS/2`` cycles.
