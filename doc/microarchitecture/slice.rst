L2 slice
========

A slice (``wbl_slice``) owns one memory channel. It takes request flits from the
request crossbar into per-tenant channel buffers (``wbl_slice_ingress``), runs every
request through an eight-stage pipeline that is the only place where cache state
changes, and hands responses to a per-destination egress buffer
(``wbl_slice_egress``). Misses, write-backs, the tag cache and the AXI4 port sit on
the memory side (``wbl_l2_mem``). The cache holds 256 sets of 16 ways with 128 B
lines in four 32 B sectors. Each line carries its sixteen allocation-tag bits beside
its sector state.

.. list-table:: Slice modules
   :header-rows: 1

   * - module
     - contents
   * - ``wbl_l2_pipeline``
     - the pipeline with its tag, data and MSHR state, in two halves
       (``wbl_l2_lookup`` and ``wbl_l2_back``) beside the probe engine.
       ``wbl_slice`` connects it to the ingress, the egress and the memory side
   * - ``wbl_l2_lookup``
     - S0 to S3 with the tag RAM and the MSHRs (``wbl_l2_pipe_front``,
       ``wbl_l2_tags``, ``wbl_l2_mshr`` and the quota register)
   * - ``wbl_l2_back``
     - S4 to S7 with the data RAMs and the system-scope counters
       (``wbl_l2_commit``, ``wbl_l2_sys``, ``wbl_l2_resp`` and ``wbl_l2_data``)
   * - ``wbl_l2_pipe_front``
     - S0 to S3: slot select, tag read, tag write port and forwarding, way compare,
       victim choice
   * - ``wbl_l2_commit``
     - S4: merge of the two decisions below, every state change, squash, the S5
       slot register and the counter events
   * - ``wbl_l2_commit_pick``
     - S4 decision of picks, maintenance, probe and walk slots
   * - ``wbl_l2_commit_entry``
     - tag entry written by a pick, maintenance, probe or walk slot, formed beside
       the decision
   * - ``wbl_l2_commit_drain``
     - S4 decision of install, tag-line allocation and answer slots
   * - ``wbl_l2_commit_amo``
     - operand slots of parked atomics, the element of an atomic pick, the S5
       operand registers and the hold of a line whose atomic result goes around
       the L2
   * - ``wbl_l2_wake``
     - per-tenant wait reason and channel wake
   * - ``wbl_l2_resp``
     - S5 to S7: data RAM access, store merge, write-back push, response flits
   * - ``wbl_l2_amo``
     - atomic operand registers, the far-atomics ALU (``wbl_atomic_alu``), element
       write-back to the data RAMs or the write-back buffer
   * - ``wbl_l2_amo_slots``
     - eight operand slots of parked atomics, written and read by the commit
   * - ``wbl_l2_tags``
     - tag RAM (per way two one-read one-write register files of 128 rows, for
       even and odd sets, each 52-bit entry padded to 64 bits), tree pseudo-LRU
       flops, reset walk
   * - ``wbl_l2_data``
     - data array of 64 single-port RAMs of 256 x 256 bits, RAM (sector, way)
   * - ``wbl_l2_mshr``
     - 96 miss status holding registers, target slots, line read issue. It contains
       the fill buffer (``wbl_l2_mshr_fill``), the drain offer
       (``wbl_l2_mshr_drain``), the registered query (``wbl_l2_mshr_query``) and the
       allocation choice (``wbl_l2_mshr_alloc``)
   * - ``wbl_l2_sys``
     - per-tenant system scope state: system writes in flight, release marker
       targets, system epoch, walk pointer
   * - ``wbl_l2_sys_markers``
     - system-acquire markers parked behind a walk, answer slot offer
   * - ``wbl_slice_probe``
     - four host probe entries, probe slot offer, line block, write tracking check

The local line ``LL`` is the line address without its three hashed bits. The set is
``LL[7:0]`` and the address tag is ``LL[29:8]``.

Pipeline
--------

The pipeline never stalls. Each cycle S0 places one slot, or none, and every slot
moves one stage per cycle. A request that cannot finish at commit squashes itself
instead of waiting in place.

.. list-table:: Pipeline stages
   :header-rows: 1
   :widths: 8 14 78

   * - stage
     - name
     - work
   * - S0
     - select
     - Chooses the slot source in priority order: store gap, MSHR drain slot (install,
       tag-line allocation or answer), host probe, marker answer, ingress pick (a
       request or a walk step). No pick is taken in the slot right after a load of both halves, and
       neither a pick nor a drain slot in the five slots after an atomic pick. Charges
       every slot that is not a pick to its tenant on ``s_charge``.
   * - S1
     - tag read
     - Reads the 16 way entries of the set. Compares the local line with the 96 MSHR
       lines. Issues the tag-cache lookup. Compares the line with the tenant's system
       window. The write port writes the entry committed in the cycle before.
   * - S2
     - compare
     - Replaces the entries written in the S1 and S2 cycles, then the 16-way address
       compare, invalid ways, victim candidates. Encodes the MSHR match. Registers the
       tag-cache hit, pending and allocate-permission bits.
   * - S3
     - tag-cache data
     - Selects the matching way and its entry. Chooses the victim. Compares the
       writes committed since S2 with the hit and victim ways. Registers the tag-cache
       tags, the check mode of the slot's tenant and the byte enables reduced per
       sector.
   * - S4
     - commit
     - Decides the outcome and issues every state change (see below).
   * - S5
     - data read
     - Enables the data RAMs: reads for answers, victims and read-modify-write, writes
       for fills.
   * - S6
     - data out
     - Takes the RAM data, merges store bytes and writes them back, pushes to the
       write-back buffer, builds the response flits.
   * - S7
     - response
     - Pushes the response (one or two flits) into the egress buffer.

A pick in S0 reaches the egress push seven cycles later. The smoke testbench measures
15 cycles from the cycle a load flit is queued at the slice input to the cycle its
second response flit leaves the egress, on an unloaded hit with the egress grant given
at once.

Slot kinds
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - kind
     - source
     - tag RAM in S1
     - data RAMs in S5
   * - pick
     - ingress
     - read
     - as the commit decides
   * - install
     - MSHR with its fill data present
     - none (lookup in the tag cache only)
     - write of the fetched sectors, read of the others
   * - tag-line allocation
     - MSHR waiting for a way for its tag line, after a tag event
     - none (lookup in the tag cache only)
     - none
   * - answer
     - MSHR with parked loads
     - none
     - read (allocated line) or none (data from the fill buffer)
   * - store gap
     - the slot right after every store pick, the five slots after every atomic pick
     - none
     - none
   * - walk step
     - ingress, a pick of a tenant whose system walk runs
     - read
     - none
   * - maintenance
     - ingress, when the deficit round-robin grants the maintenance walker
     - read
     - read of the dirty sectors of a line being flushed
   * - probe
     - host probe entry in the issue state
     - read
     - read of the dirty sectors that are written back
   * - marker answer
     - parked system-acquire marker that a flip has covered or whose walk has ended
     - none
     - none

The egress writes one flit per cycle beside its read, so a full-line load answered
every cycle would fill its pending queue, drop ``space_ok`` and squash. The slot
after a pick of a load of both halves is therefore never a pick (a drain slot may use
it, otherwise it stays empty and is charged to that tenant), and
a stream of full-line hits runs at the egress rate of one flit per cycle.

Slot choice and pick handshake
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

S0 chooses the source of its slot from the MSHR drain offer (``d_valid``) and
from flops. The store and atomic gaps are held
in one register (``hold_reg``), the gap after a load of both halves in another
(``after_line_reg``), and the probe engine offers its next probe from a register.
The pick ready that follows from the choice (``s_pick_ready``) goes no further than
the control of the ingress skid, and the slot charges on ``s_charge`` are
registered in the ingress before they reach the deficits.

The ingress keeps its picks in a two-entry skid. The arbiter runs in every cycle
that starts with a free entry, so the deficits, the read pointers and the bank RAM
addresses never wait on the pick ready. A pick made in cycle t is offered from
t+1, from the RAM output while it is the newest entry and from the entry's own copy
of the RAM output after that. The head is taken in a cycle in which
``m_pick_valid`` and ``s_pick_ready`` are both high, and a new pick is placed
behind the entries that stay, so the picks of a channel leave in pick order. With
S0 open in every cycle the head is taken and refilled each cycle. After a cycle
that takes no pick the skid is full, makes no pick in the next cycle, and offers
its two entries back to back, so one pick per cycle is kept.

.. list-table:: Registers of the pick handshake
   :header-rows: 1

   * - register
     - block
     - loaded in cycle t with
     - used in cycle t+1 by
   * - ``hold_reg``, ``after_line_reg``
     - pipeline front
     - the gaps after the slot placed in t
     - the slot choice
   * - ``offer_valid_reg``, ``offer_index_reg``, ``offer_local_reg``
     - probe engine
     - the lowest entry that may issue, other than the one offered, when the
       offer is empty or taken in t
     - the slot choice and the S0 header
   * - ``entry_*_reg``, ``head_reg``
     - ingress
     - the pick of the arbiter in t, behind the entries that stay
     - the pick offer, and the arbiter enable (a free entry)
   * - ``charge_valid_reg``, ``charge_tenant_reg``
     - ingress
     - ``s_charge`` of t
     - the deficits
   * - ``squash_valid_reg``, ``squash_tenant_reg``
     - ingress
     - ``s_squash`` of t
     - the removal of stale reads from the skid
   * - ``sq_valid_reg``, ``sq_tenant_reg``
     - pipeline front
     - the squash at commit in t
     - the kill of the pick in S1

The ingress sees a squash only through a register, because the commit decision
behind it leaves no time for the pick handshake. A read of tenant t offered in the
squash cycle can therefore still be taken by S0, and the front kills it in S1 from
its own registered copy of the squash (``sq_valid_reg``), like the younger picks
of t in S1 to S3. Reads of t still in the skid in the next cycle, including one
picked in the squash cycle, used the old read position and are removed there.
Walk steps and maintenance picks are never removed or killed. The channel's read
pointer is set to ``s_squash_slot``, so the removed and killed picks are made
again when the channel is awake, and they return no credit because they never
commit. A channel that goes to sleep therefore has no pick in the skid from the
cycle after the squash. Removed and killed picks stay charged to their tenant. A
pick killed in S1 still makes its S1 tag read, MSHR match and tag-cache lookup,
as every pick killed there does. A probe is offered from the cycle after its
entry enters the issue state, and the next probe is loaded into the offer in the
cycle the offered one is taken, so probes can be placed back to back.

Tag RAM write port
~~~~~~~~~~~~~~~~~~

Tag RAM writes take no slot. The commit registers its write (set, 16-bit way mask and
entry), and the write port of every way writes it in the next cycle beside the S1
read. The RAM is built from register files with one read and one write port
(``wbl_rf_1r1w``, on ``fakeregfile_128x64`` macros), even and odd sets in separate
128-word banks, and a read of the word written in the same cycle returns the old
entry. A slot therefore misses up to four writes in its entries:

.. list-table:: Tag write seen by a younger slot
   :header-rows: 1
   :widths: 35 65

   * - write committed while the slot is in
     - handling
   * - S0 or S1
     - the entry is replaced in S2 from the port's register or its one-cycle copy,
       matched by set and way, before the compare
   * - S2 or S3
     - compared in S3 with the slot's hit way, its victim way (a maintenance slot's
       chosen way, a walk step's old ways) and its line. A match marks the slot
       stale, so it squashes at commit and replays

A write to another way of the set that does not put the slot's line in that way leaves
the slot alone. A maintenance slot or walk step carries only its set number, so only
picks and probes make the line compare, and those two kinds are marked by writes of
their watched ways alone. The
checker of ``wbl_l2_pipe_front`` keeps the pending bits of every way as written through
the port and asserts that no pick writes a pending way.

Tag RAM entry
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 21:0
     - address tag ``LL[29:8]``
   * - 24:22
     - owner tenant
   * - 28:25
     - sector valid
   * - 32:29
     - sector dirty
   * - 48:33
     - allocation tags, sector s at ``[33+4s +: 4]``
   * - 49
     - system-attribute line
   * - 50
     - system epoch of the owner at allocation
   * - 51
     - pending (an MSHR is filling this way)

A way matches when its tag equals the request's and it has a valid sector or is
pending. A valid way that is not pending, has the system bit set, holds no dirty
sector and whose epoch bit differs from its owner's current system epoch is an old
line. It never matches and
counts as an invalid way for the victim choice. A tag write carries a 16-bit way
mask, so a walk step can clear several ways of a set at once. After reset the tags module writes zero entries into all 256 sets, one set
per cycle, and holds ``ready`` low until the walk ends. The pipeline takes no slot
before ``ready``. Each of the 32 banks holds its own copy of the walk flag and of its
walk write, loaded from the next count, so that its write enable comes from a flop
of its own.

Commit
------

Commit handles one slot per cycle and is the only stage that changes the tag RAM,
the replacement state, the MSHRs, the tag cache, the write-back buffer and the
egress reservations. A pick either commits (``s_commit`` returns its credits, in pick
order per tenant) or squashes. Every answer reserves its egress flits at commit, and
the response is pushed three cycles later (seven cycles later for an atomic that is
performed).

Loads
~~~~~

A load hits when the line is present, not pending, and every requested sector is
valid. It reads those sectors and is answered with the line's allocation tags. A
system-scope acquire load of a system-attribute line never parks and counts only the
line's dirty sectors as valid, so it reads every other sector from memory through an
MSHR of its own.

A line in the window of the request's tenant that is not that tenant's own clean
system line (another tenant filled it, or another tenant has written it since) may
be older than the tenant's last system acquire. For loads and atomics of that tenant
only its dirty sectors count as valid, and such a request never parks on another
tenant's MSHR of the line. Another tenant's dirty data is therefore always seen
and never read again from memory. Like every GPU- or system-scope
acquire load it is tag-checked at the slice.

A load to a line with a live MSHR parks in one of the MSHR's four target slots. It
squashes instead when the slots are full, the MSHR is a tag-only or stale MSHR, or
the load is a system-scope acquire load of a system-attribute line.

The commit stage reads the queried MSHR (every ``q_*`` output, with the head of its
target list ``q_head``) from registers. The query is taken in S3 for the index that
S4 will hold (``s4_mid_early`` of the front, or the entry allocated in that cycle
when ``s4_mid_alloc`` is set). The registers are loaded with the entry's state as
the clock edge leaves it, so the changes of that cycle are forwarded into them:
the allocation, park, answer, free, install, rearm and entry rewrite that S4
commits, the fill and tag fill that arrive, and an epoch flip. The MSHR checker
asserts that the registered state equals the live entry. The allocation tags of an
entry allocated in that cycle are the one exception, because they are defined only
once the entry is installed.

Otherwise the load misses and allocates an MSHR, provided the tenant is below its
``cfg_quota`` and an entry is free (its four reserved entries first, then the 64
shared ones). The way is chosen at commit:

* a present line keeps its way and fetches its invalid sectors,
* an absent line takes the victim way chosen in S3, or is served without allocation
  when no way qualifies.

A way qualifies when it is in the tenant's way mask, is not pending, and is invalid,
owned by the tenant, or owned by a tenant whose way mask does not contain it. The
victim is the lowest qualifying invalid way, otherwise the way the tree pseudo-LRU
points to, with each tree decision turned toward the half that has a qualifying way.
A dirty victim reserves a write-back entry at commit. Its dirty sectors are read in
S5 and pushed in S6 with sector strobes. The new entry is written pending. The MSHR
reads the halves that hold the line's invalid sectors (a whole line for an absent
line) through ``s_rd``.

The tags of the line come from the tag cache. A lookup hit gives them at once. A
tag line that is absent is allocated as pending with ``s_tca`` for this MSHR, and a
tag line already pending is waited for. When the lookup is refused (the tenant already
has a pending tag line in that tag-cache set, the set has no free way, or the lookup
was turned away), the load still takes its MSHR and parks, and its channel goes on.
Such an MSHR waits for its tag line as described in `Tag-line allocation`_.

Acquire loads at GPU or system scope are checked against the line's tags when the
tenant's check mode is not OFF. A mismatch is answered TAG_FAULT with the first
faulting sector and its tag, with no data, whatever the mode.

Stores
~~~~~~

A store is checked against the line's tags when the line is present, otherwise
against the tag cache, before anything changes. The check uses the check mode of the
request's tenant and compares the pointer tag with the tag of every sector that has an
enabled byte.

.. list-table:: Store acknowledgment
   :header-rows: 1
   :widths: 20 30 50

   * - check mode
     - store
     - acknowledgment flit
   * - OFF, or no mismatch
     - performed
     - OKAY
   * - SYNC, mismatch
     - not performed
     - TAG_FAULT, ``fsect`` and ``fatag``
   * - ASYNC, mismatch
     - performed
     - TAG_FAULT with ``async`` set, ``fsect`` and ``fatag``

``fsect`` is the lowest mismatching sector and ``fatag`` its allocation tag. The
mode is read once, as the slot enters S4, and the ``async`` bit of the flit carries
the decision to the L1, which answers such a fault OKAY to the SM and reports it as
a fault record. Every other flit has ``async`` clear. A store performs as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - action
   * - present line, valid sector
     - read-modify-write of the data RAM, sector made dirty
   * - present line, invalid sector fully written
     - written, made valid and dirty
   * - present line, invalid sector partly written
     - written around through the write-back buffer with byte strobes
   * - absent line, every written sector fully written, a way qualifies
     - allocated valid and dirty without a fetch, tags from the tag cache
   * - absent line, otherwise
     - written around with byte strobes
   * - system-attribute line
     - present sectors updated, whole store written through (``s_wbb_push_sys``),
       the line never becomes dirty and is never allocated by a store

A store is acknowledged when performed. It needs one egress flit and, when it writes
to memory, one write-back entry.

Tag stores
~~~~~~~~~~

A tag store needs its tag line in the tag cache. It updates the line's tag bits when
the line is present and writes through with ``s_tcu``. It is not tag-checked.

Tag-line allocation
~~~~~~~~~~~~~~~~~~~

An MSHR whose tag line was refused at its allocation is marked waiting. It issues no
line read, so no fill ever waits in the fill buffer for a tag line that is not being
fetched. A waiting MSHR becomes ready to try again on any tag-line completion
(``m_tcf_valid``), on any room pulse of its tenant (``m_tcl_room``: its victim slot
freed, a fresh line ended, or a way made clean while its slot is held), and when its
own lookup was refused (``m_tcl_wake`` in the cycle of its commit) or a completion or a
room pulse of its tenant fell in the four cycles before the commit, which its lookup
may have missed. A refusal wakes only the MSHR it was made for, because waking every
waiting MSHR of the tenant let their allocation slots refuse one another without end.
Neither a refusal nor a failed retry causes a completion or a room pulse, so each such
event retries every waiting MSHR at most once. A ready MSHR is offered as a
tag-line allocation slot after installs and answers, and the slot is charged to the
MSHR's tenant.

The slot looks up the tag cache like a pick and changes state only at commit, so the
tag cache sees it in pipeline order with every other lookup.

.. list-table:: Tag-line allocation at commit
   :header-rows: 1
   :widths: 35 65

   * - lookup result
     - action
   * - tag line present
     - tags available, the line read is issued
   * - tag line pending, or completed since the lookup
     - the MSHR waits for that fetch, the line read is issued
   * - allocation allowed
     - ``s_tca`` allocates the tag line for this MSHR, the line read is issued
   * - refused
     - the MSHR waits for the next event

Other loads and atomics of the line park on a waiting MSHR as on any other.

Tag-only MSHRs
~~~~~~~~~~~~~~

A store that needs the tags of an absent line, or a tag store, whose tag line is not
in the tag cache allocates a tag-only MSHR for its line and squashes. The MSHR fetches
the tag line (or waits for the fetch already pending, or for a way as above when the
lookup was refused), reads no data and takes no target. Every later request to the
line waits on it. The store's channel sleeps until a tag line arrives, or until its
MSHR is done in another way, and then replays the store, which finds its own MSHR. A
tag-only MSHR can be done without any tag-line completion, when its allocation slot
finds the tag line present or when another tenant's refusal ends a wait for a foreign
fetch. Such an MSHR wakes its own tenant's channel one cycle later (``tag_ready_wake``),
because under a stream of tag stores the lookups are refused for op-queue room while
their tag lines stay present, and no fetch follows that would wake the channel. If the
tag line is now present the store proceeds and frees the MSHR in the same commit. If the tag read failed the store is answered
BUS_ERROR and the MSHR is freed. If the tag line is still missing the MSHR is rearmed.

A tag store to a present line is handled the same way, and its line's tag bits change
only when it replays. The store's own channel therefore waits for one tag-line round
trip, and an acquire load behind it on that channel cannot read the old tags. Updating
the line at once and parking only the tag-cache merge would free the channel, but it
needs a store of parked merges per tag line that is applied before any MSHR waiting on
that tag line reads its tags, which the tag cache does not have. The wait is charged
to the storing tenant alone.

Atomics
~~~~~~~

An atomic is performed on its line in the slice. It hits when the line is present, not
pending, and the element's sector is valid. It is tag-checked first whenever the
tenant's check mode is not OFF, against the line's tags, the tag cache's for an
absent line, or the fill's tags when it has parked. A mismatch is answered TAG_FAULT
with ``fsect`` and ``fatag`` in SYNC and ASYNC mode alike, and the element is not
changed.

.. list-table:: Atomic at commit
   :header-rows: 1
   :widths: 35 65

   * - case
     - action
   * - tag mismatch, tags known
     - TAG_FAULT, no update
   * - hit
     - sector read in S5, sector made dirty, answer reserved
   * - hit on a system-attribute line
     - as a hit, but the sector stays clean and the result is written through
       (``s_wbb_push_sys``), so a write-back entry is reserved at commit
   * - line with a live MSHR that accepts it
     - operands parked in a target slot, no answer yet
   * - line with a live MSHR that does not accept it
     - squash, wait for a freed MSHR or operand slot
   * - miss
     - MSHR allocated with the atomic as its first target, as for a load miss. The
       MSHR takes a way when the line is present or a way qualifies, and none
       otherwise
   * - no operand slot free
     - squash, wait for a freed MSHR or operand slot

The operands of a parked atomic (opcode, width, element, operand, compare value and
the line's system attribute) are held in one of eight operand slots
(``wbl_l2_amo_slots``), and its target slot holds the slot number, the routing fields,
the element's sector, the pointer tag and the tag-check flag. The target also records
whether the result goes to memory, which is the case on a system-attribute line and
on an MSHR without a way.

A live MSHR accepts an atomic when it is not tag-only and has a free target slot, and
in addition:

* with a way, when it has not installed its line yet, or it already holds an atomic,
* without a way, when it holds no atomic yet.

A load is not parked behind an atomic on an MSHR without a way, because the answers of
such an MSHR come from the fill buffer, which the atomic does not update. The load
waits and misses again once the MSHR is freed, and its read is ordered behind the
atomic's write-around by the write tracking of the memory side.

The MSHR is freed when the atomic's answer slot commits, six cycles before the result
is pushed to the write-back buffer. The commit therefore keeps the line held for those
six cycles (``around_hold_reg``), and every pick of the line that reaches commit while
it is held squashes and sleeps on the line, to be woken when the hold ends. A later
request of the line thus cannot read memory or write the line before the atomic's
result is in the write-back buffer. Only one such hold is needed, because a slice
performs at most one atomic every six cycles.

A parked atomic is performed in its own answer slot, in target order, so loads parked
before it see the fill data and loads parked after it see its result, and several
atomics on one MSHR each see the result of the one before. The install slot never
answers an atomic. When the head target is an atomic, the answer slot reads the
element's sector from the installed way in S5, or takes the fill data that the slot
carries down from the fill buffer when the MSHR has no way, and runs the ALU as a hit
does. A parked atomic whose result goes to memory is offered only while its tenant has
write-back space, and the entry is reserved at the commit of the answer slot. A read
error on data or tags answers it BUS_ERROR once, and the atomic is not performed.

An MSHR with a way that holds an atomic keeps its way pending after the install. The
install does not rewrite the tag entry. It keeps the fetched sectors and tags in the
MSHR's copy of the entry, and each performed atomic adds its sector's dirty bit there.
The commit that answers the last target writes the entry with the pending bit clear.
The pending bit keeps the way out of every victim choice while atomics still write
it.


The hit path runs past S7. S6 selects the element from the RAM output and loads the
ALU operand registers, so every ALU input comes from a flop. The ALU returns the new
value three cycles later, in S10. In that cycle the element is merged into a copy of its
sector taken in S6 and the whole sector is written back, and the answer is loaded
into the S7 push registers and pushed in S11.

.. list-table:: Atomic pick at cycle t
   :header-rows: 1
   :widths: 15 85

   * - cycle
     - work
   * - t + 4
     - commit, egress reservation of one flit, dirty bit queued
   * - t + 5
     - sector read
   * - t + 6
     - element select, sector copy, ALU operands registered
   * - t + 7 to t + 10
     - ALU
   * - t + 10
     - sector write when ``m_write`` is set, write-back push when the result goes to
       memory, answer registered
   * - t + 11
     - answer pushed

A parked atomic follows the same timing from its answer slot. The write-back push
carries the sector's data with the strobes of the element. A CAS whose compare fails
still pushes its reserved entry, with no strobe set.

The five slots after an atomic pick or an atomic answer slot carry neither a pick nor a
drain slot. The slot
at t + 4 would otherwise write the data RAMs in S6, the slot at t + 5 would use
them in S5, and the slots at t + 3 and t + 4 would push to the egress and the
write-back buffer in the cycles of the atomic.
The next data slot reads the RAMs at t + 11 or later, after the write-back, so the
ALU needs no forwarding path. Only one atomic is in the ALU at a time, and a slice
performs at most one atomic every six cycles.

The answer is one flit with status OKAY, ``sect`` = 0, ``last`` = 1, ``half`` the
element's half and the old value in ``data[63:0]`` (bits 63:32 zero for a 32-bit
element). ``atags`` holds the allocation tag of the element's sector at that sector's
place and zero elsewhere. The tag is taken at commit from the line, or from the MSHR
for a parked atomic, and travels through the ALU with the routing fields. A CAS whose compare fails writes nothing and still returns the old value.

Markers and other operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - flit
     - answer
   * - MARKER, RELEASE, GPU
     - OKAY at commit
   * - MARKER, RELEASE, SYS
     - OKAY at commit once every system write of the tenant accepted before the
       marker has its write response and no atomic of the tenant with a result
       for memory is parked, else the channel sleeps (see `System release`_)
   * - MARKER, ACQUIRE, SYS
     - OKAY at commit, which flips the tenant's system epoch and starts its walk.
       While the tenant's walk runs, the marker is parked and answered later (see
       `System epoch and walk`_).

A write or marker answer is one flit with ``sect`` = 0 and ``last`` = 1. A
TAG_FAULT or BUS_ERROR answer to a load is also a single flit.

System release
~~~~~~~~~~~~~~

The write-back buffer numbers the system writes of each tenant in push order
(``sys_accepted_seq``) and counts their write responses (``sys_done_seq``), which
return in that order because the tenant's system writes share one AXI ID. A write
that has committed but is not yet pushed is counted in flight by ``wbl_l2_sys``.

.. list-table:: System writes in flight
   :header-rows: 1
   :widths: 35 65

   * - write
     - counted in flight
   * - write-through of a store
     - in S5, and in S6 in the cycle of its push
   * - write-through of an atomic (hit or answer slot)
     - in S5, then from S6 to the cycle of its push (``amo_pending_reg``)
   * - parked atomic
     - not counted, the target follows the counters instead

At the marker's first squash its target is the tenant's accepted count plus its
writes in flight, and the marker is answered at commit once the response count has
reached the target. The five free slots after an atomic keep the push order equal to
the commit order, so a write that commits after the marker is numbered after every
write in the target and cannot stand in for one of them.

A parked atomic is numbered only when its answer slot performs it, which can be after
later writes of the tenant. While an atomic of the tenant whose result goes to memory
is parked (``m_through_busy`` of ``wbl_l2_amo_slots``), the marker squashes at commit
and its target is taken from the counters again in every cycle. The operand slot
frees at the commit of the answer slot, one cycle before the atomic is counted in S5,
so the target is also taken again in the cycle after the tenant's last such slot
frees.

Every atomic that holds the marker back was accepted before it. The squash rewinds
the tenant's channel to the marker and the channel sleeps until the release wake, so
no later request of the tenant commits, and none parks, while the marker waits. A
stream of atomics from other SMs of the tenant therefore delays the marker only by
the atomics that reached the slice ahead of it. ``wbl_l2_release_chk`` asserts both
halves of this at commit. No atomic of the tenant parks while its marker waits, and
the marker is answered only after every atomic parked before its first squash has
left its operand slot.

.. list-table:: Release state of one tenant in ``wbl_l2_sys``
   :header-rows: 1
   :widths: 30 10 60

   * - register
     - bits
     - meaning
   * - ``release_wait_reg``
     - 1
     - a system release marker has squashed and waits
   * - ``release_target_reg``
     - 8
     - response count that answers the marker
   * - ``amo_pending_reg``
     - 1
     - a system atomic is between S6 and its write-back push
   * - ``through_last_reg``
     - 1
     - an atomic with a result for memory was parked in the last cycle

Only one atomic is in the atomic unit at a time, so one flag per tenant is enough.
``wbl_l2_sys_chk`` asserts that no system atomic reaches S5 while a flag is set and
that every pushed system atomic was counted.

System epoch and walk
~~~~~~~~~~~~~~~~~~~~~

A system-acquire marker flips the one-bit system epoch of its tenant at commit.
Lines are written with their owner's epoch when they are allocated, so every
system-attribute line of the tenant becomes an old line and misses. The same commit
marks every slot in S1 to S3 stale, because their tag compares used the old epoch,
and marks stale every MSHR of the tenant that fetches a system-attribute line.

A stale MSHR answers the targets already parked on it and takes no new one. A
request that meets it squashes with the line reason and misses again once the MSHR
is freed. Its fill is written into the pending way as usual, so the fill buffer line
is released at the install slot and never holds up the read data channel. The way
stays pending while parked targets read it. The commit that answers the last
target, or the install when none is left, writes the way invalid instead of
installing it. With a read error the way is written invalid at the install. When the
line held dirty sectors before the miss (written by another tenant), the way keeps
those sectors, valid and dirty, instead of being cleared. An
atomic answered from a stale MSHR also writes its result to memory, because the way
it updates is dropped.

The flip also starts the tenant's walk, which clears the tenant's old lines one set
per step from set 0 to set 255. While the walk runs and fewer than four steps of the
tenant are between pick and commit, the ingress offers a walk step as a request of
that tenant to its deficit round-robin, so the walk can use the tenant's whole share
of picks. A granted step takes the next set, is charged to the tenant like a request,
reads no channel buffer, and takes turns with the tenant's own requests when both
are ready. It reads its set in S1. At commit ``wbl_l2_sys`` writes a zero entry into
every old way of the walking tenant with one masked tag write, which is charged to
the same tenant. A step that is stale at commit writes nothing and the walk restarts
at its set, so the later steps already in flight clear their sets and those sets are
read once more.

A step is stale when an epoch flip commits while it is in S1 to S3, or when a slot
just ahead of it writes one of the old ways it clears. The only such write is the
allocation of a request that takes the old way as its victim, since an old way is
invalid to the victim choice and never hits. The way then holds a line of the new
epoch or of another owner and stops being an old way of the tenant. Apart from flips,
the restarts at one set are therefore limited to the tenant's old ways there.

Each tenant counts the restarts of its walk at one set in a row. When the count
reaches four, the tenant claims the slice's single walk hold for that set, and a
second tenant at its limit waits for the hold to be released. S3 marks every pick
of the held set stale, so it squashes at commit, writes no tag and replays. The
hold ends when a step of the holding tenant at that set commits without a stale
mark, or when that walk ends. During the hold the set can still be made stale by
writes that are not picks and by flips: the installs of its sixteen ways, the
slots already past S3 when the hold starts, one step of each other walk, the four
probe entries and the flips of the other tenants. A walk therefore restarts at most
36 times in a row at one set, which ``wbl_l2_sys_chk`` asserts.

The walk ends when the step of set 255 has been taken and no step is in flight. The
epoch does not flip again before that, because a second flip would make the lines
left from two epochs ago match again. A further system-acquire marker of the tenant
that reaches commit during the walk therefore commits without an answer into one of
the parked entries of ``wbl_l2_sys_markers``, and the channel goes on with the
requests behind it. Each SM has two entries, one for each marker round that its L1
can run (the scope engine's and that of an answered acquire), and an entry holds the
tenant and the ``rid`` of the marker. A marker that finds both entries of its SM
taken squashes with the walk reason and the channel sleeps until the walk has ended.

An entry is covered by the first flip of its tenant after it parked. A covered entry,
or one whose tenant's walk has ended, is offered from a register as a marker answer
slot when its tenant has egress room. The slot is charged to the tenant, reads no
RAM and answers the marker OKAY at commit. When the entry is not yet covered, the
same commit flips the epoch and starts the next walk, and that flip covers every
other parked entry of the tenant, so one flip serves every marker that arrived
during the last walk. A marker of the channel that meets no walk flips in the same
way and covers the parked entries too. An answer slot that finds no egress room
leaves its entry parked, and the entry is offered again. A tenant with a parked
entry is busy to the tenant manager. ``wbl_l2_sys_markers_chk`` asserts that a
marker parks only while its tenant's walk runs and that every answer comes with
or after a flip of the tenant that followed the park.

A system line of the tenant that another tenant has written (outside that tenant's
own window, so not written through) holds dirty sectors and is never old. The walk
and the victim choice leave it, and it keeps its data until it is evicted with a
write-back, flushed or probed. Because it never stops matching, no second copy of
the line is allocated, and a later flip cannot make a stale copy match again.

Miss handling
-------------

.. list-table:: MSHR state
   :header-rows: 1

   * - field
     - meaning
   * - tenant, local line
     - owner and line (one live MSHR per line)
   * - way, allocated
     - the pending way, or none for a miss served without allocation
   * - fetched sectors, halves
     - sectors the fill brings, halves read on AXI
   * - tag state
     - present, own fetch (``s_tca`` with this MSHR's id), waiting for another fetch,
       or failed
   * - read pending, data error, data written, installed
     - progress of the data side
   * - tag-only, done
     - tag-only MSHR and its completion
   * - targets
     - four slots in arrival order: source, rid, tenant, sectors, acquire check, pointer
       tag, atomic and write-back flags, operand slot
   * - allocation tags
     - captured at install for the answers

Entries 0 to 31 are reserved, four per tenant (tenant t owns 4t to 4t+3). Entries 32
to 95 are shared. A tenant may allocate while it holds fewer than its ``cfg_quota``
entries. The entry each tenant would get (its lowest free reserved entry, else the
lowest free shared entry) is kept in a register per tenant, loaded with the
allocation and free of the cycle forwarded, so the committing tenant only selects
it (``a_ok``, ``a_id``). Only the quota compare is made live, against the
registered counts. The checker compares the registered choice with one made from
the live entries and asserts that two allocations in a row never take one entry.

Fill beats (``m_fill``) are collected in an eight-line fill buffer. A beat is taken
when it continues a line being collected or a line is free, otherwise it is refused
and offered again by the memory side. At most two lines may belong to misses served
without allocation, because such a line stays in the buffer until its last target is
answered and would otherwise hold up the fills of other tenants. When a line is
complete its MSHR offers an install slot.

The drain slot is offered from a register (``d_valid``, ``d_kind``, ``d_amo``,
``d_id``, ``d_tenant``, ``d_local``, ``d_with_data``), so the front chooses its slot
from flops. Each cycle the register is loaded with the best candidate (installs,
then answers, then tag-line allocations, lowest entry first). The candidates are
chosen twice, with and without the entry offered now, and ``d_take`` only selects
between the two. A taken offer is therefore followed by another one in the next
cycle, and drain slots still run at one per cycle. A pick commit that rearms or
frees the entry being loaded drops the offer for one cycle. An entry whose drain
slot has ended is offered again two cycles after its commit. The egress space of
each entry's head target is taken from a register, one cycle old, because the
commit checks the space again. The fill buffer line that each entry holds is also
registered, so a complete line is offered one cycle after its last beat, and the
offer only selects it.

The status that other units read leaves registers. The busy flag of each tenant
(``tenant_busy``) is registered from the counts being written, so it is not late.
The early free hint (``free_soon``) follows the taken drain slot by one cycle, which
only delays a wake, and ``tag_ready_wake`` is registered as before.

The free itself (``free_now`` with ``free_local``) is combinational, and its users
take it as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - user
     - free taken
     - reason
   * - front, wake, probes (``free_now`` port)
     - same cycle
     - the front marks the younger slots of the freed line in that cycle
   * - entry valid bit
     - same cycle
     - the lookup of the next cycle must not match an entry that can be allocated
       again
   * - allocation choice
     - same cycle
     - a tenant below its reserve must get the freed entry in the next cycle
   * - queried state
     - same cycle
     - the registered state must equal the entry
   * - owned count, ``tenant_busy``
     - one cycle late
     - the count is one high for a cycle, which can only refuse an allocation or
       hold the busy flag a cycle longer
   * - fill buffer line
     - one cycle late
     - the line stays full a cycle longer and is left out of the ownership of that
       cycle, because the entry can be allocated again
   * - drain offer
     - not taken
     - answers and installs free entries in flight, which are never loaded, so only
       the pick commit's free (``c_free``) drops the offer being loaded

The fill buffer data is kept in a register file with one read and one write port
(``wbl_rf_1r1w``, eight rows of 1,024 bits with a write enable per half). A beat
writes its half while another line is read. The read address is a register. It
takes the line of the offer being loaded when that offer carries data, and
otherwise a line that has just become full, so a new line is read in the cycle
before its entry can first be loaded. An offer with data is made valid only when the line read in its loading
cycle is its own. Otherwise it is loaded again in the next cycle, now with its line
read, and is presented a cycle later. The line is returned (``d_data``) in the
cycle the offer is presented. A taken offer with data releases the line read. Only
a complete line is offered with data, and a complete line is never written.

The four target slots of every entry are kept in a second register file
(``wbl_rf_1r1w``, 96 rows of four 28-bit slots). The row of the entry queried next
(``q_next_id``) is read a cycle early. The one row holds both the head and the
target behind it, so the query needs no second bank or read port. The write of that
cycle is not in the row read, and is kept in a register with the head pointer, so
the head (``q_head``) and the target behind it come from the register file's output
or from that register. A park names the queried entry, so it writes the row just
read with its target in the slot behind the last one (the queried head pointer plus
the queried count). An allocation writes its target into slot 0 of its row. Whole
rows are written, because a write enable per slot would drive the 28 mask pins of
that slot from one gate. A commit never parks and allocates together, so one write
port is enough. The drain needs the tenant, atomic and write-back flags of every
head at once. These 5 bits per entry are kept in flops, loaded by the allocation,
by a park into an empty list and, after an answer, from the target behind the head.

Line reads are offered on ``s_rd`` from a register that is chosen again every
cycle: the lowest MSHR with a read pending whose tenant has fill-buffer space in
the memory side (``m_rd_space_ok``). A read that is refused is therefore not held,
and a tenant without fill-buffer space does not block the reads of others.

The MSHR keeps the pending way's entry fields (owner, valid, dirty, tags, system and
epoch bits) from its allocation, so the install slot does not read the tag RAM. It
writes the fetched sectors into the pending way in S5 and, when the tag cache holds
the line's tags, rewrites the entry with the fetched sectors valid, the tags from the
tag cache and the pending bit clear. An install that leaves parked targets behind it
does not rewrite the entry but keeps it in the MSHR, and the commit that answers the
last target writes it with the pending bit clear. Those answers read the line from
the way, and the pending bit keeps the way out of every victim choice until then
(otherwise a whole-line store of another line could take the way and the answers
would return its data). The same slot answers the first parked load,
taking fetched sectors from the fill data and the other sectors from the data RAM, if
the target's tenant has egress space. The fill buffer line is released
when the install slot is issued, except for a miss served without allocation, which
keeps its line until its last target is answered. When the tag line is missing at
install, the data are still written and the MSHR fetches the tags again and offers a
second install slot without data. When another fetch of the tag line is pending, the
MSHR waits for the next tag fill instead. When the tag cache refuses the lookup, the
install slot is offered again at once, because no fill may be coming to end the wait.

Each further parked load gets an answer slot. Answers leave in target order. A target
waits in its MSHR while its tenant has no egress space, and other MSHRs continue. Each
MSHR has at most one drain slot in the pipeline. The MSHR is freed by the commit that
answers its last target, or by the install when it has none.

A read error on data or tags answers every parked load with BUS_ERROR, installs
nothing and clears the pending bit.

Hazards, squashes and bypasses
------------------------------

Requests in S1 to S3 hold copies of tag RAM, MSHR and tag-cache state that a commit
can change. Commit broadcasts what it changes and the younger slots react.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - event at commit
     - effect on younger slots
   * - tag RAM write of set X
     - every pick of set X in S1 to S3 is marked stale
   * - system epoch flip
     - every pick and walk step in S1 to S3 is marked stale
   * - MSHR allocated for line L
     - every pick of line L in S1 to S3 is given the new MSHR (bypass)
   * - MSHR freed for line L
     - every pick of line L in S1 to S3 is marked MSHR-stale
   * - target parked
     - none (the target count is read live at commit)
   * - tag-cache allocation (``s_tca``)
     - every pick in S2 and S3 is marked tag-cache-stale
   * - tag-cache update (``s_tcu``) of tag line T
     - every pick of tag line T in S2 and S3 is marked tag-cache-stale
   * - squash of tenant t
     - every pick of tenant t in S1 to S3 is dropped, and a pick of t in S0 is
       dropped in S1 in the next cycle

Tag RAM writes reach younger slots as described in `Tag RAM write port`_ rather than by a
stale mark of the whole set. A tag-cache lookup sees the tag-cache actions of its own cycle and
earlier ones, but not those of the two commits that follow it, hence the
tag-cache-stale mark. A tag store, or a store to an absent line, that is
tag-cache-stale squashes at commit, because its lookup may show a tag line that an
allocation has since evicted or tags that a tag store has since changed. A load miss
whose tag line was allocated by such a commit waits for that fetch instead of
allocating the tag line again.

At commit a stale pick, or one whose MSHR view is stale, squashes and wakes its
channel in the same cycle, so it replays at once. A pick with a live MSHR for its
line takes the MSHR path whatever its tag view, unless the MSHR is a tag-only MSHR of
its own tenant. A stale squash costs the squashed tenant its replay, even when another
tenant's commit changed its way.

Every store pick is followed by a slot that does not touch the data RAMs (a store
gap). The store reads its line in S5 and writes the merged sectors in S6, so the following slot must
leave the RAMs free in that cycle. A load behind a store to the same line therefore
reads the stored data.

The data RAM port takes, in priority order, the atomic write-back, the store write
of S6 and the access of S5. The first two are known a cycle ahead (the atomic's
write comes three cycles after its operands enter the ALU, and the S6 write is the
S5 write mask of the cycle before), so their address, way and sector are registered
in ``wbl_l2_resp`` before the cycle that uses them. The address is registered once
for each group of four macros (one sector, four ways) and the way and enables once
per sector, so that no net drives more than four address pins. The S5 address
comes from the commit stage's own register, and only the select of each group's
address multiplexer is late. The ALU's write flag now gates the enables of the
write slot alone, because a compare-swap that fails must not write. No cycle is
added to any access.

The atomic's write-back push and answer are foreseen the same way. A copy of the
ALU's valid chain in ``wbl_l2_amo`` raises ``m_wbb_soon`` and ``m_rsp_soon`` in the
cycle before the result, and ``wbl_l2_resp`` registers from them the push valid,
tenant, local line, system flag and atomic flag of ``m_wbb_push_*``, a separate
select for the push data and strobes, and the select of the S7 answer registers.
The element's fields stay in the atomic unit from the ALU input to the result, so the
tenant, line and system flag of the push are known a cycle early. The ALU's own
result valid then drives no select outside the atomic unit, and the push reaches the
write-back buffer, the release check and the line gate of commit from registers. The
push and answer cycles are unchanged. ``wbl_l2_resp_chk`` asserts that the registered
push and answer selects equal the ALU's result in every cycle and that no atomic
reaches S6 while another is in the ALU.

Squash and wake
~~~~~~~~~~~~~~~

A squash sends ``s_squash`` with the request's ``m_pick_slot``. The channel then
sleeps until ``s_wake[tenant]``. The slice remembers one wait reason per tenant and
raises the wake when it holds. A wake in the squash cycle leaves the channel awake.

.. list-table::
   :header-rows: 1

   * - reason
     - cause
     - wake condition
   * - now
     - stale view
     - same cycle
   * - egress
     - no egress space for the answer
     - ``space_ok[t]``
   * - write-back
     - no write-back entry for a victim or write-around
     - ``m_wbb_space_ok[t]``
   * - MSHR
     - tenant at quota or no free entry
     - an MSHR of the tenant is freed, or a drain slot that will likely free one is
       placed in S0
   * - line
     - line has a live MSHR (non-load, full target slots, tag-only MSHR of another
       tenant), or a host probe of the line is unfinished
     - an MSHR was freed or a probe finished in the last four cycles
   * - tag
     - a store or tag store whose tag line is missing, pending or refused, or a
       request meeting its tenant's tag-only MSHR
     - a tag line completed in the last four cycles, or a tag-only MSHR of t made
       done without a completion
   * - writes
     - system release marker with writes outstanding
     - ``m_tenant_busy[t]`` low
   * - walk
     - system-acquire marker while the tenant's walk runs and both parked entries of
       its SM are taken, which an L1 with one marker round per engine never causes
       (``a_marker_room``)
     - the walk has ended

A channel that squashed for want of an MSHR owns at least four live entries (its
quota is at least four, and its reserved entries are taken before shared ones), so
waking it on its own frees is enough. The wake is given when the install or last
answer slot of one of its MSHRs is placed in S0 (an install with at most one target,
an answer with one), four cycles before the commit that frees the entry. The
replayed pick reaches commit two cycles after the free instead of six. A prediction
that fails (no egress space, tag line missing) costs one replay of that tenant, and
the channel sleeps again until the next free. Event wakes of the line and tag
reasons look back four cycles, because an event that happens between a slot's
lookup and its commit is not seen by the lookup. For the same reason an MSHR that
would wait for a tag line already completed in that window takes it as present.

Timing
~~~~~~

The 96-entry MSHR compare (S1), the 16-way compare (S2) and the victim choice (S3)
each have a stage. Two paths are long. Commit reads the live state of one MSHR through
a 96-way multiplexer and picks a free entry with a 64-entry priority encoder in the same
cycle. The squash at commit reaches the ingress and S0 only through registers. The store merge in S6 goes from the RAM read data through a byte
multiplexer to the RAM write data. The line read offer masks the 96 pending reads with
their tenants' ``m_rd_space_ok`` ahead of a 96-entry priority encoder, all from
registers. The S0 pick decision depends on the previous slot only, never on the header
of the offered pick. The operand slot of a parked atomic is read at commit through
the head target, which comes from the register file's read register, and an 8:1
multiplexer of 138 bits. The
commit decision also compares the slot's line with the four probe entries. These
paths have not been timed.

The tag entry that a pick, maintenance, probe or walk slot writes is formed from the
slot's kind and op and the presence of its line (``wbl_l2_commit_entry``), and the
decision only says whether it is written. A line that is not present is written only
by an allocation on the victim, so its owner is the slot's tenant. The MSHR keeps the
same entry, which for an MSHR without a way may name another owner, but such an MSHR
never writes its entry back to the tag RAM. The allocation tags of a store or atomic
are compared with both the line's and the tag cache's tags, and the presence only
selects. Alone, ``wbl_l2_commit`` meets the clock with 15.5 ps of slack, on the path
from the slot's tenant through the squash reason to ``m_wake``
(``make -C syn synth DESIGN=wbl_l2_commit NUM_CORES=2``, both port budgets at 30
percent). The owner field of the tag entry has 134.5 ps.

Host probes
-----------

The probe router (``wbl_probe_router``) registers a probe at the host port and
moves it into a four-place FIFO (``wbl_fifo``) for the line's slice, which offers
its head to that slice with a handshake of its own. A probe waits in the port
register only while the FIFO of its slice is full, so a slice with four probes of
its own holds back the port only when a fifth probe for it arrives behind the four
in its FIFO. Answers are taken from the slices round-robin into one response
register.

The probe engine (``wbl_slice_probe``) holds four probe entries. A probe from the
router is accepted while an entry is free and the reset walk has ended. Each entry
holds the probe's ID, its local line and an error flag, and moves through the
states below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - state
     - meaning
   * - issue
     - offered to S0, which places it after drain slots and ahead of picks, once
       every request that reached the slice before the probe has committed
   * - flight
     - in S0 to S4
   * - wait
     - commit did not act, and the slot is offered again after four cycles, or
       after 64 cycles or when an MSHR of the line is freed if the line had one
   * - drain
     - acted, waiting ten cycles and then until the write tracking check of the
       line is clear
   * - done, sent
     - answer queued and in the answer register

The engine counts the flits each tenant holds in the ingress (arrivals at the
request port less the flits released at commit). When a probe is accepted, its entry
takes a copy of the eight counts and decrements them as those tenants commit. The
requests of one tenant commit in arrival order, so a pick at commit whose tenant
still has flits counted ahead of the probe reached the slice before it. Such a pick
is not blocked by the probe, and the probe is not offered to S0 until all of its
counts are zero. A store or atomic that was retried while the line's fill was
pending is therefore performed before the probe acts, and the write tracking check
that follows waits for its write.

From acceptance until the drain ends, the line is blocked for every other pick. A
blocked pick squashes at commit with the line reason and its channel sleeps until
the probe finishes, so every request that reaches the slice after the probe was
accepted is ordered after it. Loads and atomics that parked on the line's MSHR are
performed by that MSHR first, because the probe does not act while the MSHR is
live. Drain slots are never blocked.

At commit a probe slot acts as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - action
   * - stale tag or MSHR view, pending way
     - no action, retried after four cycles
   * - live data MSHR for the line
     - no action, retried when the MSHR is freed
   * - present line with dirty sectors, no write-back space for its owner
     - no action, retried after four cycles
   * - present line with dirty sectors
     - entry written invalid and clean, write-back entry reserved for the owner
       tenant, dirty sectors read in S5 and pushed with sector strobes in S6
   * - present clean line
     - entry written invalid
   * - absent line, or a tag-only MSHR
     - nothing to change

After acting, the entry checks the write tracking table of the memory side
(``s_wt_check_local``, one entry per cycle in turn) until no write of the line is
buffered or outstanding. The ten-cycle delay covers writes committed just before
the probe, which reach the write tracking table up to six cycles after their commit
(a write-around of an atomic). Because the line stays blocked, no later write of
the line can keep the check busy. A write error reported by the memory side
(``m_error_valid``) for the line while the entry is between acceptance and the end
of the drain sets the error flag, and the answer is then BUS_ERROR. Dirty tag lines
are not written back by a probe.

A probe slot is not charged to any tenant. Each retry costs one pipeline slot.

Status outputs
--------------

.. list-table::
   :header-rows: 1

   * - output
     - meaning
   * - ``ready``
     - tag RAM reset walk finished
   * - ``hit_event[t]``
     - pulse in the cycle after the commit of a load hit, from a register
   * - ``miss_event[t]``
     - pulse in the cycle after the commit of a load miss, allocating or parking,
       from a register
   * - ``tenant_idle[t]``
     - no flit of t between slice input and commit, no MSHR or parked target of t,
       no buffered or outstanding write of t (a running walk is not counted)
   * - ``m_error_valid``, ``m_error_addr``
     - AXI write error, from the memory side

The slice index arrives on the input ``cfg_slice_index``, which the top ties to a
constant. The front uses it to rebuild the hashed bits of a line address. The SM number of an L1 arrives on
``cfg_sm_index`` in the same way. Neither is a parameter, so the sixteen L1s and the
eight slices are each one module for Verilator and Yosys.

Measured
--------

.. list-table:: Slice smoke testbench, memory latency 40 cycles, egress granted at once
   :header-rows: 1

   * - measurement
     - result
   * - unloaded hit, load flit queued to second response flit out
     - 15 cycles
   * - 40 full-line hits back to back, one tenant, one destination
     - 93 cycles from the first load queued to the last flit, one flit per cycle
       after the first response
   * - 1024 full-line misses, one tenant, memory latency 173 cycles (300 ns)
     - 44.8 B per cycle (25.7 GB/s) in the steady window from the 128th to the
       896th line, 66.9 MSHRs in use on average. 3074 cycles for the whole run
       (42.6 B per cycle), which includes filling and draining the MSHRs

Maintenance walk
----------------

The walker (``wbl_slice_maint``) takes the command fields when the tenant manager's
start pulse arrives and walks the 256 sets in order. It is a ninth input of the
ingress deficit round-robin, above the eight tenant channels, with the weight
``MAINT_CMD.WEIGHT``. Its grant leaves the ingress as a pick marked ``maint``, which
S0 turns into a maintenance slot carrying only the set number. This walk is separate
from the per-tenant system walk, which is a pick of its own tenant.

The walker keeps one slot in flight. The slot reads the set in S1. S2 marks every way
that is valid or pending, and not an old-epoch system line, and matches the selection: all ways, the owner tenant, or a
line address inside the range, rebuilt from the way's tag, the set and the slice
number. S3 picks the lowest marked way that is not pending, or the lowest marked way
when all are pending, and places its owner and line address in the slot header, so
commit handles it as a line of that tenant. Commit returns one of four results to
the walker.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - result
     - condition at commit
     - walker
   * - clean
     - no way marked
     - moves to the next set, or ends the walk after set 255
   * - done
     - the way is written back (flush of a dirty line) and invalidated
     - reads the same set again
   * - retry
     - the way is pending, or a flush lacks write-back space for the owner
     - reads the same set again
   * - stale
     - the set went stale, as for a pick
     - reads the same set again, and holds the set after the fourth in a row

A flushed line leaves like a dirty victim. Its entry is written invalid, a
write-back entry is reserved for its owner, and its dirty sectors are read in S5 and
pushed in S6. A request behind the slot that uses the way replays against the new
entry, as after every tag write. An
invalidate writes the entry invalid and reads nothing.

While the walker works on a set, a request of that set whose own line the command
selects (any line, a line of the selected tenant, or a line address inside the range)
takes no new way. S2 clears its victim candidates, so a miss is served without a way
like any other miss that finds no candidate. The only selected pending ways in the set
are then those that were pending when the walker arrived, and each completes with its
fill. A set is therefore left after at most the longest fill of a way pending at
arrival, plus one walk slot for each of the 16 ways and one slot after every retry for
write-back space or a stale set. A slot is stale when a flip commits while it is in
S1 to S3, or when a slot just ahead of it writes the way it works on. Writes to the
other lines of the set leave it alone, but requests of any tenant to the chosen line
reach it, and a tag store writes the entry every time. Tag stores of one tag line
commit at least three slots apart, because each squashes the two behind it, so such a
stream makes every slot stale only when the walk slots keep step with it. In case they
do, after four stale results in a row the walker raises ``m_hold`` until a result that
is not stale. While it is raised, S3 marks every pick of the walker's set stale, as for
the system walk hold above, and the same count of other tag writes bounds the stale
slots in a row at 36, which ``wbl_slice_maint_chk`` asserts.

After set 255 a flush has the tag cache write back its dirty tag lines (see
``memory_side.rst``) and waits until every such write-back is in the write-back
buffer. The walker then waits three cycles for the last push and marks every
valid entry of the write tracking table. Each mark clears when that entry's write
response arrives, and the slice reports done to the tenant manager once no mark is
left. The mark covers the command's own write-backs and every write accepted before
it, including write-arounds already acknowledged to their SMs, without waiting for
writes that arrive later.

Each slot is charged to the walk in the ingress arbiter. The tag write it causes takes
no slot.

Not built
---------

A stale MSHR is marked only for the flipping tenant's own system-attribute MSHRs, as
the design review requires, so a load of another tenant parked on it before the flip
is still answered from its fill.
