===================================
Furlong-LLC interface specification
===================================

Furlong-LLC is a memory-side last-level cache for a server system on chip. It
sits between the home nodes of the coherent interconnect and the memory
network, holds no coherence state, and is built from identical slices. Each
slice owns the lines whose physical address hashes to it and has its own AXI4
slave port toward the home nodes and its own AXI4 master port toward memory.
The slices share one APB4 register port, two interrupt lines, one clock and one
reset.

Every slice is 64-byte-line, set-associative and write-back with write
allocate. Tenants are identified by a partition number carried in AxUSER. Each
partition has a way mask, quotas on misses, write-backs and prefetches, a
per-set quota of retained lines that replacement never evicts, and its own
prefetch throttle. Replacement is 2-bit RRIP with a fixed tie-break.

This document specifies what is seen at the ports and registers. It is the
reference for the transaction-level model and for every test. Where a rule
below leaves an outcome free, any of the stated outcomes is correct.


Block overview
==============

Inside a slice, an AXI slave (``fl_axs``) splits bursts into line requests. Two
tag pipes (``fl_tag``) look them up, one for even and one for odd sets. Four
data banks (``fl_dat``) hold the lines with SECDED. Misses are tracked by the
MSHRs (``fl_msh``), dirty victims leave through the write-back buffer
(``fl_wbb``) and the memory master (``fl_mem``). A stream prefetcher
(``fl_pfe``), the throttle (``fl_thr``), the partition controls (``fl_qos``),
maintenance (``fl_mnt``) and the slice registers (``fl_csr``) complete the
slice. The top level (``fl_top``) holds the slices, the reset synchronizer and
the APB decode.


Builds
======

The build is chosen by the top-level parameter ``BUILD``. All widths below are
derived from it.

=========================================  =========  =========  ==========
Parameter                                  large (0)  small (1)  formal (2)
=========================================  =========  =========  ==========
Slices (``SLICES``)                        8          2          1
Sets per slice (``SETS``)                  2048       1024       4
Ways (``WAYS``)                            16         8          2
Capacity per slice                         2 MiB      512 KiB    512 B
Total capacity                             16 MiB     1 MiB      512 B
Physical address bits (``PA_W``)           48         48         16
Set index bits (``SET_W``)                 11         10         2
Tag bits (``PA_W - 6 - SET_W``)            31         32         8
MSHRs per slice (``MSHRS``)                96         24         4
MSHRs reserved for demand (``MSHR_RSV``)   16         4          1
Merged targets per MSHR                    8          8          2
Partitions (``PARTS``)                     16         4          2
Read reorder entries (line requests)       128        128        4
Write-data buffer entries (line requests)  32         32         4
Write-back buffer entries (``WBBS``)       16         16         2
Memory writes outstanding (``MWRS``)       32         32         2
Memory reads outstanding                   96         24         4
Prefetch streams per slice                 32         32         2
Read bursts split concurrently             8          8          2
=========================================  =========  =========  ==========

The line is 64 bytes and the page is 4 KiB in every build. The AXI data width is
512 bits, so one beat of full size carries one line.


Ports
=====

Per-slice buses are flattened into vectors. The field of slice ``s`` in a bus of
per-slice width ``W`` is ``[s*W +: W]``. All ports are synchronous to ``clk``
except the assertion of ``rst_n``.

Clock, reset and interrupts
---------------------------

=============  ===  =====  ====================================================
Port           Dir  Width  Function
=============  ===  =====  ====================================================
``clk``        in   1      Clock, 450 MHz target
``rst_n``      in   1      Active-low reset, asserted asynchronously
``irq_error``  out  1      Error interrupt, level, see Interrupts
``irq_maint``  out  1      Maintenance-done interrupt, level
=============  ===  =====  ====================================================

APB4 register port
------------------

=============  ===  =====  ====================================================
Port           Dir  Width  Function
=============  ===  =====  ====================================================
``psel``       in   1      Select
``penable``    in   1      Access phase
``pwrite``     in   1      Write
``paddr``      in   16     Byte address, bits 1:0 ignored
``pwdata``     in   32     Write data
``pstrb``      in   4      Byte lane strobes of a write
``pprot``      in   3      Ignored
``pready``     out  1      Ready
``prdata``     out  32     Read data
``pslverr``    out  1      Error response
=============  ===  =====  ====================================================

AXI4 slave, per slice
---------------------

===============  ===  ===============  ============================================
Port             Dir  Width per slice  Function
===============  ===  ===============  ============================================
``s_awvalid``    in   1
``s_awready``    out  1
``s_awid``       in   12
``s_awaddr``     in   ``PA_W``         Byte address
``s_awlen``      in   8                Beats minus one
``s_awsize``     in   3                Bytes per beat, log2
``s_awburst``    in   2                FIXED 0, INCR 1, WRAP 2
``s_awlock``     in   1                Exclusive, performed as normal
``s_awuser``     in   4                Partition number, see Partitions
``s_wvalid``     in   1
``s_wready``     out  1
``s_wdata``      in   512
``s_wstrb``      in   64
``s_wlast``      in   1                Ignored, beats are counted from AWLEN
``s_bvalid``     out  1
``s_bready``     in   1
``s_bid``        out  12
``s_bresp``      out  2
``s_arvalid``    in   1
``s_arready``    out  1
``s_arid``       in   12
``s_araddr``     in   ``PA_W``
``s_arlen``      in   8
``s_arsize``     in   3
``s_arburst``    in   2
``s_arlock``     in   1
``s_aruser``     in   4
``s_rvalid``     out  1
``s_rready``     in   1
``s_rid``        out  12
``s_rdata``      out  512
``s_rresp``      out  2
``s_rlast``      out  1
===============  ===  ===============  ============================================

AxCACHE, AxPROT, AxQOS and AxREGION are not ports of the block. The cache
treats every access as cacheable and ignores protection and quality of service.

AXI4 master toward memory, per slice
------------------------------------

===============  ===  ===============  ============================================
Port             Dir  Width per slice  Function
===============  ===  ===============  ============================================
``m_awvalid``    out  1
``m_awready``    in   1
``m_awid``       out  8                Internal tag
``m_awaddr``     out  ``PA_W``         Line address, bits 5:0 zero
``m_awlen``      out  8                Always 0
``m_awsize``     out  3                Always 6
``m_awburst``    out  2                Always INCR
``m_wvalid``     out  1
``m_wready``     in   1
``m_wdata``      out  512
``m_wstrb``      out  64
``m_wlast``      out  1                Always 1
``m_bvalid``     in   1
``m_bready``     out  1
``m_bid``        in   8
``m_bresp``      in   2
``m_arvalid``    out  1
``m_arready``    in   1
``m_arid``       out  8                Internal tag
``m_araddr``     out  ``PA_W``         Line address, bits 5:0 zero
``m_arlen``      out  8                Always 0
``m_arsize``     out  3                Always 6
``m_arburst``    out  2                Always INCR
``m_rvalid``     in   1
``m_rready``     out  1
``m_rid``        in   8
``m_rdata``      in   512
``m_rresp``      in   2
``m_rlast``      in   1                Ignored
===============  ===  ===============  ============================================


Address mapping
===============

Slice hash
----------

The slice of a physical address PA is the XOR fold of its page number
PA[PA_W-1:12] into ``SLICE_BITS = log2(SLICES)`` bits. The page number is cut
into chunks of ``SLICE_BITS`` bits starting at bit 12, and the last chunk is
padded with zeros::

   slice = XOR over k >= 0 of PA[12 + k*SLICE_BITS +: SLICE_BITS]

Bits at or above PA_W are zero. In the large build the 36 page-number bits make
twelve 3-bit chunks. In the small build the slice is the parity of
PA[47:12]. The formal build has one slice, and its slice is always 0.

A 4 KiB page lies in one slice. The interconnect must send every burst to the
slave port of the slice its start address hashes to.

Example, large build, PA = 0x1234_5678_9AC0. The page number is 0x1_2345_6789,
whose 3-bit chunks from bit 12 upward are 1, 1, 6, 3, 6, 2, 1, 2, 3, 4, 4, 0.
Their XOR is 1, so the line belongs to slice 1.

Set hash
--------

Within a slice, the set of a line is its low line-index bits XOR a fold of its
tag bits, with chunks of ``SET_W`` bits taken from bit ``6 + SET_W`` upward and
the last chunk padded with zeros and bits at or above PA_W taken as zero::

   set = PA[6 +: SET_W]  XOR  (XOR over k >= 0 of PA[6 + SET_W + k*SET_W +: SET_W])

The tag stored for a line is PA[PA_W-1:6+SET_W] in full, so a line address is
recovered from its set and tag.

Example, large build, the same PA = 0x1234_5678_9AC0. PA[16:6] is 0x26B. The
tag PA[47:17] gives the 11-bit chunks 0x33C, 0x345 and 0x024 (the last one from
the nine bits PA[47:39]). The set is 0x26B ^ 0x33C ^ 0x345 ^ 0x024 = 0x236
(566).

For information, set bit 0 selects the tag pipe and set bits 1:0 select the data
bank. Neither is visible at the ports, but consecutive lines of a page spread
over both pipes and all four banks.

Partition number
----------------

The partition of a request is AxUSER modulo PARTS, that is AxUSER[3:0] in the
large build, AxUSER[1:0] in the small build and AxUSER[0] in the formal build.
Higher bits are ignored.


AXI slave
=========

Line requests
-------------

The slave turns every accepted burst into line requests. A line request is one
unbroken run of consecutive beats, in beat order, whose addresses fall in the
same 64-byte line. The beat addresses follow the AXI rules for INCR and WRAP
bursts of any size from 1 to 64 bytes. A WRAP burst whose wrap boundary is
larger than a line visits several lines, and when it returns to its first line
that part is a second line request. For example, a WRAP burst of four 32-byte
beats at 0x20 has beats at 0x20, 0x40, 0x60 and 0x00, and makes three line
requests: line 0 (0x20), line 1 (0x40 and 0x60) and line 0 again (0x00).

A read line request returns the whole line on every one of its beats. ``s_rdata``
carries the 64 bytes of the line in their natural lanes, so the active lanes of
a narrow beat hold the requested bytes.

A write line request carries the bytes of its beats whose WSTRB bit is set and
which lie in the active byte lanes of the beat. Strobe bits outside the active
lanes are ignored. A write line request that covers all 64 bytes of its line is
a full-line write. Every other write line request, including one with no strobe
set, is a partial write.

Reads
-----

Line requests of one burst are answered in beat order, and bursts with the same
ARID are answered in AR order. Bursts with different ARIDs may be answered in
any order and may interleave on R, but only at line-request boundaries: the
beats of one line request are never separated by beats of another burst.
``s_rlast`` marks the last beat of each burst and ``s_rid`` is the burst's ARID.

Every beat of a line request carries that line request's response, so one burst
can return OKAY on some beats and an error on others. The data of a beat whose
response is SLVERR or DECERR is not specified and must not be checked.

Writes
------

W beats are taken in AW order and the number of beats is AWLEN + 1, whatever
WLAST says. The slave may hold WREADY low until the burst's AW has been
accepted, and the master must not make AW wait for W.

One B is returned per burst, with BID equal to AWID. It is sent only after every
line request of the burst is visible, which means that a read whose AR handshake
follows the B handshake returns the written bytes or those of a later write. B
responses of one AWID are returned in AW order. Those of different AWIDs may be
returned in any order. BRESP is the worst response among the burst's line
requests, with DECERR worse than SLVERR and SLVERR worse than OKAY. A write line
request answered with an error has not changed the cache or memory.

Unsupported and misrouted bursts
--------------------------------

The following bursts are answered without touching the cache. A read gets
AxLEN + 1 beats with the stated response and RLAST on the last. A write has all
its W beats accepted and discarded, and one B with the stated response.

==========================================================  ========
Burst                                                       Response
==========================================================  ========
Slice hash of the start address is not this slice           DECERR
AxBURST FIXED                                               SLVERR
AxBURST reserved (3)                                        SLVERR
AxSIZE above 6                                              SLVERR
WRAP whose length is not 2, 4, 8 or 16 beats                SLVERR
WRAP whose start address is not aligned to the beat size    SLVERR
INCR that crosses a 4 KiB boundary                          SLVERR
==========================================================  ========

The slice hash is checked first, so a misrouted burst of any kind gets DECERR.
These bursts are not line requests. They take no part in hit or miss counting,
replacement, prefetch or throttling.

Exclusive accesses (AxLOCK = 1) are performed as normal accesses and answered
OKAY, never EXOKAY. Exclusive monitoring is done upstream.


Memory port
===========

Each slice issues one 64-byte line per AXI transaction: AxLEN 0, AxSIZE 6,
AxBURST INCR and a line-aligned address. The slice makes the following
transactions:

======================  ========================================================
Transaction             Cause
======================  ========================================================
Read                    A read miss or partial write miss that is not served
                        from the write-back buffer, or a prefetch
Write, all 64 strobes   A dirty line leaving the cache by eviction or
                        maintenance
Write, partial strobes  A write line request that cannot allocate (see
                        No-allocate requests), carrying exactly its own strobes
======================  ========================================================

ARID and AWID are internal tags. The model must not depend on their values
except to match R with AR and B with AW. No two outstanding reads share an ARID
and no two outstanding writes share an AWID. At most the build's number of reads
and of writes are outstanding at once. W data is presented in AW order. The
slice may raise WVALID before or after the matching AW handshake, as AXI
allows.

The memory may complete transactions in any order across IDs. The slice keeps
the following order for each line itself:

* At most one read of a line is outstanding.
* While a write of a line is outstanding (AW accepted, B not yet received), no
  other read or write of that line is issued.
* While a read of a line is outstanding, no write of that line is issued.
* Writes of one line are issued in the order in which their data became the
  line's data in the cache.

EXOKAY on R or B is taken as OKAY. RLAST is ignored. A read answered SLVERR or
DECERR is a fill error and a write answered SLVERR or DECERR is a write-back
error (see Errors). Responses with an ID that has no outstanding transaction
are a protocol violation and their effect is not specified.


Cache operation
===============

Line state
----------

Each way of each set holds a tag and the following state, of which the model
keeps an exact copy:

==========  ========================================================
Field       Meaning
==========  ========================================================
valid       The way holds a line
dirty       The line differs from memory
owner       Partition that allocated the line
retained    Replacement never picks the line
RRPV        2-bit re-reference prediction value, 0 near to 3 distant
accessed    A demand request hit the line since it was allocated
prefetched  The line was allocated by a prefetch and no demand
            request has hit it since
lost        The tag had an uncorrectable error (see Errors)
==========  ========================================================

A line is in at most one way of its set, and a slice tracks at most one
outstanding miss per line.

Commit
------

Every line request, prefetch probe and maintenance step takes effect at one
point, its commit, and looks up and updates the state of one set atomically.
Requests to one set commit one at a time. A request that lacks a resource may
be refused at its commit. A refused request changes no state, counts no event,
and is retried later by the slice itself, so refusal is never visible at the
ports except as delay.

A demand request or maintenance step whose commit needs an MSHR or a
write-back buffer entry while none is free waits at its commit instead, and the
later requests of its tag pipe wait behind it. Such an entry is freed only when
memory answers a read or completes a write, so while memory holds a channel or
answers slowly the wait of a read line request has no bound of its own. Not
counting the cycles of such waits, a read line request that is next in line for
its tag pipe enters it within 2,000 cycles.

A lone read is a supported read burst whose AR is accepted while no other burst
is open, no AW waits, no maintenance operation runs and the scrubber is off.
Its first line request enters its tag pipe no later than the ninth cycle after
the AR handshake, unless a commit of that pipe waits or a fill-side update is
offered to that pipe before then. A waiting commit delays the read by the
length of its wait and one cycle more, because the owners of MSHRs, write-back
entries and bank slots answer a cycle ahead. The worst case without such a wait
is a prefetch probe of the read's set that enters the pipe one cycle before the
read's line request reaches it:

======  =====================================================================
Cycle   Event
======  =====================================================================
0       AR handshake
1       The line request is taken into the slave's offer register, and the
        probe enters the pipe
2       The line request reaches the tag pipe, and its set is blocked
2 to 5  The probe passes stages 2 to 5 and commits in cycle 5
6       The probe's tag row waits in the tag write buffer behind an older row
        of the same tag bank, which stage 2 reads for a request that entered
        in cycle 5, and no request enters the pipe
7       The older row is written, and again no request enters the pipe
8       The probe's row is written
9       The line request enters the pipe
======  =====================================================================

The read is the only demand request, so no other source is granted ahead of
it, and a lone read finds no stage-4 read of an earlier burst still queued at
the data banks, because each of those was issued before its burst's last R
beat. Where the two sets of a pipe lie in different tag banks, as in the formal
build, no older row can wait in the probe's bank, the probe's row is written in
cycle 6 and the line request enters the pipe in the seventh cycle.

Hit
---

A demand line request hits when a valid way of its set holds its line,
whichever partition owns the line and whether or not that way is in the
requesting partition's mask. A line whose fill is still in flight is already
in the tags, so a request to it hits and waits for the fill. A hit sets the
way's RRPV to 0 and its accessed bit. A hit on a line with the prefetched bit
set clears that bit, counts as a use of the prefetch (see Prefetch) and triggers
the prefetcher. A read hit returns the line. A write hit merges its bytes and
sets the dirty bit. The owner does not change.

Miss and allocation
-------------------

A demand line request that does not hit is a miss. It chooses a victim among
the candidate ways of its partition (see Replacement). If there is one, the
request allocates the way at its commit: a valid victim is evicted, the new tag
is written with the requesting partition as owner, and the way's state is set as
below. A dirty victim is written back to memory. A clean victim is dropped.

====================  ===================  ========  ==========  ==================================================
Allocation            RRPV                 accessed  prefetched  Data
====================  ===================  ========  ==========  ==================================================
Read miss             2                    0         0           Read from memory, line clean
Partial write miss    2                    0         0           Read from memory, written bytes merged, line dirty
Full-line write miss  2                    0         0           No memory read, line dirty
Prefetch              3 distant or 2 near  0         1           Read from memory, line clean
====================  ===================  ========  ==========  ==================================================

A miss whose line sits in the write-back buffer as a full line not yet sent to
memory is served from the buffer instead of memory. The buffered line is
installed dirty and is not written to memory from the buffer, so there is never
a second dirty copy.

No-allocate requests
--------------------

A miss with no candidate way does not allocate. A no-allocate read returns the
line from memory, or copies it from a full line in the write-back buffer, and
leaves the cache unchanged. A no-allocate write goes to memory as a partial
write with its own strobes (a full-line write keeps all 64 strobes). No-allocate
requests count as misses, and a no-allocate read triggers the prefetcher like
any other read miss.

A no-allocate write to a line that already has a write in the write-back buffer
or outstanding at memory waits until that write has completed, so the writes of
one line reach memory in order.


Replacement
===========

Replacement runs at the commit of every miss and every prefetch probe that
misses. Only the candidate ways take part::

   candidates = ways in the partition's WAYS mask
                that are not retained, not busy and not lost

A way is busy while a miss that allocated it is waiting for its fill. Poisoned
lines (see Errors) are ordinary candidates, because poison is held in the data
array and not in the tag.

The victim is chosen as follows.

#. If a candidate is invalid, the lowest-numbered invalid candidate is the
   victim and no RRPV changes.
#. Otherwise let ``m`` be the highest RRPV among the candidates. If ``m`` is
   below 3, the RRPV of every candidate is raised by ``3 - m``. Ways that are not
   candidates keep their RRPV.
#. The lowest-numbered candidate whose RRPV is now 3 is the victim.
#. The victim's RRPV, accessed and prefetched bits are then set for the new line
   as given in the allocation table.

If there is no candidate, nothing changes and the request does not allocate.
A demand request goes ahead without allocation (see No-allocate requests). A
prefetch is dropped.

Example: ways 0 to 3 are the candidates, all valid, with RRPV 2, 0, 1 and 2. The
maximum is 2, so every candidate is raised by 1 to 3, 1, 2 and 3. Way 0 is the
victim and a demand fill leaves the set at 2, 1, 2 and 3.

Busy ways and timing
--------------------

A way is busy from the commit of the miss that allocated it until its fill has
been written to the data bank. For a fill from memory this is
never before the memory R handshake of the line. How long it lasts after that
depends on the answer traffic of the fill, so the busy ways that a commit saw
are reported by the commit monitor, and the model takes them from there (see
Reference model). A way the model knows to be idle is never reported busy.

Retention
=========

Each line has a retained bit. Replacement never chooses a retained line, so it
leaves the cache only by maintenance (invalidate, clean-invalidate or flush) or
when the retained-release operation clears the bit.

Adoption
--------

The retained bit is decided at the commit of a demand allocation. Prefetch
allocations are never adopted. Let ``p`` be the allocating partition, ``v`` the
victim way, ``Q`` the partition's RETAIN.QUOTA (0 to 2, the value 3 acts as 2)
and ``R`` the number of valid lines in the set that are owned by ``p`` and
retained. The allocation is a candidate for adoption when both hold:

* ``R < Q``,
* at least one way of ``p``'s WAYS mask other than ``v`` is neither retained nor
  lost.

Busy state does not enter this test. For every allocation that is a candidate
for adoption, the LFSR of the set's tag pipe advances exactly once, whatever
the partition's mode. The line is then adopted when the mode test passes:

===========  =========  ============================================
RETAIN.MODE  Name       Adopted when
===========  =========  ============================================
0            first      Always
1            half       Bit 0 of the advanced LFSR is 1
2            quarter    Bits 1:0 of the advanced LFSR are both 1
3            reserved   Behaves as quarter
===========  =========  ============================================

Allocations that are not candidates leave the LFSR unchanged and are never
adopted. Lines adopted earlier stay retained when the partition's quota or mask
is lowered later.

Adoption LFSR
-------------

Each tag pipe of each slice has one 16-bit Fibonacci LFSR with polynomial
x^16 + x^14 + x^13 + x^11 + 1. It shifts toward the most significant bit. With
state ``s``, one advance is::

   f      = s[15] ^ s[13] ^ s[12] ^ s[10]
   s_next = {s[14:0], f}

The period is 65535. Pipe 0 handles even sets and pipe 1 odd sets, so the two
LFSRs of a slice advance independently in the commit order of their own pipe.
After reset both LFSRs of every slice are loaded from the LFSR_SEED register
(defaults 0xACE1 for pipe 0 and 0x1D2B for pipe 1). A write to LFSR_SEED loads
both LFSRs of every slice. A seed field of zero loads 0x0001, because the
all-zero state never advances.

From 0xACE1 the first advances give 0x59C3, 0xB387, 0x670F, 0xCE1E and 0x9C3C.
The first three adopt in both half and quarter mode, the fourth and fifth in
neither.


Partitions
==========

The partition registers are written to every slice's copy at once and read back
from slice 0. Every limit below applies in each slice separately.

====================  ========================================================
Control               Rule
====================  ========================================================
WAYS                  Ways in which the partition may allocate. Lookups search
                      all ways.
MSHR_MAX              The partition's demand and prefetch misses waiting for a
                      fill in the slice never exceed MSHR_MAX. A demand miss
                      that would exceed it is refused and retried ahead of
                      the partition's newer line requests (see Quota wait). A
                      prefetch that would exceed it is dropped. The value 0
                      acts as 1, and values above MSHRS act as MSHRS.
PF_TOKENS             N tokens per window of P cycles. Each prefetch
                      allocation by the partition takes one token, and the
                      prefetcher makes no candidate for a partition without a
                      token.
WB_MAX                The partition's write-backs in flight never exceed
                      WB_MAX. A write-back is in flight from its entry into
                      the write-back buffer to the memory B. A demand request
                      that would exceed the quota is refused and retried
                      ahead of the partition's newer line requests (see Quota
                      wait). A prefetch is dropped. The value 0 acts as 1.
ENTRIES               The partition's read line requests hold at most READS
                      entries of the slave's reorder buffer, and its write
                      line requests at most WRITES write-data slots. A line
                      request that would exceed a limit waits at the slave
                      (see Slave entries). The value 0 acts as 1, and values
                      above the build's entry counts act as those counts.
RETAIN                Per-set quota of retained lines and adoption mode (see
                      Retention).
PF, PF_REUSE, PF_ACC  Throttle policy and its parameters (see Throttle).
====================  ========================================================

A write-back is charged to the partition whose request made it: the allocating
partition for a dirty victim, the writer for a no-allocate write. Write-backs
made by maintenance are charged to no partition. When the WB_MAX values of the
partitions that must not disturb each other sum to at most WBBS, no request of
one of them ever waits for write-back buffer room taken by another, so one
tenant's dirty evictions never stall another tenant. The same holds for the
MSHR pool when their MSHR_MAX values sum to at most MSHRS.

Slave entries
-------------

Every read line request holds one reorder-buffer entry of its partition from
the cycle in which the slave splits it from its burst until its last R beat. A
read burst answered with an error without touching the cache (see Unsupported
and misrouted bursts) holds one entry for the whole burst. Every write line
request holds one write-data slot of its partition from its last W beat until
it commits, or until its merged bytes are written when it joins a miss. A read
burst of a partition that holds READS entries waits in its split slot, and the
slave goes on splitting the bursts of other partitions. A write burst of a
partition that holds WRITES slots waits for a slot with its next W beat, and
because W beats are taken in AW order, every write burst behind it waits too.

When the READS values of the partitions that send to a slice sum to at most the
read reorder entries of the build, no read line request of one partition ever
waits for an entry held by another, whatever the others send and whether or not
they wait on a quota. The same holds for their WRITES values against the
write-data buffer entries. Every partition that sends counts in these sums,
because one left at its reset value can take every entry.

The AR, AW and W channels of a slice are shared in order, and so are the
answers of one AXI ID. Partitions that must not disturb each other therefore
need IDs of their own at each slice, and the interconnect must keep the line
requests of each partition outstanding at a slice within its limits. A read
line request counts from the AR handshake of its burst to its last R beat, a
write line request from the AW handshake of its burst to the B handshake, and
a burst answered with an error counts as one line request. The slave then never
holds a channel for a partition's limit. Without that rule the entries are
still kept apart, but a partition at its WRITES limit stops W for the bursts
behind its own, and one whose read bursts wait in all split slots (8 in the
large and small builds) stops AR for every partition.

Quota wait
----------

A demand line request refused at its commit because its partition already
holds MSHR_MAX misses, or because its partition's write-backs in flight are at
WB_MAX, is marked, and it stays marked through any later refusal until it
commits. A partition waits on its quota while any of its line requests is
marked, whichever quota marked it. The wait begins in the third cycle after the
commit that marks the first line and ends in the third cycle after the commit
of the last marked line. From the start of the wait the slave takes no new line
request of the partition toward the tag pipes, and no prefetch of the partition
allocates an MSHR (a probe refused for the wait is dropped). Full-line writes
are held as well, because a full-line write miss can evict a dirty victim. Hits
of the partition's held line requests wait too. Other partitions are not held.
The held line requests keep their reorder-buffer entries and write-data slots,
which count against the partition's ENTRIES limits (see Slave entries).

A line request that the slave had taken toward a pipe before the wait began
still enters it, at most eight reads and five writes per partition in a slice.
These are the reads in the slave's two read offer registers of each tag pipe,
the write in its write offer register, and the lines in the two-entry read and
write receive buffers of both tag pipes. A write made before the wait began is also offered
during it when a younger write of another partition to the same line waits
behind it, so that the other partition is not held. A write made during the
wait is held even then, and such a younger write of another partition waits
for the end of the wait.

Every line request that can commit during a wait therefore held an entry or
slot of its partition when the wait began. While a partition waits, at most as
many of its line requests commit as it held reorder-buffer entries and
write-data slots at the start of the wait, at most READS + WRITES unless ENTRIES
was lowered under traffic. This bounds how often a marked line is overtaken by
other line requests of its partition, whichever quota it waits for. A held line
request is not next in line for its tag pipe, so the entry bound of Commit does
not count the cycles of the wait.

Token windows
-------------

Each partition has a token count in every slice. Its windows are fixed spans of
P cycles (P = 0 acts as 1) counted from the first cycle after reset, so window
``k`` covers cycles ``k*P`` to ``k*P + P - 1``. Cycle 0 is the cycle that
begins with the second rising edge of ``clk`` after ``rst_n`` rises, when the
synchronized reset releases. At the start of every window
the token count is set to N, and unused tokens are not carried over. A write that
changes PF_TOKENS restarts the partition's windows in the cycle after the write,
with the token count set to the new N. A write of the value already held
changes nothing. Consequently a partition allocates at most N prefetches
in any one of its windows in each slice. The defaults (N = 64, P = 64) never
limit a single stream, because a slice makes at most one prefetch candidate per
cycle.

A line that the prefetcher has taken from a stream but cannot probe for want of
a token waits for the partition's next token, and the lines behind it go on.
A waiting line holds an entry of the prefetcher's queue and counts as a
duplicate of its line until it is probed or dropped.

The waiting lines of a partition are all dropped in one cycle once the
partition has had no token through a whole span of 65,536 cycles, counted from
reset in spans of fixed length. Because every window starts with N tokens and P
is below 65,536, this happens only while N is 0. The drop comes at least 65,536
and at most 131,072 cycles after the last cycle in which the partition had a
token.

Waiting lines must not keep the streams of other partitions out of the queue.
A waiting line of partition ``p`` may therefore be dropped without a probe in
any cycle in which ``p`` has no token and a stream of another partition that has
a token is active. A partition whose streams meet no such stream loses no
waiting line before the span drop. A line that a stream takes while the same
line waits for a partition without a token is not dropped as a duplicate. It
takes the waiting line's place and is probed for its own stream's partition.

A line that a stream takes while the same line is waiting, held or in flight as
a probe for another partition is dropped as a duplicate, and the stream's
partition is recorded with the queued line. Every partition so recorded is
kept until the line is probed for one of them or dropped. The queued line then
passes to a recorded partition in three cases:

* it is held for a partition without a token while a recorded partition has
  one,
* its partition's waiting lines would be dropped at the end of a span,
* its probe ends without an allocation for any reason but a send-back.

The line is then held for the new partition, chosen among those with a token
first and in turn after its present one, and probed when that partition has a
token. If its own partition gets a token first, the line is probed for it as
usual. A line passed on is lost only by the drops that apply to the new
partition's own waiting lines. A line already in the cache when it is probed
again is dropped at the tag pipe like any probe. Neither the drops, the
takeover nor the passing reaches the tag pipe, so none of them changes a
counter.

Occupancy
---------

The occupancy of a partition in a slice is the number of valid lines it owns
there. It rises at each allocation by the partition and falls when one of its
lines is evicted, invalidated by maintenance or invalidated after a fill error.
A way lost to a tag error stays counted for the partition that owned it before
the error (the owner field can no longer be trusted), and clearing the lost way
does not change the count. Only reset corrects it.

A partition's count can thus exceed the lines of the slice once lost ways are
cleared and refilled. The count is changed by the net of each cycle's events
and held between 0 and 2 x SETS x WAYS - 1 (65,535 in a 2 MiB slice), so it
saturates and never wraps.

Register changes under traffic
------------------------------

A write to a partition register applies to every commit that happens four or
more cycles after the cycle in which the APB transfer completes. A commit inside
that window sees the old or the new value. In particular a new WAYS mask applies
to victim selections from then on, and lines of any partition in ways outside
the new mask stay and keep hitting until they are evicted from there or
invalidated. Lowering MSHR_MAX or WB_MAX affects no miss or write-back already
held, only new requests. Lowering RETAIN.QUOTA releases nothing. A new ENTRIES
value applies to every line request that takes an entry or slot four or more
cycles after the transfer, and lowering it releases no entry already held.


Prefetch
========

Each slice has one sequential stream prefetcher with a table of 32 streams (2 in
the formal build). A stream covers one 4 KiB page and records the page, its
partition, the next line to prefetch and the last line to prefetch (the
target), as line indices 0 to 63 within the page.

Triggers
--------

A stream is triggered by a demand read miss of line ``i`` and by a demand hit
(read or write) that clears the prefetched bit of line ``i``. The trigger uses the
requesting partition ``p`` and its current level in the slice. The depth is
given by the level:

=====  =====
Level  Depth
=====  =====
0      0
1      4
2      8
3      16
4      32
5      64
=====  =====

If no stream holds the page, one is allocated: an invalid entry if there is one
(lowest number first), otherwise the least recently triggered stream. Its next
line is ``i + 1``. If a stream already holds the page, its next line becomes the
larger of its next line and ``i + 1``. In both cases the target becomes
``min(i + depth, 63)``, the partition becomes ``p``, and the stream becomes the
most recently triggered. Prefetches never leave the page.

Issue
-----

A stream is active while its next line is at or below its target. Each cycle
the prefetcher may take one line from an active stream, chosen round-robin over
the table, and advance that stream's next line by one. It takes none for a
stream whose partition has no token, and none at all while the slice's free
MSHRs are at or below MSHR_RSV. Those conditions pause a stream, and a paused
stream loses no line other than the waiting lines that Token windows allows to
be dropped.
A line is dropped (the stream still advances) when it is already in the tags, in
an MSHR, in the write-back buffer or in the prefetcher's own queue, or when it lies in the range of a
running range maintenance operation. A probe that misses and finds a candidate
way allocates it at the partition's prefetch insertion RRPV with the prefetched
bit set, takes a token and issues a memory read. A probe that finds no candidate
way, no MSHR room within the partition's MSHR_MAX, no write-back room for a
dirty victim or a lost way in the set is dropped. A probe whose partition has no
token at its commit is not dropped for any of these causes. It waits for the
partition's next token as a line not yet probed does (see Token windows),
unless its partition waits on its quota or its line lies in the range of a
running range maintenance operation.

A prefetch is owned by the stream's partition. It counts as issued for that
partition. A later demand hit that clears its prefetched bit counts as used for
the owner, whichever partition made the hit.

What the model predicts
-----------------------

The timing of probes against demand requests is free, and so is the order in
which several streams issue. For a single stream with no competing traffic and
no resource shortage the set of lines is exact: after a demand read miss of line
``i`` of a page that holds no stream, at level ``v`` with depth ``d > 0``, every
line from ``i + 1`` to ``min(i + d, 63)`` that is not already cached is
allocated exactly once, by the prefetch or by a demand miss that got there first.
Each later trigger on the page extends this range in the same way. A demand
request to a line whose prefetch has committed hits, even while the fill is in
flight.


Throttle
========

Each slice has one throttle per partition. It sets the partition's level (0 to
5) in that slice, which gives the prefetch depth. The policy is chosen by
PF.POLICY.

=======  ========  =================================================================
POLICY   Name      Level
=======  ========  =================================================================
0        reuse     Moved by measured reuse at every interval close (default)
1        fixed     PF.LEVEL at all times
2        accuracy  Moved by prefetch accuracy at every interval close
3        reserved  Behaves as fixed
=======  ========  =================================================================

Interval counters
-----------------

Each partition has five saturating 16-bit counters in each slice, all counting
events of its own slice:

============  ========================================================
Counter       Counts, for partition p
============  ========================================================
replacements  Allocations by p (demand or prefetch) whose victim was
              valid
hits          Demand line requests of p that hit
touched       Lines owned by p that were evicted by an allocation (of
              any partition) with the accessed bit set
issued        Prefetch allocations owned by p
used          Demand hits that cleared the prefetched bit of a line
              owned by p
============  ========================================================

Invalidation by maintenance or after a fill error is not an eviction and counts
in neither replacements nor touched.

The interval of a partition closes in the cycle in which its replacement counter
reaches ``max(INTERVAL, 64 * PARTS)``, where INTERVAL is PF_REUSE.INTERVAL
(default 2048). The floor is 1024 in the large build, 256 in the small build and
128 in the formal build. All events of the closing cycle, from both pipes,
belong to the closing interval, so with two replacements in one cycle the count
can close at one above the limit. At the close the five counts are latched for
the computation and the counters restart from 0 in the next cycle. The counters
run and intervals close under every policy.

Reuse policy
------------

The reuse value is the hit count over the touched count in unsigned Q8.8 (eight
integer and eight fraction bits). Each partition keeps ``prev`` (the previous
average) and ``max`` (the running maximum), both 16-bit Q8.8 and both 0 after
reset. With ``H`` and ``T`` the latched hit and touched counts, DROP and PHASE
from PF_REUSE with values above 100 taken as 100, the computation is:

.. code-block:: text

   if T == 0:   raw = (H == 0) ? 0 : 0xFFFF
   else:        raw = min(0xFFFF, floor(H * 256 / T))

   avg = (raw + prev) >> 1                       -- 17-bit sum, rounds down

   if avg * 100 <= max * PHASE:                  -- phase change
       level = min(level + 1, 5)
       prev  = raw
       max   = raw
   else:
       if avg * 100 < prev * (100 - DROP):       -- dropped by DROP percent
           level = max(level - 1, 0)
       else:
           level = min(level + 1, 5)
       prev = avg
       max  = max(max, avg)

The phase test uses the maximum from before this interval and is made first. On
a phase change the level rises and the drop test is skipped, because the average
still carries the old phase. The comparisons are exact integer products, so no
division other than the reuse quotient is involved.

Example with the defaults (DROP 25, PHASE 5), starting from reset at level 3:

=====  =====  ====  ====  =======  =====  ====  ====
H      T      raw   avg   phase    level  prev  max
=====  =====  ====  ====  =======  =====  ====  ====
3000   1000   768   384   no       4      384   384
3400   1000   870   627   no       5      627   627
500    1000   128   377   no       4      377   627
10     1000   2     189   no       3      189   627
0      1000   0     94    no       2      94    627
0      1000   0     47    no       1      47    627
0      1000   0     23    yes      2      0     0
=====  =====  ====  ====  =======  =====  ====  ====

Accuracy policy
---------------

With ``I`` and ``U`` the latched issued and used counts and THRESHOLD from
PF_ACC (values above 100 taken as 100), the level rises one step when
``U * 100 >= THRESHOLD * I`` and falls one step otherwise, within 0 to 5. With
no prefetch issued (``I = 0``) the test holds, so the level rises.

Under the fixed and accuracy policies a close loads ``raw`` into THR_RAW and
leaves ``prev`` and ``max`` unchanged.

Computation order and timing
----------------------------

One sequential divider per slice serves all partitions. The closes waiting for
it are taken in ascending partition number, and one computation, under any
policy, takes at most 28 cycles. A partition's new level therefore applies at
most ``28 * PARTS`` cycles after its interval closed, always before its next
close. The level is used by the next trigger after it changes.

Level after reset and after a policy change
-------------------------------------------

After reset every partition is at PF.LEVEL (default 3) with ``prev`` and ``max``
at 0 and all interval counters at 0. A write to PF that changes the POLICY or
LEVEL field as written (not the value it acts as, so 7 to 6 counts) restarts the
partition's throttle in every slice: the level is loaded from PF.LEVEL (values
above 5 taken as 5), ``prev``, ``max`` and the interval counters are cleared,
and the result of a close still waiting for the divider is discarded. A write
that changes only PF.NEAR, or a write to PF_REUSE or PF_ACC, restarts nothing
and applies from the next close. A lower INTERVAL that the running count already
reaches closes the interval at once.


Ordering and hazards
====================

The rules below give the outcome, or state that the order is free, wherever two
requests meet on one line or one resource.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Two write line requests to one line, any IDs, any partitions
     - They take effect in the order in which their AWs were accepted. Bytes of
       the later one win where both write.
   * - A read and a write to one line outstanding together
     - The order is free. The read returns the line as left by a prefix, in AW
       order, of the writes to it. The prefix includes every write whose B
       handshake came before the read's AR handshake and excludes every write
       whose AW handshake came after the read's last R beat of that line. A
       line request never returns part of a write line request.
   * - Two reads of one line
     - Each returns the line at its own commit. With the same ID the R order
       is AR order, but the commits may be in either order, so with a
       concurrent write the later read may return older data. The interconnect
       must not rely on read-to-read order of one line while a write to it is
       outstanding.
   * - Demand request and prefetch of one line
     - Only one allocation happens. If the prefetch commits first, the demand
       hits (and waits for the fill). If the demand commits first, the
       prefetch is dropped. A demand that joins a waiting prefetch raises that
       memory read to demand priority.
   * - Write to a line whose fill is in flight
     - The write joins the miss and its bytes are merged into the filled line.
       If a read is already waiting on that miss, the write is held until the
       fill, so no earlier read sees it. B is sent after the fill.
   * - Miss whose line is a full unsent entry of the write-back buffer
     - An allocating miss takes the line from the buffer, installs it dirty and
       cancels the buffered write. A no-allocate read copies the line and
       leaves the entry. A no-allocate write waits until the entry's write has
       completed at memory.
   * - Miss whose line is a partial entry of the write-back buffer, or has a
       write outstanding at memory
     - The miss waits until that write has completed at memory and then reads
       the line from memory.
   * - Dirty victim of a miss still in the write-back buffer while the miss's
       fill is in flight, and a partial write to the missing line
     - The write merges with the fill, the victim is written back independently.
       Both lines end correct.
   * - Range maintenance and prefetch into the same page
     - A prefetch of a line in the range that commits four or more cycles
       after the cycle in which the accepted MAINT_CMD transfer completes, and
       no later than the cycle after DONE first reads 1, is dropped. One that
       commits earlier may allocate. Streams whose page overlaps the range are
       invalidated at the same point: a stream triggered by a commit up to
       three cycles after the transfer is invalid from then on, and a later
       trigger starts a new stream as usual. A line that the prefetcher queued
       in the range while the operation ran is never sent. After DONE of an
       invalidate or clean-invalidate, no line of the range is valid unless a
       demand request to it, or a prefetch of a stream started by a later
       trigger, committed after the operation started.
       With no other read waiting and ARREADY high, the memory read of a
       prefetch that commits in cycle c has its AR handshake in cycle c+3.
   * - Maintenance and demand traffic on one line
     - Each maintenance step and each demand request takes effect at its own
       commit, in either order. A line written after a clean has passed it may
       be dirty at DONE. A write to a line whose cleaned data is still in the
       write-back buffer waits until that write-back has left the buffer and
       then hits. The memory write of the clean carries the line as it was at
       the clean, and the write's bytes reach memory only with a later
       write-back of the line. A line that has a fill in flight is cleaned or
       invalidated after the fill and released at once.
   * - Partition register write under traffic
     - Applies to commits four or more cycles after the APB transfer completes
       (see Partitions).
   * - LFSR_SEED write under traffic
     - Allocations that commit four or more cycles after the APB transfer
       completes use the new sequence. Earlier ones may use either.
   * - PF write while a close waits for the divider
     - That close's result is discarded (see Throttle).
   * - Two partitions hitting one line
     - Both hit, each counts its own hit, the owner does not change.

Writes to different lines, and all requests to different lines, are unordered
except as AXI requires for responses of one ID.


Maintenance
===========

Operations
----------

Firmware starts an operation by writing MAINT_CMD, after writing MAINT_ADDR_LO,
MAINT_ADDR_HI and MAINT_SIZE for a range operation. The command is broadcast to
every slice, and MAINT_STATUS.DONE is the AND of the slices' done flags. The
operation is chosen by MAINT_CMD.OP, whose bits 3:2 give the scope and bits 1:0
the action.

===  ================================  ====================================================
OP   Operation                         Lines affected
===  ================================  ====================================================
0x1  Clean by range                    Every cached line with a byte in [BASE, BASE + SIZE)
0x2  Invalidate by range               Same
0x3  Clean-invalidate by range         Same
0x5  Clean by set/way                  Way WAY of set SET in every slice
0x6  Invalidate by set/way             Same
0x7  Clean-invalidate by set/way       Same
0x8  Release retained by partition     Every line owned by PART
0x9  Clean by partition                Every line owned by PART
0xA  Invalidate by partition           Same
0xB  Clean-invalidate by partition     Same
0xD  Clean all                         Every line
0xE  Invalidate all                    Every line
0xF  Flush all (clean-invalidate all)  Every line
===  ================================  ====================================================

The actions are:

* Clean writes a dirty line back to memory and leaves it valid and clean. A
  clean line is left as it is.
* Invalidate makes the line invalid. Dirty data is discarded without a write.
* Clean-invalidate writes a dirty line back and makes it invalid.
* Release clears the retained bit and leaves the line valid with its RRPV.

Invalidation removes retained lines too. None of the operations changes the
replacement state of lines it leaves valid, counts as an eviction, or changes
hit and miss counts.

The OP values 0x0, 0x4 and 0xC are reserved. A write of a reserved OP, or any
MAINT_CMD write while DONE is 0, is answered PSLVERR and ignored. Writes to the
argument registers are always accepted and do not affect a running operation.

Arguments
---------

BASE is the byte address in MAINT_ADDR_HI and MAINT_ADDR_LO with bits 5:0 taken
as zero. SIZE is in bytes, so the range is ``ceil(SIZE / 64)`` lines starting at
BASE, clipped at the top of the address space, and SIZE = 0 affects no line.
Each slice walks the pages of the range that hash to it. SET and WAY are taken
modulo SETS and WAYS, and PART modulo PARTS. Set/way operations use the slice's
own set numbering and act in every slice.

Set/way invalidate and clean-invalidate, and invalidate all and flush all, also
clear a lost way (see Errors). No other operation sees a lost way.

Completion
----------

DONE falls in the cycle after the MAINT_CMD write and rises when, in every
slice, the walk has ended and every write-back made by it, together with every
write-back that was in the write-back buffer or outstanding at memory when the
walk ended, has received its memory B. Firmware may therefore reset the block
after DONE without losing data. A clean, invalidate or clean-invalidate step
that meets a line with a fill in flight is repeated after the fill. A release
step clears the retained bit at once, because it touches neither the data nor
the fill. Write-backs waited on by a walk are sent ahead of
memory reads. MAINT_STATUS.WB_ERR is set when any memory write returns an error
B while the operation runs, and is cleared by the next accepted MAINT_CMD write. DONE sets
INT_STATUS.MAINT_DONE.

Guarantees at DONE, for an operation started by a MAINT_CMD write:

* Clean, clean-invalidate and flush: every write whose B was sent before the
  MAINT_CMD write and whose line is covered by the operation is in memory.
* Invalidate and clean-invalidate: every covered line that was valid when the
  operation started is invalid, unless a demand request to it committed after
  the start.
* Release: every covered line that was retained when the operation started is
  no longer retained, unless it was adopted again after the start.

Traffic continues during maintenance and may be served at any point of a walk.
Prefetch continues too, except into the range of a range operation.

Scrub
-----

When SCRUB.INTERVAL is not zero, each slice checks one tag row and one data row
of one set every INTERVAL cycles, in slots not used by traffic, and walks every
set in turn. Data rows of invalid ways, and of ways whose fill is in flight, are
not checked in that pass. Errors it finds are
handled as in Errors. Scrubbing is off after reset.

A scrub step shares the slice's maintenance issue slot with the walk of a
running operation. When both a scrub step and a walk step are ready, they take
turns, so a walk step waits behind at most one scrub step and every operation
completes at any INTERVAL. During a walk the scrubber can therefore fall behind
its interval, down to one step in two issue slots at INTERVAL 1. One step can
wait for the issue slot while the next one is already due, and a step that
comes due while both wait is not counted again. After such a wait up to three
steps of a slice can therefore come within INTERVAL cycles, and any four steps
of a slice span at least INTERVAL cycles. Steps of a slice whose issue slot is
free come exactly INTERVAL cycles apart.


Errors
======

Tags are protected by SECDED per way, data by (72,64) SECDED per 8-byte word,
and the replacement state by parity per set.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Outcome
   * - Tag correctable
     - Corrected and written back. The request proceeds normally. Logged.
   * - Tag uncorrectable
     - The way is lost: it matches nothing, is never a candidate and is not an
       adoption candidate. Every demand miss in that set is answered SLVERR,
       and a write so answered is dropped, until set/way invalidate or
       clean-invalidate, invalidate all or flush all clears the way. Prefetches
       into the set are dropped, except that one whose partition has no token
       waits for the next token first (see Issue). Hits on other ways of the
       set are normal.
       Logged with set and way. Error interrupt.
   * - Data correctable
     - Corrected data returned with OKAY, the row is written back corrected.
       Logged.
   * - Data uncorrectable on a read
     - The line is poisoned. The read gets SLVERR. Logged each time.
   * - Replacement state parity
     - The set's RRPV are all set to 3 and its accessed and prefetched bits
       cleared before the request uses them. Logged as correctable.
   * - Fill answered SLVERR or DECERR
     - Every request merged on that miss fails with the memory's response and
       merged writes are dropped. The allocated way is left invalid. Logged.
   * - Memory write answered SLVERR or DECERR
     - Logged. Error interrupt. The write is not retried.
   * - Poisoned dirty victim
     - Written back as read, with all 64 strobes. Logged, and the line address
       is pushed to the poisoned-address queue.
   * - Poisoned clean victim
     - Dropped, since memory holds good data. The next read of the line returns
       memory data with OKAY.
   * - Misrouted burst
     - DECERR, not cached (see AXI slave). Not logged, sets
       INT_STATUS.MISROUTE.

Poison
------

Poison is held in the data array. A word that decoded as uncorrectable is always
written back with a reserved check pattern that decodes as uncorrectable, so
poison never depends on the tag. A line is poisoned when any of its words is.
Reads of a poisoned line get SLVERR on every beat of the line request. A
full-line write clears the poison. A partial write keeps it, even in words it
overwrites completely, and its B is OKAY. Clean, clean-invalidate and flush
write a poisoned dirty line back as read and push its address, exactly as an
eviction does. In such a write-back the bytes of the poisoned words are the
stored bits without correction and are not specified. The other words are
exact.

A line that a miss takes back from the write-back buffer keeps the poison of
its words, so the reads answered from that fill get SLVERR. The cancelled entry
logs no POISON_WB. The line is logged and its address pushed when it is written
back later.

A poisoned clean line is evicted without a read, so its poison is detected only
by a demand read, a partial write or the scrubber, and it is logged when
detected. A retained poisoned line is never evicted and stays poisoned until
maintenance removes it or a full-line write clears it.

Error log and poisoned-address queue
------------------------------------

Each slice counts correctable and uncorrectable events in ERR_COUNT and captures
the first event after ERR_INFO.VALID was cleared in ERR_INFO and ERR_ADDR.
Errors found together are reported as one record (every bad way of one tag row,
or the events a data bank gathered while its previous record waited), which
ERR_COUNT counts as all its events and ERR_INFO captures as one. A record that
arrives while VALID is set, or a second record in the capturing cycle, sets
ERR_INFO.OVERFLOW. When several events arrive in one cycle, the one
with the highest type code is captured. TYPE, WAY, SET and ERR_ADDR keep the
last captured event until the next capture.

====  ===============  ======  ===================================================
Code  Event            Class   Captured location
====  ===============  ======  ===================================================
0     TAG_CE           CE      Set and way
1     TAG_UE           UE      Set and way
2     DATA_CE          CE      Set, way and line address
3     DATA_UE          UE      Set, way and line address
4     POISON_WB        UE      Line address of the poisoned dirty line
5     MEM_WRITE        UE      Line address of the write
6     RSTATE           CE      Set
7     FILL             UE      Line address of the read
====  ===============  ======  ===================================================

A victim read that finds a dirty line poisoned logs POISON_WB only. Fields that
do not apply to an event read as 0.

The poisoned-address queue of each slice holds 8 line addresses. A push into a
full queue is lost and sets PQ_STATUS.OVERFLOW. Reading PQ_POP returns the
oldest entry and removes it.


Registers
=========

The APB port has zero wait states. Every transfer completes with PREADY high in
its first access cycle, except while the block is in reset (see Reset). A read
returns the register's value in the setup cycle of its transfer, and its side
effects (PQ_POP) take place in the access cycle. In every read whose setup
cycle follows the access cycle of an accepted MAINT_CMD write, MAINT_STATUS
reads DONE = 0 until the operation is done and WB_ERR = 0 until one of its
memory writes fails. In every read whose setup cycle follows the access cycle
of an LFSR_SEED write, LFSR_STATE returns the seeds until the LFSRs step. Byte
lanes whose PSTRB bit is 0 are not written. A write to a command or W1C
register acts on the bytes written. Bits 1:0 of PADDR are ignored.

An access to an unmapped address reads 0, writes nothing and is answered
PSLVERR. Every address that no table lists, inside a window or outside, is
unmapped. Writes to read-only registers and read-only fields are ignored without
an error. Reserved bits read 0. The address space is:

=================  ==========================================================
Address            Window
=================  ==========================================================
0x0000 - 0x0FFF    Global registers
0x1000 + p*0x100   Partition p, for p < PARTS
0x8000 + s*0x1000  Slice s, for s < SLICES
=================  ==========================================================

Access types: RO read only, RW read-write, W1C write 1 to clear, WO write only
(reads 0), RC read with side effect.

Global registers
----------------

======  =============  =======  ======  ==========  ========================================================
Offset  Register       Bits     Access  Reset       Field
======  =============  =======  ======  ==========  ========================================================
0x000   ID             [31:0]   RO      0x464C0100  Block identifier and version 1.0
0x004   BUILD0         [7:0]    RO      build       SLICES
0x004                  [15:8]   RO      build       WAYS
0x004                  [23:16]  RO      build       PARTS
0x004                  [31:24]  RO      build       SET_W
0x008   BUILD1         [7:0]    RO      build       MSHRS
0x008                  [15:8]   RO      build       MSHR_RSV
0x008                  [23:16]  RO      build       WBBS
0x008                  [31:24]  RO      build       PA_W
0x00C   BUILD2         [7:0]    RO      build       Prefetch streams
0x00C                  [15:8]   RO      build       MWRS
0x00C                  [23:16]  RO      build       Targets per MSHR
0x00C                  [31:24]  RO      build       Read reorder entries
0x010   CTRL           [0]      WO      0           STAT_CLEAR: writing 1 clears the statistics counters and
                                                    ERR_COUNT of every slice
0x014   STATUS         [0]      RO      0           INIT_DONE: tag initialization has finished in every
                                                    slice
0x020   MAINT_CMD      [3:0]    RW      0           OP, a write starts the operation
0x020                  [7:4]    RW      0           PART
0x020                  [11:8]   RW      0           WAY
0x020                  [27:16]  RW      0           SET
0x024   MAINT_ADDR_LO  [31:6]   RW      0           BASE bits 31:6
0x028   MAINT_ADDR_HI  [15:0]   RW      0           BASE bits 47:32 (bits at or above PA_W are ignored)
0x02C   MAINT_SIZE     [31:0]   RW      0           SIZE in bytes
0x030   MAINT_STATUS   [0]      RO      1           DONE: no operation running
0x030                  [1]      RO      0           WB_ERR: a memory write got an error B while the last
                                                    operation ran
0x040   INT_STATUS     [0]      W1C     0           CE: a correctable error was logged
0x040                  [1]      W1C     0           UE: an uncorrectable tag or data error or a poisoned
                                                    write-back was logged
0x040                  [2]      W1C     0           FILL_ERR: a memory read returned an error
0x040                  [3]      W1C     0           WRITE_ERR: a memory write returned an error
0x040                  [4]      W1C     0           POISON: an address was pushed to a poisoned-address
                                                    queue
0x040                  [5]      W1C     0           MAINT_DONE: MAINT_STATUS.DONE rose
0x040                  [6]      W1C     0           MISROUTE: a misrouted burst was answered DECERR
0x044   INT_ENABLE     [6:0]    RW      0x0A        One enable per INT_STATUS bit, UE and WRITE_ERR enabled
0x050   SCRUB          [23:0]   RW      0           INTERVAL in cycles between scrub steps, 0 turns the
                                                    scrubber off
0x054   DRAIN          [4:0]    RW      12          HIGH: write-back buffer entries at which writes go ahead
                                                    of reads
0x054                  [12:8]   RW      4           LOW: entries at which that drain stops
0x058   LFSR_SEED      [15:0]   RW      0xACE1      SEED0, loaded into the pipe-0 LFSR of every slice on
                                                    reset and on write
0x058                  [31:16]  RW      0x1D2B      SEED1, the same for pipe 1
======  =============  =======  ======  ==========  ========================================================

BUILD0, BUILD1 and BUILD2 read 0x0B101008, 0x30101060 and 0x80082020 in the
large build, 0x0A040802, 0x30100418 and 0x80082020 in the small build, and
0x02020201, 0x10020104 and 0x04020202 in the formal build.

A MAINT_CMD write while tag initialization runs is accepted and the operation
starts when initialization has finished. MAINT_CMD reads back the last value
written, including a refused write's.

The drain watermarks only change timing. Reads of LFSR_SEED return the seeds
written, not the LFSR states (see LFSR_STATE).

Interrupts
----------

Every INT_STATUS bit is set by an event in any slice and stays set until
cleared by writing 1. ``irq_maint`` is INT_STATUS.MAINT_DONE AND its enable.
``irq_error`` is the OR of every other INT_STATUS bit ANDed with its enable.
Both outputs are registered and are low during reset.

Partition registers
-------------------

Partition ``p`` has its registers at 0x1000 + p*0x100. Partition windows of
``p >= PARTS`` are unmapped.

======  =========  =======  ======  ===========  ========================================================
Offset  Register   Bits     Access  Reset        Field
======  =========  =======  ======  ===========  ========================================================
0x00    WAYS       [15:0]   RW      all ways     Way mask, bit w for way w. Bits at or above WAYS read 0.
0x04    MSHR_MAX   [6:0]    RW      MSHRS        Miss quota, 0 acts as 1, above MSHRS acts as MSHRS
0x08    PF_TOKENS  [7:0]    RW      64           N, tokens per window, 0 stops prefetch for the partition
0x08               [31:16]  RW      64           P, window length in cycles, 0 acts as 1
0x0C    RETAIN     [1:0]    RW      0            QUOTA, retained lines per set, 3 acts as 2
0x0C               [5:4]    RW      0            MODE: 0 first, 1 half, 2 quarter, 3 as quarter
0x10    PF         [1:0]    RW      0            POLICY: 0 reuse, 1 fixed, 2 accuracy, 3 as fixed
0x10               [6:4]    RW      3            LEVEL: fixed level, and start level of the other
                                                 policies. 6 and 7 act as 5
0x10               [8]      RW      0            NEAR: prefetch fills insert at RRPV 2 when 1, at RRPV 3
                                                 when 0
0x14    PF_REUSE   [15:0]   RW      2048         INTERVAL, replacements per interval, floor 64 * PARTS
0x14               [22:16]  RW      25           DROP, percent, above 100 acts as 100
0x14               [30:24]  RW      5            PHASE, percent, above 100 acts as 100
0x18    PF_ACC     [6:0]    RW      80           THRESHOLD, percent, above 100 acts as 100
0x1C    WB_MAX     [5:0]    RW      WBBS + MWRS  Write-back quota, 0 acts as 1
0x20    ENTRIES    [7:0]    RW      reorder      READS, read reorder-buffer entries, 0 acts as 1
                                    entries
0x20               [21:16]  RW      write-data   WRITES, write-data slots, 0 acts as 1
                                    entries
======  =========  =======  ======  ===========  ========================================================

The reset values make the cache usable without any register write: every
partition may allocate in every way, hold every MSHR and every write-back, and
prefetch at full rate under the reuse policy from level 3, and nothing is
retained. WAYS resets to 0xFFFF, 0x00FF and 0x0003, MSHR_MAX to 96, 24 and 4,
WB_MAX to 48, 48 and 4, and ENTRIES to 0x00200080, 0x00200080 and 0x00040004 in
the large, small and formal builds. The reset value of ENTRIES gives the read
reorder entries and write-data buffer entries of the build, which software needs
to keep the sums of Slave entries.

Slice registers
---------------

Slice ``s`` has its registers at 0x8000 + s*0x1000. Slice windows of
``s >= SLICES`` are unmapped.

======  ============  =======  ======  ======  ========================================================
Offset  Register      Bits     Access  Reset   Field
======  ============  =======  ======  ======  ========================================================
0x000   SLICE_STATUS  [0]      RO      0       INIT_DONE of this slice
0x000                 [1]      RO      0       MAINT_BUSY: this slice has not finished the running
                                               operation
0x010   ERR_COUNT     [15:0]   RO      0       CE, correctable events, saturating
0x010                 [31:16]  RO      0       UE, uncorrectable events, saturating
0x014   ERR_INFO      [0]      W1C     0       VALID: an event is captured
0x014                 [1]      W1C     0       OVERFLOW: a further event was not captured
0x014                 [6:4]    RO      0       TYPE, code from the event table
0x014                 [11:8]   RO      0       WAY
0x014                 [27:16]  RO      0       SET
0x018   ERR_ADDR_LO   [31:6]   RO      0       Line address bits 31:6
0x01C   ERR_ADDR_HI   [15:0]   RO      0       Line address bits 47:32
0x020   PQ_HEAD_HI    [15:0]   RO      0       Address bits 47:32 of the oldest queue entry
0x020                 [31]     RO      0       VALID: the queue is not empty
0x024   PQ_POP        [0]      RC      0       VALID: an entry was returned
0x024                 [31:6]   RC      0       Address bits 31:6 of the oldest entry. The read removes
                                               the entry.
0x028   PQ_STATUS     [3:0]    RO      0       COUNT, entries in the queue
0x028                 [8]      W1C     0       OVERFLOW: a push was lost
0x030   LFSR_STATE    [15:0]   RO      0xACE1  Current pipe-0 LFSR
0x030                 [31:16]  RO      0x1D2B  Current pipe-1 LFSR
======  ============  =======  ======  ======  ========================================================

To read a queue entry, software reads PQ_HEAD_HI and then PQ_POP. A read of
PQ_POP on an empty queue returns 0 and removes nothing.

Each partition ``p`` has a block of counters at 0x400 + p*0x40 within the slice
window, for ``p < PARTS``. The statistics counters (the first five) are 32-bit,
wrap at 2^32 and are cleared by CTRL.STAT_CLEAR.

======  ============  =======  ======  =====  ========================================================
Offset  Register      Bits     Access  Reset  Counts, for partition p in this slice
======  ============  =======  ======  =====  ========================================================
0x00    HIT           [31:0]   RO      0      Demand line requests of p that hit
0x04    MISS          [31:0]   RO      0      Demand line requests of p that missed, allocating or not
0x08    PF_ISSUED     [31:0]   RO      0      Prefetch allocations owned by p
0x0C    PF_USED       [31:0]   RO      0      Demand hits that cleared the prefetched bit of a line
                                              owned by p
0x10    EVICT_UNUSED  [31:0]   RO      0      Lines owned by p evicted by an allocation with the
                                              prefetched bit set
0x14    OCCUPANCY     [15:0]   RO      0      Valid lines owned by p (see Partitions)
0x18    THR_LEVEL     [2:0]    RO      3      Current level (reset value is PF.LEVEL)
0x18                  [31:16]  RO      0      Interval closes since reset, wrapping
0x1C    THR_AVG       [15:0]   RO      0      ``prev``, the average of the last computation
0x1C                  [31:16]  RO      0      ``max``
0x20    THR_RAW       [15:0]   RO      0      ``raw`` of the last computation
0x24    THR_CNT0      [15:0]   RO      0      Interval replacements so far
0x24                  [31:16]  RO      0      Interval hits so far
0x28    THR_CNT1      [15:0]   RO      0      Interval touched evictions so far
0x2C    THR_CNT2      [15:0]   RO      0      Interval issued prefetches so far
0x2C                  [31:16]  RO      0      Interval used prefetches so far
======  ============  =======  ======  =====  ========================================================

A demand line request counts once, at the commit that is not refused. Requests
that never reach the cache (misrouted and unsupported bursts) count nowhere. A
miss answered SLVERR because of a lost way counts as a miss.


Reset
=====

``rst_n`` is asserted asynchronously and its release is synchronized to ``clk``
in two stages. While the block is in reset every output is 0, except the
constant outputs of the memory port, which keep their values, and its address,
ID, data and strobe outputs, which are not specified while their valid is low.
Reset clears every
queue, MSHR, buffer, counter and throttle state, returns every register to its
reset value and makes every line invalid. Cached data is discarded, dirty lines included. Transactions in flight
on either AXI port are abandoned, so the masters and the memory network must be
reset with the block and must not deliver responses from before the reset.

After release the slices initialize their tag and replacement-state arrays. No
AXI slave port accepts a transfer (AWREADY, WREADY and ARREADY stay low) until
the slice's initialization has finished, and then ARREADY and AWREADY may rise
at once. Initialization finishes at most ``SETS / 2 + 16`` cycles after
``rst_n`` rises: 1040 cycles in the large build, 528 in the small build and 18 in
the formal build. STATUS.INIT_DONE and SLICE_STATUS.INIT_DONE show it.

The APB port accepts a transfer from the first cycle after ``rst_n`` rises. A
transfer that starts while the synchronized reset is still asserted is extended
with PREADY low until the block has left reset, at most 3 cycles after
``rst_n`` rises. Registers can be written during tag initialization.

No behaviour depends on initial values. The data arrays are never initialized,
and a line becomes readable only after it has been filled or fully written.


Reference model
===============

The model keeps a flat memory image and, per slice and set, the exact line state
of every way, the two LFSRs per slice and the throttle state of every
partition. Given the commit order, every outcome in this document is exact:
hit or miss, victim, aging, insertion, adoption and LFSR sequence, counters,
occupancy, level per interval, returned data and the final memory image.

The commit order itself is free within the ordering rules, so the testbench
takes it from the commit monitor, a simulation-only observation of the commit
stage of every tag pipe. For each commit the monitor gives the cycle, slice,
pipe, source (read, write, prefetch, maintenance, fill-side update), outcome,
line address, partition, way, the victim's valid, line address, owner and dirty
state, whether the line was adopted, the set, and the busy ways of the set that
the decision saw. For a set/way maintenance step the line address is that of the
line in the way when it is valid, and otherwise carries no meaning (the set
field identifies the step). The outcomes are:

============  ===================================================================
Outcome       Meaning
============  ===================================================================
HIT           Demand hit on a line whose data is present
MERGE         Demand request joined a miss in flight. It is a hit when the line
              is in the tags and a miss when it joined a no-allocate read.
ALLOC         Miss or prefetch allocated the way and started a fill
FULLWRITE     Full-line write miss allocated the way without a fill
NOALLOC       Miss with no candidate way
ERROR         Miss answered SLVERR at commit (lost way in the set)
REFUSE        Refused, no state changed
DROP          Prefetch dropped
MAINT         Maintenance step performed
============  ===================================================================

The model recomputes every field except the cycle and compares. It takes
nothing from the monitor but the order, the busy ways, the kind of each
maintenance step (a step of the running command or a scrub step, with the way
whose data row a scrub step checks) and, for the rules timed from an APB
transfer, the cycle. The window of a range operation against prefetches is
checked by its own test and a bound checker, not by the model. The model checks that
a reported busy way was allocated by a miss whose fill it has not yet seen
completed, and that every way with a fill not yet returned from memory is
reported busy. The throttle
monitor reports, at each computation, the partition, the new level, ``raw``,
``avg``, ``max`` and whether it was a phase change.

Free outcomes, which the model must accept in any allowed form:

* the commit order of requests not ordered by Ordering and hazards,
* the R interleaving of different IDs and the B order of different IDs,
* probe timing against demand, and so which demand requests find a prefetch,
* when a way stops being busy after its fill returned,
* the cycle of a level change within its bound,
* whether a dirty line reaches memory by its own write-back or only later,
  after a miss took it over from the write-back buffer,
* the order of memory transactions to different lines.


Performance
===========

The targets are fixed by the requirements. Cycles are ``clk`` cycles at the
target of 450 MHz.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Measure
     - Target
   * - Hit throughput, random all-hit reads, no backpressure
     - At least 0.95 line requests per cycle per slice
   * - Read hit latency, AR handshake to first RVALID
     - At most 10 cycles
   * - Random demand misses, memory latency 100 cycles, one line per cycle
       accepted: read misses of random lines with clean or invalid victims,
       prefetch off (PF fixed at level 0)
     - At least 0.75 lines per cycle per slice
   * - Sequential stream at level 5, same memory
     - At least 0.85 lines per cycle per slice
   * - Isolation: B's working set fits its ways, A streams at level 5 in
       disjoint ways. A sends the reads of its stream back to back within its
       ENTRIES, with IDs of its own. Latency is counted as for the hit latency
     - B keeps at least 98% of its solo hit rate and its mean read latency
       rises at most 15%

One slice moves 512 bits per cycle on each channel, 28.8 GB/s at 450 MHz.
