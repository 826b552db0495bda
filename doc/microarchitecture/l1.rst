L1 data cache
=============

Each SM owns one ``wbl_l1``. It holds 64 KB of data in 128 B lines of four
32 B sectors, 4 ways by 128 sets, with the set taken from line address bits
6:0 and the address tag from bits 32:7. The cache is write-through with no
write-allocate. Loads are served by a six-stage pipeline that accepts one
request per cycle. A load that misses allocates one of 32 miss entries, or
merges into the live entry of its line, and is answered from that entry's own
128 B line buffer when its sectors have arrived. Stores, tag stores and
atomics pass through to the slices, invalidate the sectors they touch and make
stale any miss entry that could return data older than the write. Every flit bound for
the slices leaves through one in-order queue, and every response from the
slices has a reserved landing place, so the L1 never back-pressures the
response crossbar. A scope engine holds fences and releases at the request
port until the earlier requests they order are done, and sends the release and
system-acquire markers.

The L1 serves one tenant at a time. Its tag checks use the current tenant's
check mode, and its faults go to the fault unit through one pending record
register.

Organization
------------

====================  ==========================================================================
Module                Contents
====================  ==========================================================================
``wbl_l1``            Current tenant, tenant switch and flash control, wiring
``wbl_l1_lookup``     Slot arbitration of requests, installs and markers, pipeline and arrays
``wbl_l1_pipe``       Stage registers P1 to P3, install tag write and way choice in P1
``wbl_l1_commit``     P3 decisions: hit or miss, entries, writes, install, descriptor, record
``wbl_l1_hit_delay``  Stages P4 and P5, which carry the hit response and the partial-hit copy
``wbl_l1_hit_stage``  One of those two stages
``wbl_l1_decode``     Malformed check and operation kind in P1
``wbl_l1_tag_check``  P2 tag compare, allocation-tag check and miss-entry line match
``wbl_l1_tags``       Four address-and-allocation-tag RAMs, sector valid flops, victim pointers
``wbl_l1_data``       Eight data RAMs and the way select
``wbl_l1_return``     Return path from the response crossbar: miss entries, targets, responses
``wbl_l1_miss``       32 miss entries, fill intake, response register, install slots
``wbl_l1_lbuf``       Line buffer RAMs, their bank choice and the readers' held data
``wbl_l1_tgt``        64 target slots (loads waiting on an entry) and their arbiter
``wbl_l1_ack``        32 acknowledgment slots for writes and atomics
``wbl_l1_free``       Lowest free slot and reserve flag, for the target and acknowledgment slots
``wbl_l1_scope``      Scope engine: per-warp counts, fence and release wait, acquire hold
``wbl_l1_marks``      One round of eight markers and their acknowledgments
``wbl_l1_out``        Flit serializer of the outgoing queue
``wbl_l1_queue``      Outgoing descriptor queue: short fields in flops, payload register file
``wbl_l1_rsp``        Response port arbitration, response register, fault record register
====================  ==========================================================================

Arrays
------

The data array is eight ``wbl_ram_sp`` instances of 256 x 256 bits. RAM
(sector *s*, bank *b*) holds sector *s* of ways 2\ *b* and 2\ *b* + 1 for all
128 sets, at address ``{set, way[0]}``. One access of a way therefore reads or
writes the four RAMs of one bank, and a whole line moves in one cycle. The
RAMs have no write mask, so an install writes only the RAMs of the sectors it
fills.

The tag array is four ``wbl_ram_sp`` instances of 128 x 42 bits, one per way.
A word holds the 26-bit address tag and the 16 allocation-tag bits of the line
(4 bits per sector). The lookup reads all four ways. An install writes only the
chosen way, so the rest of the set is never rewritten.

The 2048 sector valid bits (128 sets x 4 ways x 4 sectors) are flops, so that a
flash invalidate clears them in one cycle. A line is present in a way when its
address tag matches and at least one of its sectors is valid. An install always
uses the way in which its line is present, so a line is present in at most one
way. Otherwise the victim is the lowest way with no valid sector, or else the
way named by the set's round-robin pointer, which then advances.

Line buffers
~~~~~~~~~~~~

The 32 line buffers (32,768 bits) are placed in ``wbl_l1_lbuf`` inside the
miss unit, as eight ``wbl_ram_sp`` instances of 32 x 256 bits, two banks for
each sector. A sector of an entry lives in one bank of its pair, and a 32-bit
register per sector records which one. A write goes to
the bank that the first waiting read of that sector does not need, and a fill
and a copy that write the same sector in one cycle take one bank each. Writes
therefore never wait, and a read waits only in a cycle with two writes to its
sector or behind a read of higher priority in the same bank. Fills and copies
write only the sectors they carry, which the missing write mask of the macros
requires.

Three readers share the banks, in this order of priority:

==================  ======================================================================
Reader              Use
==================  ======================================================================
Response register   Sectors of the target on offer, read when the offer appears
Install slot 0, 1   Arrived sectors of an installable entry, read before the install
==================  ======================================================================

Each reader keeps the sectors it has read in a 1024-bit register. The response
register keeps its entry's sectors until an offer of another entry or a new
allocation of that entry, because a sector of an entry is written at most once
between allocations. A sector read in one cycle is passed straight from the
bank to the response port in the next, so a target with one sector read
outstanding is answered in the cycle its data lands.

The allocation tags, status and fault fields of the entries stay in flops
(512 bits of tags), because the target slots and the response port read them
in the same cycle as the fills write them.

The target slots do not read entry state every cycle. When a target is added,
its missing sectors, error flag and tag mismatches are taken from the entry,
and from then on the slot updates them from the fill and copy of its own entry
in each cycle.

Hit pipeline
------------

A load hit is answered exactly six cycles after its request handshake. The
pipeline never stalls except for a fault record (see below), and its response
slot has priority over every other response, so the latency is fixed.

=====  ===================  ==================================================================
Stage  Name                 Work
=====  ===================  ==================================================================
P1     request register     Decode and malformed check; tag RAM read of the set, or the tag
                            word write of an install
P2     tag read             Address compare of four ways, allocation-tag compare per sector,
                            miss entry line compare (32 entries), valid bits of the set
P3     compare, tag check   Hit or miss, tag check result, miss entry
                            allocation or merge, stale marking, install, data RAM access,
                            outgoing descriptor, fault record
P4     data read            Data RAM output
P5     data select          Bank select, registered line
P6     response register    ``m_rsp_*`` valid
=====  ===================  ==================================================================

P3 is the single point at which a request changes L1 state. It sees the
valid bits and miss entry state as every earlier request has left them. The
valid bits of the set are read in P2 with the updates of the request in P3
applied, and they are cleared in P3 by a flash that arrives while P3 is held.
The tag words were read two cycles earlier. When P3 allocates a miss entry,
the P2 line compare of that entry is replaced by a compare against the P3
line.

An install takes one pipeline slot, which it shares with nothing. In P1 it
writes the tag word of its line instead of reading the set, and in P3 it
writes the data RAM and the valid bits. Requests behind the install read the
new tag word and see its valid bits in their own P3, and requests ahead of it
see neither, so no result needs correcting. The way is chosen in P1. Each miss
entry records the way in which its line was present when the entry was
allocated, with the allocation tags of that way, and loses the record when an
install writes the same set and way. If the line is still present in that way
(any sector valid) the install uses it and keeps the tags of the sectors it
does not fill. Otherwise the victim is taken from the valid bits as they are
in P1. A second install of the same set waits until the first has left P3.

An install that fails in P3 (its entry was made stale, or received a fill
after its line was read) clears the valid bits of its way, because its tag
word has already been written. The entry is read and offered again if it is
still installable. Before an entry is offered for install, one of two install
slots reads its arrived sectors from the line buffer, which takes at least two
cycles from the point where the entry becomes installable, and holds the line
until the install leaves P3.

An install takes the P1 slot ahead of markers and requests, so a load that
misses costs two pipeline slots, its own and its install. One SM sustains one
such load every two cycles, or 64 B per cycle, which equals a one-eighth share
of the slices with no margin. Letting installs take only the slots that the
port leaves free was tried. On ``fig_isolation_nine_sm`` it gave a 48.9 %
share against 61.6 % with three slots per miss, because a port with a backlog
holds installs until the miss entries run short, and the port then closes for
several cycles at a time.

Loads and miss entries
----------------------

An ordinary load, or an acquire load of CTA scope, hits when every requested
sector is valid in its line. Otherwise it becomes a target, a slot that records
its ID, warp, sectors, pointer tag, check mode and scope and the entry it waits
on. The entry is the line's live entry if there is one, otherwise a newly
allocated entry. A live entry is one that is valid, not stale, not yet
installed and free of errors. There is at most one live entry per line.
Allocating a new entry makes every older entry of the same line stale.

Only sectors that the entry does not already cover are requested. An entry
covers the sectors it has requested and the sectors copied into its buffer by
partial hits. A load that needs no new sector adds no flit. New sectors of a
pending line go out as one more request flit on the same entry, so no sector is
fetched twice. An entry may carry up to four request flits.

A load that hits some sectors and misses others is a partial hit. Its hit
sectors, with their allocation tags, are read from the data array in P3 and
written into the entry's line buffer two cycles later. The load is answered
once, from the line buffer, when every one of its sectors is there.

Fill flits are written into the line buffer of the entry named by their
``rid``, with their allocation tags. An entry is complete when each of its
request flits has had its last response flit. A complete entry that is not
stale and has no error is installed: its fetched sectors and their tags are
written into the present way or the victim, and the entry is closed to further
merging. The entry is released once it is installed, stale or in error, has no
flit outstanding and no target left.

A target is answered when all its sectors have arrived in the line buffer.
Ordinary loads are tag-checked at that point against the tags that came with
the fill (or with the copy). A sector that arrived with a non-OKAY status makes
every load that asked for it answer with that status.

Stores, tag stores and atomics
------------------------------

A STORE sends one request flit for each 64 B half with an enabled byte, half 0
first, and the two flits of one store travel back to back. A TAG_STORE sends one
flit. An ATOMIC sends one flit for the half that holds its element, with the
element's byte enables, ``amo_op``, ``amo_wide``, ``sem`` and scope. Its
operand and compare value are placed in bits 127:0 of the flit data whichever
half is sent. All three take an acknowledgment slot in P3, and the slot index
is the flit's ``rid``. The slice's acknowledgment becomes the SM response, with
its status passed through, except for the asynchronous store fault described
under tag checks.

The answer to an atomic carries the old value in data bits 63:0. The slot keeps
it with the allocation tag of the element's sector, and an OKAY response
carries the old value in ``m_rsp_data[63:0]``, the element's sector in
``sectors`` and that tag in ``atags``. Every other response to an atomic has
zero data, sectors and tags.

In P3, a write (store, tag store or atomic) clears the valid bits of its
sectors in the way where its line is present. A live entry of the same line that covers any of those sectors is
made stale. A stale entry still answers the loads already merged into it, but
it is never installed, and no later load merges into it, so a load that follows
the write allocates a new entry and is ordered behind the write at the slice.

A STORE or TAG_STORE with ``sem`` RELEASE, or an ATOMIC with ``sem`` RELEASE or
ACQ_REL, is issued in the same way once the scope engine lets it through the
request port. An ATOMIC with ``sem`` ACQUIRE or ACQ_REL at GPU or SYS scope
invalidates the L1 when its OKAY response is placed in the response register,
as an acquire load does, and at SYS scope it first waits for the system-acquire
markers described below.

Acquire loads
-------------

A load with ``sem`` ACQUIRE and scope GPU or SYS bypasses the L1. It allocates
an entry that is stale from the start, requests every sector it names with
``sem`` ACQUIRE in the flit, and is checked by the slice. When its response is
OKAY, the L1 flash-invalidates in the cycle after the response is placed in
the response register. Every valid bit is cleared and every entry is made
stale. The clear is one cycle late so that the response arbiter does not drive
the 2048 valid bits, and it still lands before the third stage of any request
that the SM sends after seeing the response. A
TAG_FAULT or BUS_ERROR acquire invalidates nothing and sends no marker.

A SYS-scope acquire load or atomic whose slice answer is OKAY is held on offer
in its target or acknowledgment slot while the scope engine sends one
system-acquire marker to each slice and waits for the eight acknowledgments.
It is then answered and flash-invalidates as above. One such acquire is served
at a time. The response port keeps the slot of the acquire whose round runs,
and a held offer steps aside whenever another slot of its kind is ready, in the
same way as an offer that waits for the fault record register. A held target
steps aside only after its line buffer read has finished, so a row of held
targets does not restart the read in every cycle. Fills and
acknowledgments of other warps therefore go on while the round runs, and the
held slot is offered again in its round-robin turn. Another SYS-scope acquire
that becomes ready is held the same way until the running round has been
answered. The held acquire depends only on the outgoing queue and the slices,
so it cannot wait on the responses that pass it.

When any of the eight markers is answered with a status other than OKAY, the
acquire is answered with the highest of the eight statuses, with zero data, and
nothing is invalidated. The load or atomic itself has been performed. A slice
that has not built the epoch flip answers the marker REQ_ERROR, and the acquire
is then answered REQ_ERROR.

Scope engine
------------

The scope engine keeps two counts for each of the 48 warps. The write count is
incremented when a store, tag store or atomic takes its acknowledgment slot in P3 and
decremented when its acknowledgment flit arrives. The request count is
incremented when a request of the warp is accepted and decremented when its
response leaves on ``m_rsp``.

The engine acts on the request presented at the port, before it is accepted.
A malformed request never needs it. A second copy of the P1 decode checks the
request at the port, and a malformed request goes straight to the pipeline,
which answers it REQ_ERROR from P5 without a marker or a write count.
A request that needs the engine is held (``s_req_ready`` low) while it works,
and is accepted in the usual way once the engine is done. The engine handles
one request at a time, and a held request also holds the requests of other
warps behind it, because the port is in order.

======================================  ===========================================================
Request                                 Engine steps before acceptance
======================================  ===========================================================
STORE, TAG_STORE, RELEASE, GPU/SYS      Release steps, then the request is issued as a write
ATOMIC, RELEASE or ACQ_REL, GPU/SYS     Release steps, then the atomic is issued
FENCE RELEASE, GPU/SYS                  Release steps, then the fence is answered OKAY from P5
FENCE ACQ_REL, GPU                      Release steps, then the fence flash-invalidates in P3 and
                                        is answered OKAY
FENCE ACQ_REL, SYS                      Release steps, acquire round, then flash-invalidate in P3
FENCE ACQUIRE, GPU                      Wait for the request count, then flash-invalidate in P3
FENCE ACQUIRE, SYS                      Wait for the request count, acquire round, then
                                        flash-invalidate in P3
FENCE any ``sem``, CTA                  Wait for the request count, then OKAY
Any other request                       None
======================================  ===========================================================

The release steps are the following:

#. Wait until P1 to P3 are empty and the warp's write count is zero. The
   pipeline check covers a write of the warp that was accepted but has not yet
   reached P3.
#. Send one release marker to each slice. A marker is a MARKER flit with
   ``sem`` RELEASE, the release's scope (GPU or SYS), line ``{30'b0, s}``,
   which hashes to slice *s*, and ``rid`` ``{4'b1000, s}``. Markers are injected into P1 one per
   cycle, for slices 0 to 7 in turn, in the slots that the request port and
   installs leave free, and they join the outgoing queue in P3 behind every
   earlier request. Installs have priority, and a marker waits for room in the
   queue.
#. Wait for all eight marker acknowledgments. Each slice has its own
   acknowledgment place in the engine, set when its marker is injected and
   cleared by the acknowledgment flit.

An acquire round sends one marker with ``sem`` ACQUIRE and scope SYS to each
slice in the same way and waits for the eight acknowledgments. The engine runs
two rounds independently. The round of the request at the port uses ``rid``
``{4'b1000, s}``, and the round of an answered SYS-scope acquire load or atomic
uses ``{4'b1001, s}`` and is injected first when both have a marker ready.
While any marker waits for injection, the request port is not ready.

A round records the highest status among its eight acknowledgments. A request
at the port whose rounds did not all answer OKAY is accepted and answered from
P5 with that status, without being issued and without invalidating.

The write count is sufficient for a release because every earlier load of the
warp is already ahead of the markers in the outgoing queue, and a slice
acknowledges a GPU release marker only when the marker commits, after every
earlier request of that channel. Fences other than releases wait for the
request count instead, so that no earlier load of the warp can still be in
flight when a later load is issued past an acquire fence. A CTA-scope fence
needs no flit, because the L1 is the point of coherence for CTA scope.

The flash invalidate of a fence uses the same one-cycle clear as an acquire
load, in the cycle the fence is in P3. Requests accepted after the fence see
the cleared valid bits and stale entries in their own P3.

Tag checks and fault records
----------------------------

A load that is not a GPU or system-scope acquire is checked against the L1's
allocation tags of its sectors, on a hit in P3 and on a miss when its target is
answered. The check mode is the current tenant's ``cfg_check_mode`` when the
request is accepted. A CTA-scope acquire load in ASYNC mode is checked as in
SYNC mode, because acquires always fault precisely.

=======  ===========================================  ==========================
Mode     Response on a mismatch                       Fault record
=======  ===========================================  ==========================
OFF      OKAY with data (no check)                    none
SYNC     TAG_FAULT, no data, fault fields             ``async`` = 0
ASYNC    OKAY with data                               ``async`` = 1
=======  ===========================================  ==========================

The fault fields give the byte address of the lowest faulting sector
(``{line, sector, 5'b0}``), the request's scope and pointer tag, and that
sector's allocation tag.

Acquire loads of GPU and system scope, stores, tag stores and atomics are
checked by the slice, which returns TAG_FAULT with the first faulting sector (``fsect``) and
its allocation tag (``fatag``). The flit's ``async`` bit is set when the slice
performed the faulting access, which happens only for a store in ASYNC mode. The
L1 turns such a response into an SM response and a fault record as follows.

=========================  ======================================  ====================
Flit                       SM response                             Fault record
=========================  ======================================  ====================
TAG_FAULT, ``async`` = 1   OKAY (the slice performed the store)    ``async`` = 1
TAG_FAULT, ``async`` = 0   TAG_FAULT with fault fields             ``async`` = 0
=========================  ======================================  ====================

The L1 reads no check mode for these requests. The answer and the record follow
the decision that the slice took with its own read of the mode, so a
``CHECK_MODE`` write while the write is in flight gives one outcome or the
other as a whole. Every record carries the request's ``op``.

The L1 has one pending fault record register toward the fault unit. A fault
that finds it full waits. A hit in P3 holds P1 to P3 and the request port
until the register is empty, and a target or acknowledgment that needs a record
is not chosen while the register is full. No record is dropped. The fault unit
drains a record within sixteen cycles, so the wait is bounded. The response
offers look only at the register, so a response that needs a record can lose
it to a hit in P3 in the same cycle and then waits for the register.

Response port
-------------

The response port has no ready and carries one response per cycle. P5 (hits,
sync faults of hits and REQ_ERROR) always wins. Otherwise targets and
acknowledgments take turns. The target slots and the acknowledgment slots each
offer one candidate from a register, picked round-robin a cycle ahead, so a
load answered from a line buffer appears on the port four cycles after its last
fill flit at the earliest. When one of them is left waiting, the request port
is not ready in the next cycle, which frees a response slot six cycles later.

Responses other than OKAY carry ``sectors`` = 0, zero data and zero
``atags``. OKAY load responses carry the requested sectors, the data of those
sectors at their line positions with every other sector zero, and their
allocation tags. Write acknowledgments carry ``sectors`` = 0.

Outgoing queue
--------------

Misses, second flits of pending lines, writes and markers are placed in one 8-entry
in-order descriptor queue in P3. The serializer turns a descriptor into one or
two flits and presents one flit per cycle on ``m_xreq``, holding it until it is
taken. While ``cfg_tenant_hold`` of the current tenant is set, no new request
is launched. A flit already presented stays presented, and the second flit of a
store always follows its first. ``tenant_idle[t]`` is low only for the current
tenant, while a flit is presented or a request taken by the crossbar has not
had its last response flit. Requests held in the queue do not count.

A descriptor is split in two parts when it is pushed. The 68 bits of operation,
line, sectors, IDs and halves are kept in flops, because the serializer decodes
the head every cycle. The payload (byte enables and data of both halves, 1,152
bits) is written with the push into a ``wbl_rf_1r1w`` register file of 8
rows, laid out as the two flit payloads side by side. Loads and markers write a
zero payload. The head row is read in the cycle in which the serializer loads
the flit's header register. The read register of the file then holds the payload
while the flit is presented, and only the half select lies between it and
``m_xreq_flit``. A flit therefore still leaves two cycles after its descriptor
is pushed in P3. The two ports never name one row in a cycle, because the head
is read only while the queue holds it and a push needs a free row. Store and
atomic data are held nowhere else in the L1, which is why the queue does not
point into the line buffers for its payload.

=====================  =====  =====  =====================================================
Storage                Rows   Bits   Implementation
=====================  =====  =====  =====================================================
Descriptor fields      8      68     Flops, read by the serializer every cycle
Descriptor payload     8      1152   ``wbl_rf_1r1w``, read into its output register with
                                     the flit header
Flit header            1      75     Flops, the output register of ``m_xreq_flit``
=====================  =====  =====  =====================================================

Request port
------------

``s_req_ready`` is high when all of the following hold:

* ``rst_n`` and ``enable`` are high,
* the request's tenant is the current tenant, or the request is malformed,
* each of the miss entries, target slots and acknowledgment slots has at least
  five free, and the outgoing queue has room for five descriptors,
* P1 to P3 are not held for a fault record,
* no install is waiting,
* no marker is waiting for injection,
* no response was left waiting in the previous cycle,
* the request does not need the scope engine, or the engine has finished its
  steps for it.

The reserve of five covers the requests in P1 to P3, the one being accepted
and one cycle of lag in the registered counts, so P3 never finds a resource
missing. The ready output depends combinationally on ``s_req_tenant`` and on
every field of the malformed check. A request held by the scope engine must
stay presented, unchanged, until it is accepted.

A request is accepted in the first cycle that ``rst_n`` and ``enable`` are
both high.

Tenant switch
-------------

A well-formed request whose tenant differs from the current tenant waits. When
every request of the SM has been answered, no miss entry or acknowledgment slot
is in use, the outgoing queue is empty, the scope engine is idle and the fault
record register is empty, the L1 flash-invalidates and takes the new tenant in
one cycle. The waiting request is accepted in the next cycle. The current tenant
is 0 after reset.

A malformed request of another tenant does not wait and causes no switch. It is
accepted like a request of the current tenant and answered REQ_ERROR, and the
L1's lines, its current tenant and its outstanding requests are left as they
were.

Requests answered with REQ_ERROR
--------------------------------

The L1 answers the following with REQ_ERROR from P5, without issuing anything.

Malformed requests:

* LOAD with an empty sector mask, or with ``sem`` RELEASE or ACQ_REL,
* LOAD or STORE with a byte enable outside its sector mask,
* STORE with no byte enable set, or with ``sem`` ACQUIRE or ACQ_REL,
* TAG_STORE with an empty sector mask, or with ``sem`` ACQUIRE or ACQ_REL
  (``be`` of a tag store is ignored),
* ATOMIC whose byte enables are not exactly one naturally aligned element of
  4 bytes (8 bytes when ``amo_wide`` is set), or whose sector mask is not the
  element's sector,
* ATOMIC with ``amo_op`` 11 to 15, or FADD with ``amo_wide`` set,
* FENCE with ``sem`` RELAXED,
* ``op`` 5 to 7, ``scope`` 3.

A request that the scope engine held is answered from P5 with the status of its
markers instead when a marker was not answered OKAY (see the scope engine).

Reset
-----

``rst_n`` is synchronous. Every control flop is reset: the valid bits, the
victim pointers, the pipeline valid bits, the entry, target and
acknowledgment state, the queue, the current tenant and the output valids.
RAM contents, line buffer registers and payload registers are not reset and
are never used before they are written. During reset and while ``enable`` is low,
``s_req_ready`` is low. Flits in the crossbar at reset must be discarded with
it, because their entries and slots no longer exist.

Ports
-----

=======================  =======  =====  =====================================================
Port                     Dir      Width  Meaning
=======================  =======  =====  =====================================================
``enable``               in       1      Slices have finished their reset walk
``cfg_sm_index``         in       4      Number of the SM, tied to a constant at the top
``s_req_*``              in              SM request (``ready`` out), widths as the top
``m_rsp_*``              out             SM response, no ready
``m_xreq_valid/ready``   out/in   1      Request flit handshake
``m_xreq_flit``          out      651    Request flit
``s_xrsp_valid``         in       1      Response flit, always accepted
``s_xrsp_flit``          in       554    Response flit
``m_fault_valid/ready``  out/in   1      Fault record handshake
``m_fault_rec``          out      67     Fault record
``cfg_check_mode``       in       16     Check mode per tenant
``cfg_tenant_hold``      in       8      No new request of that tenant into the crossbar
``tenant_idle``          out      8      No request of that tenant in the crossbar or a slice
=======================  =======  =====  =====================================================

The ``rid`` of a request flit is ``{2'b00, entry}`` for a load,
``{2'b01, slot}`` for a write or atomic, ``{4'b1000, slice}`` for a marker of
the request at the port and ``{4'b1001, slice}`` for a system-acquire marker
of an answered load or atomic.

Verification
------------

The unit testbench (``dv/l1``) drives the L1 alone. A crossbar and slice model
answers request flits from a memory image of data and allocation tags with
random delays, one response flit per cycle, and interleaves responses of
different requests. It applies a write when its last flit arrives and reads a
load's sectors at the same point, as a slice that orders its channel would. It
checks stores, atomics and acquire loads against its own tags in the tenant's
mode, performs atomics with the operation table of the interface, and
acknowledges release and system-acquire markers (OKAY, or a chosen status). For every warp it checks that a marker arrives
only after all the warp's earlier writes have been acknowledged, that each
release sends exactly one marker to each slice, and that a GPU release store or
fence is issued or answered only after all eight marker acknowledgments. A
system-acquire marker of an answered acquire must follow its OKAY answer flit,
every SYS-scope acquire that succeeds must be answered after eight
acknowledged acquire markers, and one that fails must send none. A CTA
or acquire fence must be answered after every earlier request of its warp. A
reference model written from this specification computes the expected
response of every request when the L1 accepts it, from a second image updated
in SM port order, and lists the fault records that must appear. Writes made
behind the L1's back (as by another SM) are allowed to be missed until an
acquire responds or the tenant changes. The bound checker ``wbl_l1_chk``
asserts the handshakes, no more responses of an ID than requests of it,
every request answered at a tenant switch, back-to-back store
flits, the tenant hold, tenant idle, reserved landing places for fills and
acknowledgments, one live entry per line, a stale state for every entry after a
flash, the single-port rule of the arrays, a line present in at most one way,
the queue bound, a bounded stall and
that a held system acquire is answered only after its marker round.
``wbl_l1_miss_chk`` keeps a register copy of the line buffers and compares
every response and install line with it, and ``wbl_l1_tgt_chk`` compares the
readiness and fault need of every valid target slot with the entry state in
every cycle. ``wbl_l1_queue_chk`` keeps the pushed descriptors in order and
checks the head's fields and the payload read for it against them, the count,
reads and pops only of a held head, and that the register file is never read
and written in one row.

==================  ===================================================================
Test                Covers
==================  ===================================================================
smoke               Load, store, load, hit
hit_latency         32 hits one per cycle, each answered in six cycles
merge               Five loads merged into one entry, three flits, no sector twice
partial_hit         Hit sectors copied, one flit for the rest, one answer
copy_race           Store in the cycle after a partial hit, before its copy lands
stale_write         Miss, store, load on one sector from two warps, data and tag variants
stale_acquire       Pending entry and valid lines across a GPU and a system acquire
flash_fill          Fill flits swept across the flash of an acquire
contention          Hits, fills and acknowledgments competing for the response port
tenant_switch       Switch waits for the drain, no hit across tenants, tenant idle
malformed           Every malformed request, atomic element and opcode rules, nothing
                    issued
malformed_release   Malformed release store, tag store and atomics of a warp with a slow
                    store outstanding: answered REQ_ERROR before the store's
                    acknowledgment, no marker, write count unchanged
malformed_tenant    Malformed requests of other tenants while a load is held: answered
                    REQ_ERROR at once, no switch or flash, a later hit in 6 cycles
tag_sync            Hit and fill tag faults in sync mode, record register full
tag_async           The same in async mode
acquire_fault       Acquire TAG_FAULT leaves lines valid, BUS_ERROR lines
store_fault         Store faults in each mode, one- and two-flit stores, tag store first
store_mode_flip     Check mode changed between SYNC and ASYNC while a faulting store waits
                    for its answer, which with its record follows the slice's mode
acquire_async       CTA-scope acquire hit and miss faults in ASYNC mode, GPU acquire
release_wait        GPU release store waits for a slow earlier store, release tag store,
                    CTA release store
release_markers     Eight markers with spread delays, release and acq_rel fences
sys_release         System release store, tag store and fence after a slow store, marker
                    scope
sys_acquire         System acquire load across a pending entry and valid lines, TAG_FAULT
                    in SYNC and ASYNC mode with no marker, system acquire and acq_rel
                    fences
sys_refused         Acquire markers answered REQ_ERROR: load, fence and atomic answered
                    REQ_ERROR, nothing invalidated
atomics             Every opcode, 4 and 8 bytes, both halves, CAS hit and miss, touched
                    sector invalidated, live entry made stale, TAG_FAULT in both modes,
                    BUS_ERROR
atomic_order        Release atomic after a slow store, GPU acquire atomic, SYS acq_rel
                    atomic, faulting acquire atomic
fence_acquire       CTA fences wait for a slow load and send nothing, GPU acquire fence
                    invalidates
hold                Tenant hold keeps every flit out, held requests count as idle
enable              Port closed while enable is low, open in its first cycle
reset_mid           Reset under random traffic, request accepted in the first cycle after
random_*            Random mix on fixed seeds, 60 % ready on ``m_xreq``, fences,
                    releases and atomics of every scope, some with tenant switches
==================  ===================================================================

The measured hit latency is printed as ``L1_HIT_LATENCY 6``.
