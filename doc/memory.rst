Memory side
===========

The memory side turns the IFU's window requests into 34-byte windows of
instruction bytes. It translates the window's lines in a 48-entry ITLB,
checks them against 16 PMP entries, and reads them from a 64 KiB instruction
cache. Misses go to the L2 over a 256-bit AXI4 read master through four
MSHRs, and ITLB misses go to the shared page walker. A fetch-directed
prefetcher reads the blocks that the FTQ holds ahead of the IFU and starts
the reads of their lines early. The unit is ``lvf_fetch_mem`` and contains
these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``lvf_fetch_mem``
     - context register, F1 and F2 pipeline registers, answer logic
   * - ``lvf_fetch_rq``
     - request queue, replay order, kills
   * - ``lvf_itlb``
     - 48 entries in flops, two demand lookup ports, one prefetch port,
       walker port, ``sfence.vma``
   * - ``lvf_pmp``
     - 16 entries, decoded bounds in flops, two check ports
   * - ``lvf_icache``
     - tag and data arrays, valid bits, replacement, parity, fills
   * - ``lvf_icache_mshr``
     - four MSHRs with fill buffers, merge and allocation
   * - ``lvf_axi_read``
     - AR channel register and R channel intake
   * - ``lvf_prefetch``
     - prefetch stages P1 to P3, prefetch walk wait

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset, active low.
   * - ``init_done``
     - out
     - The tag clear walk after reset has finished. Stays high until the
       next reset.
   * - ``cfg``
     - in
     - Configuration enables. Only ``cfg.prefetch`` and ``cfg.uop_cache`` are
       used.
   * - ``be_redirect``
     - in
     - The back-end redirect as received at the top-level port. Only
       ``valid``, ``fence_i``, ``sfence`` and ``ctx`` are used.
   * - ``ifu``
     - ``lvf_fetch_mem_if.mem``
     - Window requests, responses and kills.
   * - ``pf_req_valid``, ``pf_req_ready``, ``pf_req_ptr``,
       ``pf_req_start_pc``
     - in, out, in, in
     - The FTQ's prefetch request, the block at ``pf_ptr``.
   * - ``events``
     - out
     - ``lvf_pkg::mem_events_t``, one-cycle pulses for the performance
       counters, with the meanings that the block's interface specification
       gives in Event bundles.
   * - ``ptw_*``
     - out, in
     - Page-walker request and response, as the top-level ports.
   * - ``axi_*``
     - out, in
     - AXI4 read address and data channels, as the top-level ports.

Window requests
---------------

The IFU sends a request with ``req_valid``, the FTQ pointer ``req_ptr``,
the 50-bit virtual address ``req_vaddr`` of the block start and
``req_lookup`` (see Lookup verdict). A request
transfers in a cycle in which ``req_valid`` and ``req_ready`` are both high.
The address must be 2-byte aligned.

The window holds the 34 bytes from ``req_vaddr``. They come from the line
that holds ``req_vaddr`` (line 0) and, when bit 5 of the address is set,
from the next line (line 1). A window crosses a page only when line 0 is the
last line of its page, and line 1 is then translated on the second ITLB
port.

Every request is answered exactly once unless it is killed, and answers come
in request order. At most four requests are accepted and not yet answered.
An answer transfers in a cycle in which ``resp_valid`` and ``resp_ready`` are
both high. While ``resp_ready`` is low, every response field is held
unchanged, unless a kill removes the request.

Requests must come in FTQ order. Each request's pointer must be younger than
the pointer of every request that is still unanswered and not killed, which
holds when the request that follows a ``kill_valid`` is younger than
``kill_ptr``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - F0
     - t
     - Request accepted.
   * - F1
     - t+1
     - Tag, data and parity read for both lines, valid bits read, ITLB match
       on both pages.
   * - F2
     - t+2
     - Tag compare, parity check, way select, PMP check of both lines,
       window rotation. ``resp_valid`` on a hit.

``resp_data`` holds the window with byte 0 (the byte at ``resp_vaddr``) in
bits 7:0. ``resp_global`` is the G bit of the ITLB entry that translated the
page of the window start, and 0 when the fetch is not translated. A request
that hits in both lines, or whose lines are resolved by
exceptions, and that is the oldest unanswered request, is answered in cycle
t+2 from logic that you register at the end of that cycle.

``req_ready`` is low while ``rst_n`` is low, until ``init_done``, while the
request queue holds four requests, while a waiting request is sent through
the pipeline again, and in a cycle in which F1 cannot move on. F1 cannot move
on in a fill cycle and while F2 holds the oldest request with
``resp_ready`` low. Requests that a kill removes in the same cycle do not
count, so a request made in a kill cycle is accepted even when the pipeline
was full. ``req_ready`` therefore depends on ``resp_ready``, ``kill_valid``,
``kill_all`` and ``kill_ptr`` in the same cycle, and you must not make those
depend on ``req_ready``.

Misses and replay
~~~~~~~~~~~~~~~~~

A request that cannot be answered at F2 (a line misses in the cache or in the
ITLB, or an older request is still unanswered) waits in the request queue.
Its misses are sent at once, unless it is parked (see Lookup verdict): a
cache miss takes or joins an MSHR, and an ITLB miss starts the demand walk
when it is free. Younger requests keep flowing
through F1 and F2 behind it, so their misses are sent while the first fill is
in flight, but they are answered only after it.

When every fill and walk that the oldest waiting request needs has finished,
it goes through F1 and F2 again (a replay), followed by the waiting requests
behind it in order. A parked request that has been decided may go first (see
Lookup verdict). A replay has priority over a new request. A request that
still cannot be answered waits again, so a line evicted before the replay
reads it is simply fetched again.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Request accepted
     - t
   * - Miss found at F2, MSHR allocated
     - t+2
   * - ``axi_arvalid`` raised, when the AR register is free
     - t+4
   * - Second beat of the line received
     - b
   * - Fill written, when no lower-numbered MSHR is also waiting to fill
     - b+1
   * - Request answered, at the earliest
     - b+4

A request that waits behind another is answered at the earliest in the cycle
after the one before it. A request held in F2 by ``resp_ready`` while a fill
is written does not allocate MSHRs when it leaves, because the line it missed
may just have been installed. It waits and replays instead.

Lookup verdict
~~~~~~~~~~~~~~

The IFU looks up most blocks in the micro-op cache as well, and sets
``req_lookup`` on the request of each block that it looks up
(``cfg.uop_cache`` of the request's cycle). The micro-op cache reports its
verdicts on two ports, each a one-cycle pulse for one FTQ pointer:

.. list-table::
   :header-rows: 1

   * - Port
     - Cycle
     - Meaning
   * - ``uop_miss_valid``, ``uop_miss_ptr``
     - the cycle after U1 compared the block's tags, and every later cycle
       in which U1 still holds it
     - the block is not in the micro-op cache
   * - ``uop_valid``, ``uop_ptr``, ``uop_hit``
     - the cycle in which U3 decides the block
     - ``uop_hit`` 1: the block enters F5 from U3. 0: it does not

A block that a kill removes in its report's cycle or earlier is not
reported. A report applies only to requests accepted before its cycle, so it
never reaches a new request of the same entry that a redirect starts.

A request with ``req_lookup`` 1 is pending from its acceptance until the
first report for it, or until a cycle in which ``cfg.uop_cache`` is 0, which
decides every pending request for good. A decided request never becomes
pending again.

.. list-table::
   :header-rows: 1

   * - Request
     - Outcome
   * - pending, and complete at F2
     - answered as usual
   * - pending, and a line needs a fill or a walk at F2
     - parked: it waits in the queue, takes no MSHR, starts no walk, touches
       no replacement state and makes no lookup or miss event. A miss report
       for it in the same cycle decides it at once, so it is not parked
   * - parked, then decided without a hit
     - replays as soon as its replay is otherwise ready, even when older
       requests still wait, so that its misses overlap theirs. It is then
       handled as usual
   * - served (a report with ``uop_hit`` 1)
     - never answered. When it is the oldest request and waits in the
       queue, it leaves the queue at once, and the room check counts its
       entry free in that cycle. In F2 it leaves as if answered, without
       ``resp_valid`` and without acting on its lookup

Blocks enter F5 in FTQ order, so every request older than a served one has
been answered or served as well. Served requests therefore leave the queue
from its head in order, and a served request never holds the requests behind
it once it waits there. A report that names no live request (the IFU has
taken the cache path's answer) is ignored.

The prefetcher does not consult the micro-op cache. A block that hits can
still have its lines prefetched when it is more than 8 entries ahead of the
demand fetch, which takes an MSHR but never makes the block wait.

Kills
~~~~~

``kill_valid`` removes every request whose pointer is younger than
``kill_ptr`` (``lvf_pkg::ftq_younger``), and ``kill_all`` removes every
request. Both apply to requests accepted before the kill cycle. A request
accepted in the kill cycle is kept. A killed request is not answered in the
kill cycle or later.

In its own cycle the kill reaches only the response, the valid flags of F1
and F2, and the room check of ``req_ready``. The request queue marks the
killed requests and removes them in the next cycle, which keeps the kill
ports off the queue's state. A request that leaves F2 in the kill cycle
therefore still acts on its lookup like a prefetch of its lines: it touches
the replacement state, invalidates ways with parity errors, takes or joins
MSHRs for its cache misses, so their lines are read and installed, and starts
the demand walk when a line needs one and the walk is free. A request that
``resp_ready`` holds in F2 in the kill cycle does none of this. A request
killed in F1 or while it waits in the queue starts no AXI read or walk and
changes no cache state. Reads and walks that a killed request started
complete normally, and their results are installed. A walker fault for a
killed request is dropped.

Exceptions
~~~~~~~~~~

Each line of a window has its own exception in ``resp_exc_valid`` and
``resp_exc_cause`` (index 0 for line 0, index 1 for line 1). For one line,
the first of these that applies is reported:

.. list-table::
   :header-rows: 1

   * - Priority
     - Condition
     - Cause
   * - 1
     - Bare or machine mode, address bits 49:48 not zero
     - 1
   * - 1
     - Sv39 or Sv48, address not canonical (bits 49:38 not all equal in
       Sv39, bits 49:47 not all equal in Sv48)
     - 12
   * - 2
     - Walker page fault, or the leaf fails the X or U check
     - 12
   * - 2
     - Walker access fault
     - 1
   * - 3
     - PMP denies execution of the line
     - 1
   * - 4
     - AXI SLVERR or DECERR on either beat of the line's read
     - 1

When line 0 has an exception, line 1 is not looked up. If the window crosses
into line 1, ``resp_exc_valid[1]`` is then 1 with the cause of line 0. When
the window does not cross, ``resp_exc_valid[1]`` is 0. The bytes of a line
with an exception are undefined.

ITLB
----

The ITLB has 48 fully associative entries in flops. Each entry holds the
virtual page number, the page level, the ASID, the G bit, the translation
mode (Sv39 or Sv48), the PPN and the U and X bits. It translates only in
supervisor and user mode with ``satp`` mode Sv39 or Sv48. In machine mode
and in bare mode the physical address is the low 48 bits of the virtual
address.

An entry matches a lookup when it is valid, its mode equals the current mode,
it is global or its ASID equals the current ASID, and its virtual page number
equals the lookup's in the bits that its level keeps:

.. list-table::
   :header-rows: 1

   * - Level
     - Page
     - VPN bits compared
     - PPN bits taken from the virtual address
   * - 0
     - 4 KiB
     - 35:0
     - none
   * - 1
     - 2 MiB
     - 35:9
     - 8:0
   * - 2
     - 1 GiB
     - 35:18
     - 17:0
   * - 3
     - 512 GiB
     - 35:27
     - 26:0

A fetch needs X set. A user fetch needs U set and a supervisor fetch needs U
clear. A failed check is a page fault. The ITLB holds only leaves without a
fault, so a walker fault goes to the request that started the walk and is
not entered in the ITLB.

The context (privilege, ``satp`` and PMP registers) is loaded from
``be_redirect.ctx`` when ``be_redirect.valid`` is high and is used from the
next cycle. The request accepted in the redirect cycle does its ITLB lookup
with the new context.

Walks
~~~~~

The ITLB has one demand walk (ID 0) and one prefetch walk (ID 1), each with
at most one outstanding. A request carries the virtual page number, the mode,
and the ASID and root PPN of the context that made it. ``ptw_req_vpn`` is
always address bits 47:12, so in Sv39 its bits 35:27 repeat address bit 38.
When both walks wait to be sent, the demand walk goes first. A response fills
the ITLB with the ASID and mode of its request. If an entry of the same
mode already maps the page, globally or under the request's ASID, that entry
is overwritten, so no two entries match one lookup. Entries of the other
mode are kept.

A response is dropped when its ID has no outstanding walk, when an
``sfence.vma`` arrived after the request was made, and when it arrives in the
same cycle as an ``sfence.vma``. A dropped demand response ends the wait of
the requests behind it, and they walk again.

Demand walks are started at F2 by the first line of a request that misses.
Line 1 is looked up only after line 0 is translated without an exception. A
request that finds the demand walk busy waits for it to finish and then
looks up again. A walker fault is kept by the request that started the walk,
for the line that needed it, until that request is answered or killed.

Replacement takes an invalid entry first, else the pseudo-LRU victim. The
pseudo-LRU state is touched by each fill and, one cycle late, by each line 0
hit of a demand lookup. Lookups on the prefetch port touch nothing.

sfence.vma
~~~~~~~~~~

``be_redirect.sfence`` is applied at the end of the redirect cycle. It
invalidates the matching entries and marks both outstanding walks as stale:

.. list-table::
   :header-rows: 1

   * - ``addr_valid``
     - ``asid_valid``
     - Entries invalidated
   * - 0
     - 0
     - every entry
   * - 0
     - 1
     - non-global entries with that ASID
   * - 1
     - 0
     - entries whose page holds the address, global ones included
   * - 1
     - 1
     - non-global entries with that ASID whose page holds the address

An entry's page holds the address when the address bits 47:12 equal the
entry's virtual page number in the bits that its level keeps.

PMP
---

The PMP checker follows the privileged architecture's rules with a
granularity of 64 bytes, so each line has one result. Both lines of a window
are checked at F2, on cache hits and on misses before any AXI read is made.

.. list-table::
   :header-rows: 1

   * - ``A`` field
     - Region
   * - 0 (OFF)
     - none
   * - 1 (TOR)
     - ``pmpaddr[i-1] <= a < pmpaddr[i]``, with 0 as the lower bound of
       entry 0. Both bounds ignore ``pmpaddr`` bits 3:0.
   * - 2 (NA4)
     - the 64-byte granule that holds ``pmpaddr[i] * 4``
   * - 3 (NAPOT)
     - the naturally aligned region encoded by ``pmpaddr[i]`` with bits 2:0
       taken as ones, at least 64 bytes

The lowest-numbered entry whose region holds the line decides. A machine-mode
fetch is allowed when that entry is unlocked, or when it is locked with X set.
A supervisor or user fetch is allowed when the entry has X set. With no
matching entry, a machine-mode fetch is allowed and a supervisor or user fetch
is denied, because 16 entries are implemented.

The decoded bounds are loaded into flops in the cycle after the context, so
the request accepted in the redirect cycle is checked with the new PMP
registers.

Instruction cache
-----------------

The cache holds 64 KiB in 4 ways of 256 sets with 64-byte lines. It is
virtually indexed (set from address bits 13:6) and physically tagged (tag is
physical address bits 47:12). Index bits 13:12 come from the virtual address,
so a physical line can sit in two sets. Stores never write the cache, and
``fence.i`` invalidates all of it, so copies in two sets always agree.

.. list-table::
   :header-rows: 1

   * - Array
     - Organization
     - Storage
   * - data
     - 2 banks (address bit 5) x 4 ways, 256 x 256 bits each
     - SRAM
   * - data parity
     - 2 banks x 4 ways, 256 x 4 bits each, one even parity bit per 64 bits
     - flops
   * - tags
     - 2 banks (address bit 6) x 4 ways, 128 x 37 bits each (tag and one
       even parity bit)
     - SRAM
   * - valid
     - 256 x 4 bits
     - flops
   * - replacement
     - 256 x 3 bits of tree pseudo-LRU
     - flops

A window reads one 32-byte chunk from each data bank and one set from each
tag bank, so a window that crosses a line looks up both lines in one cycle.
The tag arrays exceed 4,096 bits, so the RAM wrapper builds each of them from
ASAP7 macros. The data parity and valid arrays are under that size and are
flops.

Replacement touches a way when a lookup that leaves F2 hits in it, whether
the request is answered, waits or is killed, and when a fill writes it. The
touches and parity invalidations of a lookup are written in the cycle after
it leaves F2. A lookup that reads F1 in that cycle already sees the
invalidated ways as invalid. A fill takes the lowest invalid way of its set,
or else the pseudo-LRU victim, both from the state at the start of the fill
cycle, before the updates of the previous lookup are written. The fill's own
touch is applied after them.

Parity
~~~~~~

At F2 the tag of every valid way of a needed line is checked, and the data of
the hit way in the chunks that the window reads. A way whose tag has an error
is invalidated. If another way of the line hits without error, the line is
used. Otherwise, or when the hit way's data has an error, that way is
invalidated and the line is treated as a miss, so it is read again from the
L2. The checks take effect when the request leaves F2, also when a kill
removes it in that cycle, and not while ``resp_ready`` holds it.
Two flips in one 64-bit word, or in one tag, are not detected.

The invalidations of a lookup are written in the cycle after it leaves F2,
and the parity event is decided in that cycle. The lookup makes one parity
event when, at the start of that cycle, at least one of the ways it drops is
still valid. ``events.parity_error`` is then high for that one cycle. A way that a fill rewrites in the lookup's F2 cycle is not
dropped (see Fills) and does not count. A fill of the way in the next cycle
keeps the way valid with the new line, but the event is still made, because
the lookup found the error in a valid way. The event does not depend on a
``fence.i`` in the same cycle.

A lookup therefore makes at most one event, however many ways and lines it
drops. A lookup that reads F1 while an earlier lookup of the same way is in
F2 sees the way as valid and finds the error again, but the way is already
invalid when its invalidation is written, so it makes no event. A way
corrupted once thus counts once when a lookup finds it, and not at all if a
fill, a replacement or a ``fence.i`` removes it first. Prefetch probes check
no parity and make no event.

Fills
~~~~~

A fill writes both data banks, the tag, the data parity and the valid bit of
one way in one cycle. The F1 read cannot run in that cycle, so a request in
F1 waits one cycle. At most one fill is written per cycle, and when several
MSHRs hold complete lines the lowest-numbered one goes first. When a lookup
finds a parity error in a way in the fill cycle or in the cycle before, and
the fill writes that way, the way stays valid with the new line, because the
lookup checked the old one.

fence.i
~~~~~~~

``be_redirect.valid`` with ``be_redirect.fence_i`` clears every valid bit at
the end of the redirect cycle. Every active MSHR is marked to drop its line.
Its AXI read completes, and the data is discarded. A request accepted in the
redirect cycle or later never joins a marked MSHR.

MSHRs and AXI
-------------

Each MSHR holds the physical line address, the set, the privilege of the
fetch, a state and a 64-byte fill buffer. Its number is its AXI ID.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - ``IDLE``
     - free
   * - ``ADDR``
     - waiting for the AR register
   * - ``SENT``
     - in the AR register, ARVALID high
   * - ``DATA``
     - AR accepted, waiting for beats
   * - ``FILL``
     - both beats received without error, waiting to be written

A line miss at F2 first looks for an MSHR that holds the same physical line
for the same set and is not marked to drop. It then waits for that fill, or,
when that MSHR finishes in the same cycle, replays at once (or takes the
access fault of a failed read). Otherwise it takes the lowest free MSHR, line
0 before line 1. When no MSHR is free, the request waits until any MSHR
finishes and tries again. Prefetches take MSHRs as the Prefetcher section
describes, and a demand miss joins a prefetch's MSHR like any other.

The AR register takes the MSHR in ``ADDR`` that was allocated first. Each
read is one INCR burst of two 32-byte beats:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``axi_arid``
     - MSHR number
   * - ``axi_araddr``
     - physical line address, bits 5:0 zero
   * - ``axi_arlen``, ``axi_arsize``, ``axi_arburst``
     - 1, 5, 1
   * - ``axi_arcache``
     - 0b1111
   * - ``axi_arprot``
     - 0b101 for a supervisor or machine fetch, 0b100 for a user fetch

``axi_arvalid`` stays high with a stable payload until ``axi_arready``.
``axi_rready`` is high whenever ``rst_n`` is high. The first beat of an ID is
written to bytes 0 to 31 and the second to bytes 32 to 63. Beats of different
IDs may interleave. A beat whose ID has no MSHR in ``DATA`` is accepted and
dropped.

An SLVERR or DECERR on either beat installs nothing. The MSHR finishes with
the second beat, and each waiting request reports an access fault on the
line. A request answered this way keeps the fault only for itself, so a later
fetch of the line reads the L2 again.

Prefetcher
----------

The prefetcher (``lvf_prefetch``) takes the blocks that the FTQ offers at
``pf_ptr`` and prefetches, for each block, the line that holds its start PC,
and the next line too when the block's window crosses into it (start PC bit
5 set).
It translates the address on the ITLB's prefetch port, probes the cache tags
in a cycle in which the demand path leaves them idle, and takes an MSHR when
the line is neither in the cache nor already being read. From then on the
read is an ordinary fill. The line is installed when it arrives, and a demand
miss on the line joins the MSHR and waits for it. The second line of a
crossing block follows the first through P1 to P3 as a prefetch of its own,
with its own translation, and the FTQ's next block is taken only after it
has left P1.

Two kinds of block are taken from the FTQ and dropped at once, without a
lookup:

* a block whose pointer is at most 8 entries younger than the pointer of the
  latest request that the memory side accepted from the IFU (the difference
  of the two pointers, wrap flag included, modulo 128, is 8 or less). The
  demand fetch asks for such a block soon, and its miss then takes one of
  the MSHRs that prefetches leave free, while the prefetches read further
  ahead. That pointer is wrap 0, index 0 after reset.
* a block whose window lies in the last line handled, because that line
  was already prefetched. The last line handled is the last line of the
  block taken just before, and the comparison uses virtual line addresses.
  It starts afresh after a back-end redirect and after the prefetcher is
  disabled. A crossing block whose first line is the last line handled
  prefetches only its second line.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
     - Work
   * - P0
     - 1
     - The FTQ's request transfers (``pf_req_valid`` and ``pf_req_ready``
       high), and the start PC is registered.
   * - P1
     - 1 or more
     - ITLB lookup on the prefetch port, prefetch walk, read of the tag row
       and the valid bits of the line's set.
   * - P2
     - 1
     - Tag compare and PMP check.
   * - P3
     - 1 or more
     - MSHR request, waiting for a free MSHR.

``pf_req_ready`` is high while ``rst_n``, ``init_done`` and ``cfg.prefetch``
are high and P1 is empty or its prefetch leaves P1 in that cycle without a
second line of the same block to follow. While it is
low the FTQ holds ``pf_ptr``, which moves with ``ifu_ptr`` when the fetch
passes it, so the blocks that the fetch has already requested are not
prefetched.

Translation and probe
~~~~~~~~~~~~~~~~~~~~~

In each cycle in which P1 holds a prefetch, the prefetch port of the ITLB
looks up its address with the context of that cycle, under the rules of the
demand ports. The first of these that applies decides:

.. list-table::
   :header-rows: 1

   * - Lookup in P1
     - Outcome
   * - An exception of priority 1 or 2 in the Exceptions table
     - The prefetch is skipped.
   * - Miss, and the prefetch has not walked yet, and the prefetch walk is
       free
     - The prefetch walk (ID 1) is started. The prefetch waits in P1 until
       the walk is free again and then looks up again.
   * - Miss, and the prefetch walk is busy
     - The prefetch waits while the walk was started by this prefetch, and
       is skipped otherwise.
   * - Miss after the prefetch's own walk
     - The prefetch is skipped, because the response was a fault or was
       dropped.
   * - Hit
     - The prefetch moves to P2 when the tag arrays are free in this cycle
       and P2 and P3 are empty. Otherwise it waits in P1 and looks up again
       in the next cycle.

The tag arrays are free in a cycle in which F1 holds no request, F2 holds no
request that is the oldest one (which ``resp_ready`` could hold there, still
reading the tag outputs), no fill is written and ``init_done`` is high, so a
probe never delays or disturbs a demand lookup or a fill. The tags are read
in every free cycle in which P1 holds a prefetch and P2 and P3 are empty,
also when the lookup of that cycle misses, and the read is then unused. The probe reads the tag row of the line's set and the set's valid
bits, with the invalidations that are about to be written already applied,
as an F1 read in the same cycle would see them. It does not touch the
replacement state or the ITLB's replacement state, it checks no parity, and
it is not a lookup for the performance counters.

In P2 the line is in the cache when a valid way of its set holds the line's
physical tag with correct tag parity, and the prefetch then ends. A line
whose only copy has a tag parity error is prefetched again. When the PMP
denies execution of the line in the current context, the prefetch is
skipped. Otherwise it moves to P3.

MSHR reserve
~~~~~~~~~~~~

Prefetches never take the last two free MSHRs, so that the two lines of a
demand window always find theirs. In each cycle in P3 the prefetch takes an
MSHR only when more than two are free at the start of the cycle, plus one for
each line that the request in F2 can allocate in that cycle: none when F2 is
empty, one for a window that stays in line 0, two for one that crosses into
line 1. Otherwise it waits in P3, so that it takes the next MSHR that frees
up. P3 takes the highest-numbered free MSHR, and demand misses take the
lowest. The prefetch's MSHR carries the privilege of the current context for
``axi_arprot``.

In every cycle in P3, before the reserve is checked, the prefetch is dropped
without a read when its line is already on its way:

* an MSHR that is not marked to drop holds the same physical line for the
  same set,
* a line of the request in F2 has the same physical line and set, whether
  or not it misses,
* a fill of the same physical line and set was written in the prefetch's P2
  cycle.

Each MSHR that a prefetch takes makes one ``events.prefetch`` pulse, in the
cycle in which P3 takes it. Every other outcome (a hit in P2, a skip or a
drop) makes none.

Prefetch walks
~~~~~~~~~~~~~~

A prefetch walk follows the rules of Walks. It carries the ASID, mode and
root of the context of the cycle in which it starts, its response fills the
ITLB like a demand response, and a fault installs nothing and is reported to
no request. An ``sfence.vma`` marks an outstanding prefetch walk stale, and
its response is then dropped, however late it arrives. The prefetch that
started the walk then misses again and is skipped, and a later demand fetch
of the page starts a demand walk. A demand walk and a prefetch walk can be
outstanding for the same page. The second response overwrites the entry that
the first one made.

Redirects and enable
~~~~~~~~~~~~~~~~~~~~

The FTQ moves ``pf_ptr`` with the other pointers on back-end redirects, IFU
redirects and overrides. A back-end redirect of any kind (``be_redirect.valid``
high, with or without ``fence_i`` or ``sfence``) also empties P1, P2 and P3
at the end of its cycle, together with the block taken from the FTQ in that
cycle. A prefetch in P3 in the redirect cycle can still take an MSHR in that
cycle, and a prefetch walk started in that cycle stays outstanding. IFU redirects and
overrides do not reach the prefetcher, so a prefetch of a block that they
remove can still read its line.

While ``cfg.prefetch`` is 0, ``pf_req_ready`` is low, the stages are emptied
at the end of every cycle, and P3 makes no request. An outstanding prefetch
walk and the MSHRs that prefetches already hold complete normally. When
``cfg.prefetch`` is set again, the prefetcher takes the block at ``pf_ptr``
from the next cycle on. ``pf_ptr`` then equals ``ifu_ptr`` or lies ahead of
it.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle, or in flight together
     - Outcome
   * - A fill and an F1 read
     - The fill writes and the read waits one cycle.
   * - Several MSHRs with complete lines
     - One fill per cycle, lowest-numbered MSHR first.
   * - Several MSHRs waiting for the AR channel
     - The one allocated first is sent first.
   * - Both lines of a window miss
     - Both take or join MSHRs in the same cycle, line 0 first.
   * - A line miss at F2 and the fill of that line in the same cycle
     - The request replays and hits, or takes the access fault of a failed
       read. No second read is made.
   * - A demand miss and a prefetch of one line
     - One AXI read is made. A demand miss in the prefetch's P3 cycle takes
       the MSHR and the prefetch is dropped. A later demand miss joins the
       prefetch's MSHR.
   * - A prefetch in P2 and the fill of its line
     - The prefetch is dropped.
   * - A prefetch and an F1 read or a fill
     - The demand path keeps the tag arrays and the prefetch waits in P1.
   * - A prefetch walk and an ``sfence.vma``
     - The walk is stale and its response is dropped.
   * - A back-end redirect and prefetches in P1, P2 and P3
     - They are dropped. A prefetch in P3 makes its request in the redirect
       cycle if it can.
   * - A fill of a way in which a lookup finds a parity error in the same
       cycle or in the cycle before
     - The way is valid with the new line.
   * - A fill and ``fence.i``
     - The line is invalid from the next cycle.
   * - A walker response and an ITLB lookup of the same page
     - The lookup misses and walks again. The second response overwrites
       the entry that the first one made.
   * - A walker response and an ``sfence.vma``
     - The response is dropped.
   * - A kill and a valid response of a killed request
     - ``resp_valid`` is low in the kill cycle.
   * - A kill and the F2 lookup of a request that it removes
     - The request is not answered. Its touches, parity invalidations,
       MSHR requests and demand walk are made, unless ``resp_ready`` holds
       it in F2.
   * - A kill and a new request
     - The request is kept.
   * - A redirect and a new request
     - The request uses the new context.

Reset and initialization
------------------------

While ``rst_n`` is low, ``axi_arvalid``, ``axi_rready``, ``ptw_req_valid``,
``req_ready``, ``pf_req_ready`` and ``resp_valid`` are low. Reset clears the valid bits, the
replacement state, the ITLB, the MSHRs, the walks, the request queue and the
prefetch stages, and
loads the context with machine mode, bare translation and every PMP entry off.

After reset the tag arrays are cleared by a walk of 128 cycles, one row of
every tag array per cycle. ``init_done`` is high from the 129th cycle in which
``rst_n`` is high. A read beat or walker response that arrives after reset for a
request made before it is dropped.

Assertions
----------

The bound checkers assert these properties while ``rst_n`` is high:

* ``axi_arvalid`` stays high with a stable payload until ``axi_arready``, and
  the burst fields are constant,
* at most one AXI read is outstanding per ID, and the number of outstanding
  reads equals the number of MSHRs in ``DATA``,
* no two active MSHRs that are not marked to drop hold the same line and set,
  and a prefetch allocation leaves at least two MSHRs free,
* ``ptw_req_valid`` stays high with a stable payload until ``ptw_req_ready``,
  and at most one walk per ID is outstanding,
* responses come in request order, no killed request is answered, and at
  most four requests are outstanding,
* the request queue stays contiguous, a kill removes only its youngest
  requests, and a request marked killed is removed in the next cycle,
* the response is stable while ``resp_valid`` is high and ``resp_ready`` is
  low, unless the request is killed,
* ``req_ready`` is low until ``init_done``,
* at most one ITLB entry matches a lookup, and at most one valid way of a
  line hits without a tag parity error,
* a prefetch allocation leaves two MSHRs free after every allocation of its
  cycle, and never takes an MSHR that a demand miss takes,
* ``pf_req_ready`` is low until ``init_done`` and while ``cfg.prefetch`` is
  0, and the prefetcher makes no MSHR request or walk while it is disabled,
* a prefetch starts the prefetch walk only while it is free and at most
  once, a probe reads the tags only in a free cycle, and each
  ``events.prefetch`` pulse is one MSHR taken by the prefetch in P3,
* each ``events.parity_error`` pulse follows a
  lookup that left F2 with a parity error one cycle earlier,
* a parked or served request takes no MSHR, starts no walk and acts on no
  cache state, a served request is never answered, every live request
  older than a reported hit was served, and only a live request holds a
  pending or served decision.

While ``rst_n`` is low they assert that ``axi_arvalid``, ``axi_rready`` and
``ptw_req_valid`` are low.
