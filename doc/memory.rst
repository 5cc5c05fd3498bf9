Memory side
===========

The memory side (``lvf_fetch_mem``) answers the IFU's window requests with
34-byte windows. It translates in a 48-entry ITLB (``lvf_itlb``), checks 16
PMP entries (``lvf_pmp``) and reads a 64 KiB cache (``lvf_icache``). Misses go
through four MSHRs (``lvf_icache_mshr``) to the AXI4 read master
(``lvf_axi_read``), and a prefetcher (``lvf_prefetch``) reads ahead.

====================== ==================================================================
Port                   Meaning
====================== ==================================================================
``init_done`` (out)    tag clear walk done
``cfg``                ``cfg.prefetch`` and ``cfg.uop_cache``
``be_redirect``        ``valid``, ``fence_i``, ``sfence`` and ``ctx``
``ifu``                ``lvf_fetch_mem_if.mem``
``pf_req_*``           FTQ prefetch request, ``pf_req_ready`` out
``events`` (out)       see the interface specification, Event bundles
====================== ==================================================================

Window requests
---------------

A request carries the FTQ pointer ``req_ptr``, the 2-byte aligned 50-bit
``req_vaddr`` and ``req_lookup``. Its window is the 34 bytes from
``req_vaddr``, in its line (line 0) and, when bit 5 is set, the next line
(line 1), which the second ITLB port translates.

Requests not killed are answered once, in order, with at most four unanswered,
and a waiting response is held unless killed. Each request must be younger
than every unanswered one not killed.

====== ====== ================================================================================
Stage  Cycle  Work
====== ====== ================================================================================
F0     t      Request accepted.
F1     t+1    Tag, data, parity and valid read for both lines, ITLB match on both pages.
F2     t+2    Tag compare, parity check, way select, PMP check, window rotation,
              ``resp_valid`` on a hit.
====== ====== ================================================================================

The oldest unanswered request whose lines hit or have exceptions is answered
combinationally at t+2. ``resp_data`` holds the byte at ``resp_vaddr`` in bits
7:0. ``resp_global`` is the G bit of the ITLB entry of the window start, 0
without translation.

``req_ready`` is low until ``init_done``, while four requests are held, while
a request replays, and while the request in F1 cannot read the arrays because
a fill owns them in that cycle or F2 holds the oldest request with
``resp_ready`` low. Requests that a kill of the cycle removes do not
count, so ``req_ready`` depends on ``resp_ready`` and the kill ports of its
cycle, and those must not depend on ``req_ready``.

Misses and replay
~~~~~~~~~~~~~~~~~

A request that cannot be answered at F2 waits in the queue. Unless it is
parked, its cache misses take or join MSHRs at once and an ITLB miss starts
the demand walk when free, also for younger requests behind it. Once every
fill and walk of the oldest waiting request has finished, it replays through
F1 and F2 ahead of new requests, followed by the others in order. One that
still misses waits again.

A miss found at F2 (t+2) takes an MSHR, ``axi_arvalid`` rises at t+4 when the
AR register is free, the fill is written the cycle after the second beat (b+1),
and the request is answered at b+4 at the earliest, or a cycle after the
request ahead of it when that is later. One that ``resp_ready`` held in F2
during a fill takes no MSHR when it leaves, and replays.

Lookup verdict
~~~~~~~~~~~~~~

``req_lookup`` (``cfg.uop_cache`` of the request's cycle) marks a block that
the micro-op cache also looks up. It reports one-cycle pulses:
``uop_miss_valid`` and ``uop_miss_ptr`` from the cycle after U1 compared the
tags while U1 holds the block, and ``uop_valid``, ``uop_ptr`` and ``uop_hit``
(the block enters F5 from U3) when U3 decides. A report covers only live
requests accepted before its cycle. A marked request is pending until its
first report or a cycle with ``cfg.uop_cache`` 0.

============================ ======================================================================
Request                      Outcome
============================ ======================================================================
pending, complete at F2      answered
pending, needs fill or walk  parked: it waits and takes no MSHR, walk, replacement touch or event.
                             A miss report in that cycle decides it at once.
parked, then missed          replays when otherwise ready, even ahead of older waiting requests
served (``uop_hit`` 1)       never answered. In the queue it leaves from the head at once, freeing
                             its entry for that cycle's room check. In F2 it leaves without
                             ``resp_valid`` or acting on its lookup.
============================ ======================================================================

Kills
~~~~~

``kill_valid`` removes the requests younger than ``kill_ptr`` and ``kill_all``
every request, of those accepted before the kill cycle. A request that leaves
F2 in the kill cycle still touches, invalidates parity errors, takes or joins
MSHRs and starts the demand walk, unless ``resp_ready`` holds it there. One
killed in F1 or in the queue does none of this. Reads and walks of killed
requests complete and install, but their walker faults are dropped.

Exceptions
~~~~~~~~~~

Each line reports in ``resp_exc_valid`` and ``resp_exc_cause`` the first of:

======================================================================== ======
Condition                                                                Cause
======================================================================== ======
bare or machine mode, address bits 49:48 not zero                        1
Sv39, bits 49:38 not all equal, or Sv48, bits 49:47                      12
walker page fault, or the leaf fails the X or U check                    12
walker access fault                                                      1
PMP denies execution                                                     1
AXI SLVERR or DECERR on either beat                                      1
======================================================================== ======

When line 0 has an exception, line 1 is not looked up and takes line 0's cause
if the window crosses (``resp_exc_valid[1]`` is 0 otherwise). The bytes of a
line with an exception are undefined.

ITLB
----

The 48 fully associative entries hold VPN, level, ASID, G, mode (Sv39 or
Sv48), PPN, U and X. Machine and bare mode use the low 48 address bits
untranslated. An entry matches when it is valid, has the current mode, is
global or has the current ASID, and its VPN equals the lookup's in the bits
its level keeps: 35:0 for level 0 (4 KiB), 35:9 for level 1 (2 MiB), 35:18 for
level 2 (1 GiB) and 35:27 for level 3 (512 GiB). A superpage takes the low PPN
bits from the virtual address.

A fetch needs X, and U set in user mode or clear in supervisor mode, else it
faults. ``be_redirect.ctx`` (privilege, ``satp`` and PMP) is loaded on
``be_redirect.valid`` and applies to the request accepted in that cycle.
Replacement takes an invalid entry, else the pseudo-LRU victim, touched by
each fill and, one cycle late, by each line 0 hit of a demand lookup, never by
the prefetch port.

Walks
~~~~~

Walk requests and responses follow the interface specification, Page walker.
The demand walk (ID 0) goes before the prefetch walk (ID 1) and carries the
context of the request that made it. It starts at F2 for the first missing
line of a request, and line 1 is looked up only once line 0 is translated
without an exception. A request that finds it busy looks up again after it. A
response overwrites an entry of its mode that maps the page globally or under
its ASID. A fault is not entered and stays with the requesting line until that
request is answered or killed. Requests waiting on a dropped demand response
walk again.

sfence.vma
~~~~~~~~~~

``be_redirect.sfence`` acts at the end of the redirect cycle and marks both
walks stale. With neither ``addr_valid`` nor ``asid_valid`` it invalidates
every entry. ``asid_valid`` limits it to non-global entries of that ASID, and
``addr_valid`` to entries whose page holds the address (bits 47:12 equal the
VPN in the bits the level keeps), global ones included when no ASID is given.

PMP
---

The PMP follows the privileged architecture with a 64-byte granule and checks
each line at F2, before any AXI read. TOR bounds ignore ``pmpaddr`` bits 3:0,
NA4 covers the granule of ``pmpaddr[i] * 4``, and NAPOT takes bits 2:0 as ones
(at least 64 bytes). The lowest-numbered matching entry decides, and binds
machine mode only when locked. The decoded bounds load in time for the request
of the redirect cycle.

Instruction cache
-----------------

The cache has 4 ways of 256 sets of 64-byte lines, indexed by virtual address
bits 13:6 and tagged by physical bits 47:12, so a physical line can sit in two
sets.

============ ======================================================== ======
Array        Organization                                             Kind
============ ======================================================== ======
data         2 banks (address bit 5) x 4 ways, 256 x 256 bits         SRAM
data parity  one even bit per 64 data bits                            flops
tags         2 banks (address bit 6) x 4 ways, 128 x 37 bits with     SRAM
             even parity
valid        256 x 4 bits                                             flops
replacement  256 x 3 bits, tree pseudo-LRU                            flops
============ ======================================================== ======

Every lookup that leaves F2 touches its hit way. Its touches and parity
invalidations are written in the next cycle, and an F1 read then already sees
them. A fill writes the data, tag, parity and valid bit of one way in one
cycle, into the lowest invalid way, else the pseudo-LRU victim, chosen from
the state before the previous lookup's updates, and its own touch lands after
them.

The set, tag word, data and data parity of a line are registered with its
second beat, in one copy for each tag and data array, so that in the fill
cycle every array's write port is driven from its own flip-flops, which layout
can place next to it. This relies on every fill being written in the cycle
right after its second beat, which the MSHR proof (``make formal-mshr``)
checks.

Parity
~~~~~~

At F2 the tag of every valid way of a needed line is checked, and the hit
way's data in the chunks read. A way with an error is invalidated, and the
line is a miss unless another way hits with a good tag. The checks act when
the request leaves F2, killed or not.

A lookup makes one ``events.parity_error`` pulse, in the cycle after it leaves
F2, when a way it drops is still valid at the start of that cycle. A way that
a fill rewrote in the lookup's F2 cycle is not dropped, but a fill or
``fence.i`` in the next cycle does not cancel the pulse. A later lookup of an
already dropped way makes no pulse. Prefetch probes check no parity.

fence.i
~~~~~~~

``be_redirect.fence_i`` clears every valid bit at the end of the redirect
cycle and marks every active MSHR to drop its line, whose read completes
unused. A request from the redirect cycle on never joins a marked MSHR.

MSHRs and AXI
-------------

An MSHR holds the physical line, the set, the fetch's privilege (for
``axi_arprot``), the first 32-byte beat and a state: ``IDLE``, ``ADDR``
(waiting for the AR register), ``SENT`` (ARVALID high), ``DATA`` (waiting for
beats) or ``FILL`` (both beats good, waiting to write). Its number is its AXI
ID.

A line miss joins an MSHR that holds the same physical line and set and is not
marked to drop, else takes the lowest free MSHR (line 0 first) or waits for
one to finish. The AR register takes the ``ADDR`` MSHR allocated first, for
one two-beat burst (see the interface specification, AXI4 read). A beat whose
ID has no MSHR in ``DATA`` is dropped. An error on either beat installs
nothing, the MSHR finishes with the second beat, and each waiting request
takes an access fault for itself alone.

Prefetcher
----------

The prefetcher takes the block at ``pf_ptr`` and prefetches the line of its
start PC, then the next line as a prefetch of its own when start PC bit 5 is
set. A prefetch that finds its line neither cached nor being read takes an
MSHR, whose fill is ordinary. The micro-op cache is not consulted.

A block is dropped at once when its pointer is at most 8 younger than that of
the latest request accepted from the IFU (the difference with wrap flag,
modulo 128, is 8 or less, and that pointer is 0 after reset), or when its
window lies in the last line handled, by virtual line address. That line
starts afresh after a back-end redirect or disable, and a crossing block whose
first line it is prefetches only its second line.

A prefetch spends one cycle in P0 (the FTQ request transfers), one or more in
P1 (ITLB lookup, prefetch walk, tag row and valid read), one in P2 (tag
compare, PMP check) and one or more in P3 (MSHR request).

``pf_req_ready`` is high while ``rst_n``, ``init_done`` and ``cfg.prefetch``
are high and P1 is empty or empties in that cycle with no second line to
follow.

Translation and probe
~~~~~~~~~~~~~~~~~~~~~

P1 looks its prefetch up on the prefetch port with the current context every
cycle:

======================================== ========================================================
Lookup in P1                             Outcome
======================================== ========================================================
exception from the first four rows above skipped
miss, walk free, not walked yet          starts the prefetch walk, waits for it, looks up again
miss, walk busy                          waits for its own walk, else skipped
miss after its own walk                  skipped
hit                                      to P2 when the tags are free and P2 and P3 empty
======================================== ========================================================

The tags are free when F1 holds no request, F2 holds no oldest request, no
fill is written and ``init_done`` is high. The probe sees the invalidations
about to be written, touches no replacement state, the ITLB's included, and
counts as no lookup. A prefetch walk carries the context of its start cycle,
installs nothing on a fault, and is dropped however late it answers once an
``sfence.vma`` made it stale. In P2 the prefetch ends when a valid way holds
the tag with good parity, is skipped when the PMP denies the line, and
otherwise moves to P3.

MSHR reserve
~~~~~~~~~~~~

P3 takes the highest-numbered free MSHR, with the current privilege, only when
more than two are free at the start of the cycle plus one for each line the F2
request can allocate then (a window in line 0 one, a crossing window two).
Before that, in every P3 cycle, it is dropped when an MSHR not marked to drop,
or a line of the F2 request, has its physical line and set, or a fill of it
was written in its P2 cycle. Each MSHR taken makes one ``events.prefetch``
pulse.

Redirects and enable
~~~~~~~~~~~~~~~~~~~~

A back-end redirect empties P1 to P3 at the end of its cycle, with the block
taken from the FTQ then. P3 can still take an MSHR in that cycle, and a
prefetch walk started then stays out. IFU redirects and overrides do not reach
the prefetcher. While ``cfg.prefetch`` is 0 the stages empty every cycle, and
walks and MSHRs already out complete.

Where requests meet
-------------------

A fill delays the F1 read by one cycle. Beats arrive one per cycle, so at most
one MSHR waits to fill at a time. A line miss at F2 in the cycle of that line's
fill replays or takes the access fault, without a second read. A fill of a way whose parity
error a lookup found in that cycle or the one before leaves the way valid with
the new line, and a line filled in a ``fence.i`` cycle is invalid from the
next cycle. A lookup of a page in the cycle of its walker response misses and
walks again.

Reset and initialization
------------------------

Reset clears all control state, and ``req_ready``, ``pf_req_ready`` and
``resp_valid`` are low in reset. The tag arrays are then cleared one row per
cycle for 128 cycles, and ``init_done`` is high from the 129th cycle with
``rst_n`` high.

Limitations
-----------

* A read data beat or walker response that arrives after reset for a request
  made before it is dropped only until an MSHR or walk slot uses its ID again,
  and a later one is taken as the answer to the new request. If your L2 or
  page walker does not reset with the block, it must finish or drop a request
  cut by reset before the block sends a new one on that ID. The MSHR proof
  assumes that the L2 sends no such beat (see the formal proofs' document,
  MSHRs), and no proof covers the walk slots.
* The prefetcher does not consult the micro-op cache, so the lines of a block
  that hits there are still prefetched when it is more than 8 entries ahead
  of the demand fetch.
* Prefetches may hold only two of the four MSHRs (`MSHR reserve`_), the tag
  probe runs only in cycles in which the demand path leaves the tag arrays
  idle (`Translation and probe`_), and prefetches of blocks that an IFU
  redirect or an override removes still read their lines (`Redirects and
  enable`_).
