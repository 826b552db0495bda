Memory side: tag cache, write-back buffer and AXI port
======================================================

Each slice reaches its HBM pseudo-channel through ``wbl_l2_mem``. The wrapper
contains three units. The AXI manager (``wbl_axi_mgr``) issues line reads for the
MSHRs and tag-line reads for the tag cache, and it lands every read beat in a fill
buffer. The write-back buffer (``wbl_wbb``) holds evictions, write-arounds, system
write-throughs and tag-line write-backs, drives the AXI write channels and tracks
every write until its response. The tag cache (``wbl_tag_cache``) holds 128 tag lines
of 64 B and answers the pipeline's tag lookups before commit. The lookup stages and
their refusal rules are placed in ``wbl_tag_lookup``, the line states in
``wbl_tag_state``, the two stages of an allocation in ``wbl_tag_alloc`` with its
way choice and the victim slots in ``wbl_tag_victim``, the tag-store stage in
``wbl_tag_store``, the completions and wake pulses in ``wbl_tag_done`` and the fetch
arbiter in ``wbl_tag_fetch``. Tag stores and write-backs run through an op queue kept in its own
module (``wbl_tag_ops``), a flush writes back dirty tag lines through ``wbl_tag_clean``,
and allocations that find their tag line pending wait in a join table
(``wbl_tag_joins``). The ways evicted in the last four cycles are kept in
``wbl_tag_history``. The write-back buffer keeps its write-tracking table, the write
responses and the system sequence counters in ``wbl_wbb_track``, and its per-pool
buffer and tracking counts and the ``m_space_ok`` flags in ``wbl_wbb_space``. All
units run on the slice clock with the synchronous active-low reset.

.. code-block:: text

                     +--------------------------------------------------+
   s_tcl, s_tcu, --->| wbl_tag_cache --- tag-line reads ---+            |
   s_tca             |   |       ^                          |            |
   m_tcl_*, m_tcf <--|   |       +---- tag fills ------+    |            |
                     |   | dirty tag lines             |    v            |
                     |   v                          wbl_axi_mgr          |---> AR
   reserve, push --->| wbl_wbb <--- line check ---- gate, fill buffer    |<--- R
   s_wt_check ------>|   buffer,                       ^       |         |
                     |   write tracking                |       |         |
   s_rd ------------>|---------------------------------+       |         |
   m_fill <----------|-----------------------------------------+         |
                     |   wbl_wbb --- AW, W queues ---------------------- |---> AW, W
                     |           <-- responses ------------------------- |<--- B
                     +--------------------------------------------------+

The AR and R channels belong to the AXI manager and the AW, W and B channels to the
write-back buffer. Both sides use channel-local 37-bit byte addresses, INCR bursts of
one or two 64 B beats and ``AxSIZE`` 6. ``AxCACHE`` is 4'b0011 and ``AxPROT`` is zero.

Ports
-----

Widths follow ``wbl_defs.vh``. Per-tenant buses carry tenant *t* at bits
``[t*W +: W]``. Stage names refer to the slice pipeline (S1 tag read, S2 compare, S3
tag-cache data, S4 commit). S5 is the cycle after S4, in which the tag cache acts on
the commit.

==========================  ======  ====  ==================================================
Signal                      Dir     Bits  Meaning
==========================  ======  ====  ==================================================
``cfg_tag_base``            in      37    Channel-local byte address of the tag carve-out
``cfg_quota``               in      8x7   Maximum MSHRs per tenant, also the limit of its
                                          write-tracking entries
``s_tcl_valid``             in      1     Tag lookup in S1
``s_tcl_local``             in      30    Local line of the lookup
``s_tcl_tenant``            in      3     Tenant of the lookup
``m_tcl_hit``               out     1     Tag line present (S2)
``m_tcl_pending``           out     1     Tag line being fetched (S2)
``m_tcl_alloc_ok``          out     1     Tenant may allocate the tag line now (S2)
``m_tcl_tags``              out     16    The local line's 16 tag bits (S3), valid after a
                                          hit
``m_tcl_wake``              out     8     Retry pulse for an MSHR whose lookup was
                                          refused
``m_tcl_room``              out     8     Room pulse for MSHRs that wait for a tag-line
                                          allocation
``s_tcu_valid``             in      1     Tag store into a present tag line (S4)
``s_tcu_local``             in      30    Local line of the tag store
``s_tcu_sectors``           in      4     Sectors whose tag is set
``s_tcu_tag``               in      4     New allocation tag
``s_tca_valid``             in      1     Allocate the tag line and fetch it (S4)
``s_tca_local``             in      30    Local line whose tag line is allocated
``s_tca_tenant``            in      3     Tenant charged with the allocation
``s_tca_id``                in      7     MSHR waiting for the tag line
``m_tcf_valid``             out     1     Tag line of MSHR ``m_tcf_id`` is present
``m_tcf_id``                out     7     MSHR of the completion
``m_tcf_error``             out     1     The tag-line read failed, the line stays invalid
``s_tag_clean_start``       in      1     Start writing back dirty tag lines (flush)
``s_tag_clean_range``       in      1     Only tag lines numbered first to last
``s_tag_clean_first``       in      25    First tag-line number, ``MAINT_BASE >> 8``
``s_tag_clean_last``        in      25    Last tag-line number, ``MAINT_LIMIT >> 8``
``m_tag_clean_done``        out     1     Pulse once every clean write-back is in the
                                          write-back buffer
``s_wt_check_local``        in      30    Line checked against write tracking (S1)
``m_wt_busy``               out     1     A write of that line is buffered or awaits B (S2)
``m_wbb_space_ok``          out     8     Tenant *t* may reserve one buffer and tracking
                                          entry in this cycle
``s_wbb_reserve_valid``     in      1     Reservation at commit, at most one per cycle
``s_wbb_reserve_tenant``    in      3     Tenant of the reservation
``s_wbb_push_valid``        in      1     Write data, consumes one earlier reservation
``s_wbb_push_tenant``       in      3     Tenant of the push
``s_wbb_push_local``        in      30    Local line of the write
``s_wbb_push_data``         in      1024  Line-positioned data
``s_wbb_push_strb``         in      128   Byte strobes, bit *i* for byte *i* of the line
``s_wbb_push_sys``          in      1     System write-through, kept in tenant order
``s_rd_valid``              in      1     MSHR line read
``s_rd_ready``              out     1     Read accepted
``s_rd_id``                 in      7     MSHR index, used as ARID
``s_rd_local``              in      30    Local line
``s_rd_halves``             in      2     Bit *h* reads 64 B half *h* (01, 10 or 11)
``s_rd_tenant``             in      3     Tenant charged with the fill-buffer line
``m_rd_space_ok``           out     8     Tenant *t* has a fill-buffer line for a new read
``m_fill_valid``            out     1     Fill beat offered
``m_fill_ready``            in      1     Fill beat taken
``m_fill_id``               out     7     MSHR of the beat
``m_fill_half``             out     1     Half of the line carried by the beat
``m_fill_last``             out     1     Final beat of the read
``m_fill_error``            out     1     The beat came back with SLVERR or DECERR
``m_fill_data``             out     512   Beat data, byte *i* of the half at bits 8i+7:8i
``m_tenant_busy``           out     8     Tenant has a reservation, a buffered write or a
                                          write awaiting its response
``m_error_valid``           out     1     One-cycle pulse per failed write response
``m_error_addr``            out     37    ``AWADDR`` of the failed write
``sys_accepted_seq``        out     8x8   System pushes per tenant, modulo 256
``sys_done_seq``            out     8x8   System write responses per tenant, modulo 256
``tc_lookups``              out     32    Tag lookups that were not refused
``tc_hits``                 out     32    Of those, lookups whose tag line was present or
                                          pending
``m_axi_*``                 both          One AXI4 manager port, as at the top level
==========================  ======  ====  ==================================================

Line reads
----------

Read path
~~~~~~~~~

A line read passes through a gate before it is issued on AR. An accepted MSHR read
waits in the fill-buffer line it has taken, marked for issue, and tag-line reads wait
in a queue of two. Each cycle the gate picks, in round robin, either a marked line or
the head of the tag-read queue, and the read moves into the check stage, where its
128 B line is compared with the write-tracking table. The result is registered, and in
the next cycle the issue stage drives ``ARVALID`` from its own register. A read whose
line has a buffered or outstanding write is marked for issue again (or goes back to
the tail of the tag-read queue), so a held read never blocks reads of other lines or
other tenants. The issue stage holds its request while ``ARREADY`` is low, and the
gate stalls behind it.

The gate, the tag-read queue and the check and issue stages are placed in their own
module (``wbl_axi_issue``) inside the AXI manager. The manager keeps the fill buffer,
the slot state, the fill offer and the tag fill queue.

The gate compares against writes that have been pushed. A write committed before a
read of the same line must therefore be pushed no later than the cycle of ``s_rd``.
The read is compared against the push of the same cycle as well as the tracking
table.

==============  ======================  ================================
Read            ARID                    Address and length
==============  ======================  ================================
MSHR line read  ``{1'b0, s_rd_id}``     ``{local, 7'b0}``, ``ARLEN`` 1 for
                                        both halves; ``{local, h, 6'b0}``
                                        and ``ARLEN`` 0 for half *h*
Tag-line read   ``{1'b1, line index}``  Tag-line address, ``ARLEN`` 0
==============  ======================  ================================

Every read ID has at most one burst outstanding, because an MSHR has one read at a
time and a tag-cache line one fetch at a time.

Fill buffer
~~~~~~~~~~~

``RREADY`` is high in every cycle after reset. A read owns a line of the fill buffer
from the cycle it is accepted on ``s_rd`` until its last beat is taken on ``m_fill``,
so every R beat has a place to land whatever the pipeline does. For the same reason
the tag fill queue has 16 beats, one for each of the 16 tag-line reads that a slice
can have in flight (see `Allocation and fetch`_). A
fill that the pipeline refuses therefore never stops ``RREADY``, and a tag-line beat
that such a fill waits for always arrives.
The fill of an MSHR made stale by a system epoch flip is taken like any other,
because the slice writes it into its pending way, so it holds a line here no longer
than a current fill.

The fill buffer has 100 lines. Each tenant has four lines of its own and may use the
68 shared lines beyond them, so one tenant can hold 72 lines, four more than its
largest MSHR quota. The four reserved MSHRs of a tenant therefore always find lines,
whatever the other tenants hold. ``s_rd_ready`` is low while the read's tenant has no line, and it depends
on ``s_rd_tenant`` and registered state only. ``m_rd_space_ok`` gives the same
condition per tenant, so that the pipeline can present a read of a tenant that can
take one. The pipeline may change the read it presents while ``s_rd_ready`` is low.

The counts are kept per tenant, and the shared use is a running count that changes
by at most one in a cycle. A line freed by the last taken beat of its read is released
in the cycle after the take and counted in the cycle after that. The counts therefore never show less use than the
buffer has, and a read that they accept always finds a free line.

The data is kept in two ``wbl_ram_sp`` banks of 100 words of 512 bits. A line lives in
the bank given by its index parity, half *h* at word ``{index[6:1], h}``. Lines are
given out alternately from the two banks, and a beat is read for the pipeline only
from the bank that the incoming R beat does not write in that cycle. The fill flag of
the beat and the bank it writes are registered with the beat, so that this mask comes
from flops.

The tag fill queue (``wbl_tag_fill_queue``) keeps the beat data in one ``wbl_ram_sp``
of 16 words of 512 bits, and the line index and error flag of each beat in flops. A
tag-line beat goes to the output register in the cycle after it arrives when nothing
is queued ahead of it, and is otherwise written to the RAM. The RAM is read only in a
cycle without a write, into a read stage from which the output register is loaded.
Whether to read is decided from registers alone, so ``m_tfill_ready`` loads only the
output register and the read stage. ``m_tfill`` holds its beat until it is taken.

Offering fills
~~~~~~~~~~~~~~

A beat is offered from one output register. When nothing else is waiting, an R beat
goes to the output register in the cycle after it arrives. Otherwise a round-robin
arbiter picks a line with a waiting beat, the beat is read from its bank and offered
two cycles later. Half 0 of a two-beat read is always offered before half 1, and
``m_fill_last`` marks the final beat. Beats of different reads interleave freely.

An offer that is not taken (``m_fill_valid`` high and ``m_fill_ready`` low) is
withdrawn in the next cycle and offered again later. The output register is loaded in
every cycle, taken or not, with the beat read behind it or with the R beat, so a
refusal never costs another read its turn. ``m_fill`` is consequently not a
hold-until-ready interface, and the pipeline must decide from the offer of the current
cycle. Every field of the offer, ``m_fill_id`` and ``m_fill_last`` included, is driven
from a register.

``m_fill_ready`` loads only the output register and the two flops that hold the
outcome of the offer. The slot state (half taken, line freed, line refused, beat back
in the buffer) is updated from those flops in the next cycle, and the beat stays
marked as queued until then, so the arbiter never sees it twice. The round robin and
its requests thus never wait for the pipeline's ready. Because of this delay, half 1
can be read while half 0 is still on offer or has just been refused. It enters the
output register only if half 0 has been taken or is taken in the same cycle, and
otherwise goes back to the buffer.

The arbiter chooses in three priority classes:

#. Half 1 of a read whose half 0 has been taken.
#. Beats of lines whose last offer was not refused.
#. Beats of lines whose last offer was refused.

The requests of the three classes are formed from the next state of every line and
registered, so the arbiter starts from flops and the request it sees in a cycle is
the request of that cycle's state. The slot number of the grant is an OR tree per
bit over the one-hot grant.

The first class keeps a line that the pipeline has started moving, because the
pipeline can refuse every other first beat until that line is complete. A buffered
half 1 is thus offered within a few cycles of its half 0 being taken. The third class
keeps a fill that waits for its tag line from hiding the fills of other MSHRs. An R
beat bypasses the fill buffer only when no beat of the first two classes is waiting.

Write-back buffer
-----------------

Reservation and push
~~~~~~~~~~~~~~~~~~~~

The pipeline reserves space at commit and pushes the data later, exactly one push per
reservation. ``m_wbb_space_ok`` accounts for every reservation up to the previous
cycle, so a reservation is legal in any cycle in which the tenant's bit is high. A push
has no ready. An eviction is reserved and pushed under the tenant whose fill caused it.

The reservation itself is registered in ``wbl_wbb_space`` and enters the counts one
cycle later, to keep the commit decision off the shared-pool sums. Three sets of flags
are registered from the counts without it: the flags as they are, the flags after one
more entry of another tenant that uses the shared pool, and the flag of each tenant
after one more entry of its own. The registered reservation selects among them, so
``m_space_ok`` is exactly the value the counts with the reservation would give. The
flags are driven through that selection and not straight from a register. The quota
comparisons are part of the registered flags.

=========================  =======  ==================================================
Pool                       Entries  Use
=========================  =======  ==================================================
Buffer, per tenant         1 x 8    Always available to the tenant
Buffer, shared             6        Any tenant, beyond its own entry
Buffer, tag write-backs    2        Other dirty tag lines from the tag cache (cleaned
                                    ahead of need, by a flush, or redirected tag stores)
Buffer, tag victim slot    1 x 8    The dirty tag-cache victim of that tenant
Tracking, per tenant       4 x 8    Always available to the tenant
Tracking, shared           64       Any tenant, beyond its own four
Tracking, tag write-backs  4        As the tag buffer entries
Tracking, tag victim slot  1 x 8    As the victim slot buffer entry
=========================  =======  ==================================================

A tag-line write-back names its pool on ``s_tag_push_pool``: 8 for the shared tag
entries and 16 + *t* for the slot of tenant *t*. A slot is taken at the push, its buffer
entry is returned by the last W beat and its tracking entry by the write response. The
tag cache pushes a victim only into a free slot, so the push waits for nothing but a
pipeline push in the same cycle. ``m_tag_slot_free`` and the number of free shared tag
tracking entries (``m_tag_track_free``) come from registers. The buffer has 24 entries
and the tracking table 108.

A tenant's tracking use (reservations not yet pushed plus writes not yet answered)
never exceeds its ``cfg_quota``. A buffer entry is held from reservation until the
last W beat of its write is accepted, and a tracking entry from reservation until the
write response. A tenant can therefore keep up to 68 writes in flight with one to
seven buffer entries, which is what carries a stream of evictions at the memory
latency. ``m_tenant_busy[t]`` is high while tenant *t* holds any tracking entry.

Each buffer entry stores 1024 bits of data and 128 strobes in two ``wbl_ram_sp`` of 24
words of 576 bits, one per half. A push is first placed in a staging register per half
and written in a cycle in which no W beat is read from that half, or at the latest
when the next push arrives. An entry becomes eligible for issue once both halves are
written.

Write order
~~~~~~~~~~~

Two writes of one 128 B line are never on AXI at once, and they go out in push order.
At push the line is compared with the tracking table. The newest write of the same line
becomes the predecessor of the new write, which is issued only after the predecessor's
write response. The pipeline's line and the tag cache's line are both compared,
and the push source selects one result, because that source is known late in the
cycle. Writes of different lines are issued in round robin among eligible
entries.

A tenant's system write-throughs go out in push order on ``AWID {1'b1, 4'b0, tenant}``.
A system entry is eligible only after the tenant's previous system entry has been
issued, and AXI keeps responses of one ID in order. ``sys_accepted_seq[t]`` counts the
tenant's system pushes and ``sys_done_seq[t]`` their write responses, both modulo 256.
A system release of tenant *t* is complete once ``sys_done_seq[t]`` has reached the
value ``sys_accepted_seq[t]`` had when the release arrived. At most 68 system writes
of a tenant can be outstanding, so the 8-bit counters do not alias.

Every other write, including tag-line write-backs, uses ``AWID {1'b0, tracking
index}``, which is unique while the write is outstanding.

=======================  ==============================================================
Strobes of the entry     Burst
=======================  ==============================================================
Both halves              ``{local, 7'b0}``, ``AWLEN`` 1
Half 0 only              ``{local, 7'b0}``, ``AWLEN`` 0
Half 1 only              ``{local, 1'b1, 6'b0}``, ``AWLEN`` 0
None                     One beat of half 0 with all strobes low
=======================  ==============================================================

AW and W are queued separately in issue order, so W beats may reach the port before
their address. A three-beat W queue keeps one beat per cycle with the one-cycle RAM
read.

Responses and errors
~~~~~~~~~~~~~~~~~~~~

``BREADY`` is high in every cycle after reset. A response of an ordinary write frees
the tracking entry named by its ID. A response on a system ID frees the oldest
outstanding system write of that tenant. A response with ``BRESP[1]`` set (SLVERR or
DECERR) gives a one-cycle ``m_error_valid`` two cycles after the handshake, with the
``AWADDR`` of the write in ``m_error_addr``. A failed write is not retried.

The response is registered in the cycle after the handshake and looked up in the
next. The entry it finds and that entry's pool are registered once more before they
free the entry, release the writes chained behind it and return the space, so the
table lookup never reaches the space counts. The system response count
(``sys_done_seq``) and the error report still come from the lookup cycle, so a second
system response of the tenant in the next cycle finds its own entry.

Write-tracking check
~~~~~~~~~~~~~~~~~~~~

``m_wt_busy`` answers in the cycle after ``s_wt_check_local`` whether a pushed write
of that line is buffered or awaits its response. It covers the push of the same cycle
but not reservations whose data has not been pushed yet.

Tag cache
---------

Organisation
~~~~~~~~~~~~

The tag cache holds 128 tag lines of 64 B in 16 sets of 8 ways. The tag line of local
line *LL* is at ``cfg_tag_base + (LL >> 5) * 64``, its set is
``LL[8:5] ^ LL[12:9] ^ LL[16:13]`` and its address tag ``LL[29:9]``. The set index is
folded because a stream with a power-of-two stride would otherwise place all its tag
lines in one or two sets, where the one-pending-line rule below lets a tenant fetch
only one tag line per set at a time. Tag lines whose numbers differ only above bit 11
share a set. The tag-line number of a stored line is rebuilt from its address tag and
set for fetches, write-backs and the eviction history. The 16 tag bits of *LL* are at ``[LL[4:0]*16 +: 16]`` of the
line, four bits per sector with sector 0 lowest. Address tags, valid, pending, dirty,
fetch-needed, recently-used and owner bits are flops. The data is one ``wbl_ram_sp``
of 128 words of 512 bits.

Lookup
~~~~~~

A lookup compares the eight ways of its set in S1 and registers ``m_tcl_hit``,
``m_tcl_pending`` and ``m_tcl_alloc_ok`` for S2. A hit reads the data RAM in S2 and
``m_tcl_tags`` is selected from the RAM output in S3. Tag stores still waiting in the
op queue (see below) are merged into ``m_tcl_tags`` in queue order, so a lookup sees
every tag store committed up to the cycle before its S3. The youngest queued store of
each sector is found in S2, counting the store queued in that cycle, and only read
from the queue in S3. A lookup sees the line
states as of the end of the previous cycle, so a completion (``m_tcf_valid`` in cycle
*t*) is seen by lookups from S1 in cycle *t*.

The address tags are flops. They are read in S1 by the lookup, in S4 by the way
choice of an allocation, in S5 by a tag store and by the eviction of an allocation,
and by a fetch in the cycle after its way is picked. They are written only by an
allocation, at the end of its S5 cycle. The lookup result is registered at the end of S1, and the way choice
at the end of S4, so no path runs from the S1 compare or from the commit stage into
the fetch holds, the op queue or the fill ready. A lookup in S1 that hits the way an
allocation takes in S5 of the same cycle still reads the old copy in S2, because no
fill can replace it that early, and its tag store is applied to the old copy through
the eviction history (see tag stores below).

Commit actions reach the tag cache in S4 and act in S5:

=============  =========================================  ==============================
Action         S4                                         S5
=============  =========================================  ==============================
``s_tca``      Reads its set, chooses the way, registers  Rechecks the chosen way, then
               present, pending and the victim            allocates, joins or completes
``s_tcu``      Registered                                 Finds its way, queues the store
=============  =========================================  ==============================

An allocation and a tag store never share an S4 cycle, so S5 queues at most one op
per cycle. The allocation in S5 writes its way only at the end of its cycle, so the
way choice in S4 sees that way as pending with its new tag line, and sees the
tenant's victim slot as held when the way in S5 is dirty. A tag store reaches the op
queue at the end of its S5 cycle, so a lookup in S3 in that cycle takes its tags when
the local lines agree.

``m_tcl_alloc_ok`` is high when the tag line is neither present nor pending, the
tenant holds no pending line in the set, and the set has a way that is not pending.
A tenant may hold at most one pending tag line per set. A freshly filled line is also
kept (see below), so ``m_tcl_alloc_ok`` further needs a way that is neither pending
nor fresh. A tenant whose victim slot is held (see below) needs such a way that is
also clean.

A lookup is refused when its result could not be honoured. It then reports hit,
pending and alloc_ok all low and is not counted in ``tc_lookups``.

=====================================  =================================================
Refusal                                Reason
=====================================  =================================================
Op queue and S5 hold five or more      Room for the tag stores and victims of the
ops                                    four older requests in flight
Room claimed by other tenants          Claim order on op-queue room, see below
Background work waited 8 cycles        Tag fills, tag stores and victim reads get the
                                       data RAM
Same tenant, same set, other tag line  An older request in S2 to S5 may allocate
allocatable in S2 to S5                that set, and the one-pending rule must hold
A flush clean op enters the queue      The clean op takes the room of this lookup
Allocation in the same set in S2 to    A tag store of the lookup may be redirected (see
S5, and no room in the shared tag      tag stores below)
tracking entries
=====================================  =================================================

Room in the op queue is claimed in rounds. A lookup refused because the queue is at
its refusal level, or because other tenants hold claims, records a claim for its
tenant unless that tenant was already let in during the current round. While any
claim is open only lookups of claiming tenants are accepted, and an accepted lookup
ends its tenant's claim. The round ends when no claim is left. A tenant therefore
waits for room behind at most seven other tenants, each let in once. Claims lapse
after 127 cycles in which the queue has room and no claiming tenant is accepted, so a
tenant that stops looking up cannot block the others.

``m_tcl_wake[t]`` is pulsed for tenant *t* in the S4 cycle of each of its refused
lookups and in the cycle after its victim slot is freed, and for all tenants with every
``m_tcf_valid``. It retries MSHRs in their commit cycle only. It never wakes a channel,
because a refused lookup of a killed slot would then replay the channel, whose new
lookups of the same set refuse the waiting MSHR's next retry in turn.

``m_tcl_room[t]`` is pulsed for tenant *t* in the cycle after an event that can turn
its ``m_tcl_alloc_ok`` high without a completion: its victim slot is freed, a fresh
line ends (all tenants), or a way is made clean by a clean op while its slot is held.
An MSHR waiting for its tag-line allocation is retried on every ``m_tcf_valid`` and on
every room pulse of its tenant. No refusal and no lookup that finds no way causes a
room pulse, so these retries never feed one another. Lookups see the event no later
than the cycle of its pulse.

Allocation and fetch
~~~~~~~~~~~~~~~~~~~~

``s_tca`` in S4 allocates the tag line for MSHR ``s_tca_id``. Its way is chosen in S4
and taken in S5. The victim is never a pending way. In order of preference it is an invalid way, a clean way not recently
used, a clean way, a dirty way not recently used, then any way. A way whose clean op
is still in the op queue counts as dirty here, because its fetch would wait for that
write-back. Ways hit by the
lookups in S2 and S3 during the allocation's S4 are avoided while another way exists,
because their requests may still send a tag store. The line becomes pending and waits for its
fetch. A dirty victim is queued for write-back through the victim slot of the
allocating tenant.

Each tenant has one victim slot. It is claimed in the tag cache by a dirty victim and
passes to the write-back buffer when the victim's write-back is pushed, where it stays
held until the write response. A dirty victim is taken only while its tenant's slot is
free. If the way chosen above is dirty and the slot is held, a way that is neither
pending, dirty nor fresh is taken instead, first one that the lookups in S2 and S3 have
not hit. Without one the ``s_tca`` completes after its S5 without error and allocates
nothing. The same happens when the way chosen clean in S4 has taken a tag store by
S5 and the slot is held. Its MSHR then finds the tag line absent at
its install and tries again. The lookup rule above makes this rare, because it offers
no allocation to a tenant with a held slot in a set without such a way.

A set is kept supplied with clean ways. ``wbl_tag_scrub`` visits one set per cycle,
and when fewer than two of the set's ways are clean and not pending it queues a clean
op for one of its dirty ways, exactly as a flush does (see below). The way is marked
clean when the op is queued and stays present. An allocation in the set then finds a
clean victim whose fetch waits for no write-back, even while other tenants keep
dirtying the set with tag stores.

Because victims are clean ways, a dirty line would otherwise stay in a set that only
clean misses pass through until a flush. At every allocation the way that recency
alone would have chosen (an invalid way, else the first way not recently used) is
therefore noted when it is dirty and another way was taken, and a clean op is queued
for it. It then leaves later as a clean victim. Clean ops are queued in the order
flush, noted way, scrub.

A pending way is not fetched while the op queue holds a write-back of its old line
(a victim, a redirected tag store or a clean op, all of which read the old copy from
the data RAM) or a write-back of the tag line it is about to read. The way records the
queue slot of the youngest such op at allocation, or when such an op is queued later,
and is released when that op leaves the queue for the write-back buffer. From then on
the read gate holds a refetch behind its write. A fetch therefore waits only for
write-backs of its own way and tag line, never for another tenant's. Fetches are
picked in round robin among the ways not held whose tenant has a place among the
tag-line reads in flight. The picked way is registered, its tag-line address is formed
from that register in the next cycle, and the read then enters the AXI manager's
tag-read queue.

A slice has 16 places for tag-line reads in flight, one for each tenant and eight
shared, in the way that MSHRs are reserved. A fetch takes a place of the tenant that
owns the way when the way is picked, and frees it when the fill is taken from the tag
fill queue. A tenant may take a place while it holds none or while fewer than eight
shared places are in use, so one tenant can have nine reads in flight, and the first
read of every tenant finds a place whatever the other tenants fetch. The place is
counted in the cycle after the pick, from the tenant registered with the pick, and a
freed place is counted in the cycle after the fill. The round robin reads a place mask
with one register per way. The mask is formed from the counts after the pending claim,
from the tenant of the pick of the same cycle and from the owner that the way will
have, so the arbiter starts from registers and every pick still sees every place
taken before it. A way whose old line was evicted in the last
four cycles is not fetched yet (see tag stores below). This mask is a register,
updated with each eviction.

An ``s_tca`` for a tag line that became present in the window the lookup could not
see completes after its S5. One for a tag line that is already pending joins it in S5
and completes with the fill. Fills wait while an allocation is in S5, so a fill never
meets the join of its own line. A line found pending in S4 and filled before S5 is
not joined, and the ``s_tca`` completes after its S5 without error. The join table
holds four joins. When it is full the ``s_tca`` completes after its S5 without error
although the line is still pending, and the MSHR finds the line pending at its
install and waits for the fetch as any request does that meets a pending line. Every
``s_tca`` gives exactly one ``m_tcf_valid`` with its id, in the cycle after its S5 at
the earliest.

The fill is written into the data RAM when the RAM is free, the line becomes valid,
clean and fresh, and ``m_tcf_valid`` is raised in the next cycle. A fresh line is kept
for the request that fetched it. Without this, a second allocation in a set whose
other ways are all pending (one tenant's second tag line of the set, for example)
takes the only way that is not pending, which is the line just filled, before the
first request has installed. The first request then fetches its tag line again and
takes the other one back, and the two can alternate for many round trips. A line
stays fresh until a lookup hits it, or for 512 to 1,024 cycles (two ticks of a 9-bit
counter), and it is avoided as a victim like a way hit by a lookup in flight. Every end
of a fresh line wakes all tenants, because allocations may wait for it. A fill with a read error
leaves the line invalid and raises ``m_tcf_valid`` with ``m_tcf_error``.

Tag stores and write-backs
~~~~~~~~~~~~~~~~~~~~~~~~~~

``s_tcu`` updates a present tag line in place and marks it dirty. Because the data
RAM has no write mask, the store is queued in the eight-entry op queue of
``wbl_tag_ops`` and applied by a read-modify-write in free RAM cycles. Victim write-backs go through the same queue in
order, so a victim always carries the stores queued before its eviction. A victim is
read from the RAM and pushed to the write-back buffer as a one-beat write in its half
of the 128 B line, charged to the tag pools.

The op queue is served in order. A victim's write-back uses its tenant's slot. A clean
op and a redirected tag store (see below) use the shared tag tracking entries, and
each has its entry counted before it is queued. A clean op is queued only when the
entries have room for it, for every queued op ahead of it that uses them and for every
claim of a redirect. The head therefore waits for the RAM port, and a shared write-back
also for one of the two shared tag buffer entries, which are freed at the last W beat
of their writes unless the write is chained behind an earlier write of its tag line.
The checker asserts that a victim is in the write-back buffer within 128 cycles of its
allocation, not counting cycles in which a pipeline push takes the buffer's port.

A tag store whose line was evicted in the four cycles before its S5 is applied to
the old copy, which is still in the RAM because the new line is not fetched yet, and
that copy is written back. Only an allocation of the lookup's set in S2 to S5 during the
lookup's S1 can cause this. Such a lookup that hits claims one shared tracking entry
until its S5, where a redirected store takes the claim over into the queue, and the
lookup is refused while the entries have no room beyond the queued shared write-backs
and the claims. A redirected store therefore never waits at the head for a tracking
entry, and the fetch of the way it was evicted from waits only for its read and push.
The data-RAM port serves in order of priority the S2 lookup read, then the op queue and
tag fills in turn.

Flush of dirty tag lines
~~~~~~~~~~~~~~~~~~~~~~~~

A maintenance flush starts ``wbl_tag_clean`` after the data walk with
``s_tag_clean_start``. The cleaner visits the 128 ways in order, one per cycle. A way
that is valid and dirty, and for a range command whose tag-line number lies between
``s_tag_clean_first`` and ``s_tag_clean_last``, gets a clean op in the op queue and
is marked clean in the same cycle. The op reads the line when it reaches the head and
writes it back like a victim, and the line stays present. Tag stores queued before the
clean op are in its copy, and later stores make the line dirty again.

A tag line holds the tags of the local lines whose line addresses agree above bit 7,
so the range test on ``MAINT_BASE >> 8`` and ``MAINT_LIMIT >> 8`` selects every tag
line that holds a tag of a selected line. A flush by tenant or of the whole cache
writes back every dirty tag line, because tag lines have no owner.

A clean op enters the queue only in a cycle without a tag store or allocation in S5,
only while the queue, plus the accepted lookups in S2, S3 and S4, holds seven entries
or fewer,
and only while the shared tag tracking entries have room for it (see above). The lookup in S1 is refused in that cycle, so the room kept for the requests in
flight is never used. After the last way the cleaner counts the ops then in the
queue and pulses ``m_tag_clean_done`` once that many have left, because the queue is
in order. Every clean write-back and every victim queued earlier is then tracked by the
write-back buffer, and the walker's mark waits for their responses.

Counters
~~~~~~~~

``tc_lookups`` counts lookups that were not refused. ``tc_hits`` counts those whose tag
line was present or already pending, that is lookups that needed no fetch. Both wrap
at 2^32.

Reset
-----

Every control register is reset. RAM contents are never used before they are written.
From the second cycle of reset every valid output is low, and ``s_rd_ready``,
``m_rd_space_ok`` and the internal tag-read ready are gated by ``rst_n``, so no read is
accepted during reset. A read presented in the first cycle after reset is accepted in
that cycle. ``m_wbb_space_ok`` comes from reset registers and rises in the second cycle
after reset.
Requests in flight at reset are dropped, and the memory must drop its own bursts too.

Assertions
----------

Bound checkers in ``dv/checkers`` cover the port and the internal invariants.

========================  ============================================================
Checker                   Properties
========================  ============================================================
``wbl_l2_mem_chk``        AW, W and AR stay valid with a stable payload until ready.
                          Bursts are one or two 64 B beats inside one line. ``WLAST``
                          is set exactly on the last beat, also when W leads AW. Each
                          read ID and ordinary write ID has one burst outstanding.
                          ``RREADY`` and ``BREADY`` are high after reset, and no valid
                          is high from the second cycle of reset. A reservation comes
                          only with space.
``wbl_wbb_chk``           A push always finds a free buffer entry. No queue overflows
                          and no staged half is lost.
``wbl_wbb_track_chk``     A push always finds a free tracking entry. A line has one
                          chain tail. Every response matches a tracked write, and
                          the registered response frees a valid entry.
``wbl_wbb_space_chk``     A reservation comes only with space, and the shared buffer
                          and tracking pools are never overdrawn although the
                          reservation is counted a cycle late. A victim slot holds one
                          write-back at a time.
``wbl_axi_mgr_chk``       Every R beat lands in a line its read owns. The tag fill
                          queue never overflows. A refusal moves the beat behind it
                          up unless that beat is held back. Half 1 is offered only
                          after half 0 of its read was taken.
``wbl_axi_issue_chk``     The tag-read queue never overflows. AR stays valid with a
                          stable payload until ready.
``wbl_tag_ops_chk``       The op queue never overflows. A queued write-back is found
                          only in a non-empty queue. The RAM is granted only on
                          request, and a write-back offer is held until taken.
``wbl_tag_cache_chk``     A tag store targets a present or just-evicted line. An
                          allocation always finds a way. Fills arrive only for
                          pending lines. The data RAM sees one access per cycle. A
                          dirty victim is taken only when no invalid or clean way
                          is free. A line allocated over a clean way has its read
                          loaded within 128 cycles in which the tag-read queue
                          takes requests and its tenant has a place
                          (``a_clean_fetch_bound``). At most eight tag-line reads
                          in flight use shared places (``a_shared_places``) and
                          at most 16 are in flight (``a_reads_in_flight``). The
                          place mask of each way matches its tenant's place
                          (``a_line_place``). A dirty victim
                          is taken only with its tenant's slot free
                          (``a_victim_slot_free``) and is pushed within 128 cycles
                          not counting pipeline pushes
                          (``a_victim_slot_bound``). A shared write-back at the
                          head of the op queue always has a tracking entry
                          (``a_shared_wb_track``).
``wbl_tag_joins_chk``     The join table never overflows.
========================  ============================================================

Verification
------------

The unit testbench ``tb_l2mem`` (``dv/l2mem``) drives the pipeline side from tasks and
has its own AXI4 memory model. The model has random (150 to 400 cycles) or fixed
latency, extra latency for tag-line reads, read and write error ranges, random
``ARREADY``, ``AWREADY`` and ``WREADY``, responses out of order across IDs and
optionally interleaved R beats. It counts reads or writes that overlap an outstanding
write of the same line as errors. Expected read data and tags come from a reference
copy of memory that the testbench updates at each push, and memory is compared with it
after the writes drain. ``scripts/run_tests.py --units l2mem`` builds and runs the
list in ``dv/l2mem/tests.txt``.

=====================  ================================================================
Test                   What it covers
=====================  ================================================================
read_basic             One- and two-beat reads of every half pattern
read_pressure          Pipeline refuses 70% of offers, random AXI ready, interleaved
                       and reordered R beats, 400 reads
read_after_write       Reads held behind buffered and outstanding writes of their line,
                       ``m_wt_busy``
read_hold_isolation    Reads of one tenant held behind its writes while another
                       tenant's reads complete
read_error             Read errors on every beat of the failing reads
write_strobes          Evictions and write-arounds with strobes, repeated lines
sys_order              System write order on one ID per tenant, sequence counters
write_error            SLVERR responses raise ``m_error_valid`` with the address
tag_basic              Allocate, fetch, complete, hit with memory tags, tag store
tag_pending_rule       One pending tag line per tenant per set, other tenants served,
                       wake on completion
tag_dirty_refetch      Dirty tag line, with lines of its set dirtied until it has been
                       written back and evicted, fetched again at once while write
                       responses come 600 cycles late
tag_read_error         Failed tag-line read, line left invalid, retry
tag_stress             Back-to-back lookups of eight tenants on four sets with
                       allocations, tag stores, evictions, joins and refusals
tag_starve             Hits in every cycle give the data RAM to a waiting tag store
tag_starve_count       With hits in every cycle, the first refused lookup is in S1
                       ten cycles after the tag store's S4
wt_quota               Quota limit of one tenant, shared tracking use, reserved
                       entries of the others
fill_hang              90 refused fills returned long before their tag line, ``RREADY``
                       stays high, another tenant's reads still complete
fill_collect           40 rounds of 4 to 16 buffered two-beat reads. The pipeline takes
                       half 0 of two chosen reads and refuses every other first beat
                       until both are complete. Half 1 must follow within 32 cycles
random_mix             Random reads, writes and system writes of all tenants on 64 lines
reset_mid_traffic      Reset during reads, writes and a tag fetch, read in the first
                       cycle after reset
miss_bw                One tenant streaming two-beat reads at a fixed 173-cycle latency
wb_bw                  One tenant streaming evictions at a fixed 173-cycle latency
wb_bw_all              Evictions of four tenants at a fixed 173-cycle latency
tag_hit_rate           Sequential stream of 2048 lookups
tag_clean              Range clean writes back exactly the dirty tag lines of its
                       range, lines stay present, a later store and a full clean, a
                       clean with nothing dirty writes nothing
tag_pool_bound         With write responses 3000 cycles late and the shared tag
                       entries full, seven tenants take dirty victims in sets without
                       a clean way. Each holds its slot, the op queue empties and
                       every fetch completes within 1000 cycles. A tenant with a held
                       slot is refused a dirty way while another is not, and it is
                       woken and let in once its write response frees the slot
tag_room_claim         Eight tag stores in eight cycles to six lines of a set bring the
                       op queue to its refusal level. A tenant refused for room is let in before one
                       that asks only after room returns
tag_redirect_room      With slow clean write-backs holding the shared tag entries, a
                       lookup in S1 beside an allocation in S4 that takes its clean way
                       is refused, the allocation's fetch completes at the read
                       latency, and the store lands once it is looked up again
=====================  ================================================================

Measured results at 575 MHz with a fixed memory latency of 173 cycles (300 ns):

=========================================  ============  ===========
Figure                                     Result        Target
=========================================  ============  ===========
Line-read bandwidth, one tenant            26.45 GB/s    25.6 GB/s
Mean read time, ``s_rd`` to last beat      183 cycles
Write-back bandwidth, one tenant           26.99 GB/s
Write-back bandwidth, four tenants         31.70 GB/s
Tag-cache hit rate, sequential stream      0.969         0.95
=========================================  ============  ===========

One tenant's read bandwidth is bounded by its 68 MSHRs over the read time. One
tenant's write-back bandwidth is bounded by its 68 tracking entries over the write
round trip, and the four-tenant figure approaches the 36.8 GB/s of the W channel.

Limitations
-----------

* One tenant has at most nine tag-line reads in flight. A stream whose every miss
  needs a new tag line is limited to about one tag fetch per 31 cycles at a 275-cycle
  mean latency.
* A tag store must follow its hit lookup by exactly three cycles (S1 to S4). A later
  tag store may find its line evicted beyond the four-cycle history, and the checker
  flags it.
* ``m_wt_busy`` and the read gate see pushed writes only. Writes reserved but not yet
  pushed must be covered by the pipeline's own in-flight checks.
* The wait for a tenant's victim slot is one write round trip of its previous victim,
  which depends on the memory and on the W channel shared with data write-backs.
* While clean write-backs hold every shared tag tracking entry, every lookup in a set
  with an allocation in S2 to S5 is refused, also one that misses and could never be
  redirected, because the hit is known too late in S1 to refuse on it.
* A set whose ways are all pending or fresh admits no allocation until a fresh line is
  used or ages out, at most 1,024 cycles after its fill.
* A range clean works on whole tag lines, so a dirty tag line that holds the tags of
  lines on both sides of a range boundary is written back whole.
