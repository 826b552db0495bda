Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and read a second time once the first fixes were
in. The reviewers worked concrete cases through it and reported faults that
they could show, and every finding was fixed in the architecture. The tables
give the failing case, its severity, the
fix and the test or model run that covers it. Top-level tests are named as in
``dv/top/tests.txt``, and model runs as in the protocol model document
(``BUG`` values of ``model/scope_protocol.m``).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR1
     - Warp 3 of an SM misses on sector 0 of line X, and the miss entry's read
       leaves. Warp 7 then stores to X and loads it. The load joins the entry,
       the slice serves that read ahead of the store, and the load sees the
       value from before its own store. Message passing inside one SM, and a
       load after a tag store, fail the same way.
     - critical
     - A write to a sector that a live L1 miss entry has requested marks the
       entry stale. Later loads then allocate a fresh entry, which travels
       behind the write.
     - ``dr1_stale_entry`` and message-level model ``BUG`` 1
   * - DR2
     - The epoch flip of a system-scope acquire marks a system line's MSHR
       stale, yet a load issued after the acquire still parks on it and is
       answered with pre-acquire data.
     - critical
     - A stale MSHR accepts no new target. A request meeting it sleeps on its
       channel until the MSHR completes and then misses afresh. The flip marks
       only the flipping tenant's MSHRs of system-attribute lines.
     - message-level model ``BUG`` 2, and ``pm_dr2_stale_mshr`` (top level
       and slice unit)
   * - DR3
     - Nothing acknowledged the system-acquire marker, so the L1 could
       invalidate and answer before a slice had flipped its epoch. The epoch
       walk ran only in idle slots, never finished while other tenants kept
       the slice busy, and hung the next system acquire. Running it at high
       priority instead would take other tenants' slots.
     - critical
     - A slice acknowledges the marker once it has flipped, and the L1 waits
       for all eight slices. Each tenant has its own walk pointer, every walk
       step is a DRR pick of that tenant charged to its weight, and the next
       marker of the tenant waits until the walk ends. Up to four steps of a
       tenant are in flight, because with one step between pick and commit
       the walk in ``fig_sys_acquire_loaded`` took about 13 cycles a step
       where the tenant's share allows 8.
     - message-level model ``BUG`` 7 (acknowledgment) and 4 (walk), L1 unit
       tests ``sys_acquire`` and ``sys_refused`` (the L1 holds the answer until
       eight acknowledgments), ``pm_dr3_marker_ack``, ``pm_dr3_walk_wait``
       and ``fig_sys_acquire_loaded``, and slice unit tests
       ``pm_dr3_walk_wait`` and ``reset_mid_walk``
   * - DR4
     - A missing atomic was replayed from its channel. With a persistent read
       error, a fill that allocates nothing or a stale MSHR, every replay
       missed again, so the atomic was never answered and blocked its
       tenant's channel and releases.
     - critical
     - The atomic parks on the MSHR with its operands and is applied to the
       fill data, after its tag check, before the line is released. When the
       line is not installed the result is written around, and the slice holds
       later requests of the line until the result is in the write-back
       buffer. A read error answers it with BUS_ERROR.
     - top-level ``dr4_amo_read_error`` and ``dr4_amo_no_way``, and slice unit
       tests ``dr4_atomic_read_error``, ``dr4_atomic_no_way`` and
       ``dr4_atomic_all_owned``
   * - DR5
     - A tag store to a present line, or a store to an absent line, could need
       a tag line that was not cached and that no MSHR was fetching. Its
       channel then slept with nothing to wake it.
     - critical
     - Such a request takes a tag-only MSHR from its tenant's quota and parks
       on it. A tag-line read also waits for any write of the same tag line
       still tracked.
     - ``dr5_tag_miss``, slice unit test ``tonly_tag_error`` (a tag-line
       read error answers the waiting store and tag store BUS_ERROR once, in
       bounded time), and ``dv/l2mem`` ``tag_dirty_refetch`` (an evicted dirty
       tag line refetched at once)
   * - DR6
     - A full-sector store to an absent line allocated a way, evicted the
       victim and set the sector valid before the tag-cache data was read, so
       a sync-mode tag mismatch surfaced after the state had changed.
     - critical
     - The tag-cache data RAM is read in the stage that follows the lookup,
       ahead of commit, and a store that faults changes nothing.
     - ``dr6_wrong_tag_absent``
   * - DR7
     - Aggressor tenants could occupy all eight ways of a tag-cache set with
       pending tag lines and make a victim's miss wait for their fetches. A tag
       store already acknowledged against a pending tag line was lost when
       that line's read failed.
     - critical
     - Each tenant may hold one pending tag line per tag-cache set. A tag store
       that meets a pending tag line parks, and is acknowledged once applied
       or answered BUS_ERROR if the read fails. Victims are taken among clean
       ways first, and a set left with fewer than two clean ways has a dirty
       way written back ahead of need, so a victim's miss waits for no
       write-back of another tenant. A dirty victim taken when the set has
       nothing clean is copied out through the requesting tenant's own slot
       in the tag write-back pool, and a tenant whose slot is still held is
       offered no dirty way until its previous victim's write response. A
       tag line just read is kept until a request uses it, because the
       victim's two tag lines of the set otherwise took each other's way
       while the aggressors held every other way pending.
     - ``dr7_isolation_tag_set`` and ``dr7_tag_store_read_error``, ``dv/l2mem``
       ``tag_pool_bound``, and the assertions ``a_clean_fetch_bound``,
       ``a_victim_slot_free`` and ``a_victim_slot_bound`` of the
       ``wbl_tag_cache`` checker
   * - DR8
     - When two tenants shared an SM they also shared its outgoing queue, its
       miss entries and its flash invalidates, so a blocked channel or an
       acquire of one tenant stalled the other.
     - critical
     - An SM works for one tenant at a time. A request of a different tenant
       waits until the SM has no request unanswered and its fault record has
       drained, and the L1 flash-invalidates before it switches.
     - ``dr8_tenant_switch``
   * - DR9
     - Fills and parked-load replays used top-priority slots that no tenant
       paid for. Aggressors sending repeat loads to lines they were already
       missing cut the victim to 74% of its share at about 174 cycles of
       latency.
     - critical
     - Every pipeline cycle, including fills, replays, tag write slots and
       squashed picks, is charged to the tenant that caused it, and a deficit
       may go below zero. Parked loads are answered in the slots of their
       fill.
     - ``fig_isolation`` and ``dr9_duplicate_miss``
   * - DR10
     - With six-flit channel buffers and a credit loop of ten cycles from
       grant to commit, one channel moved at most 0.75 flits per cycle, and a
       tenant owning all sixteen SMs fell short of 85% of the hit bandwidth.
     - critical
     - The channel buffers hold twelve flits each and are built in RAM.
     - ``fig_hit_bw_1tenant`` and ``fig_hit_bw_8tenant``
   * - DR11
     - A write-back entry was held for the full write round trip, so the
       sixteen entries carried about 6.5 GB/s, and other tenants' writes could
       leave a victim with its single reserved entry.
     - critical
     - An entry is released when its last W beat is accepted, and the write is
       then tracked until its response in a table organized like the MSHRs.
     - ``fig_wb_bw``, and the write-around run of ``fig_isolation``
   * - DR12
     - With 64 MSHRs of which 32 were reserved, a tenant alone could use only
       36, about 14.5 GB/s at the memory latency.
     - critical
     - 96 MSHRs, of which 64 are shared within the quotas and four are
       reserved for each tenant.
     - ``fig_miss_bw``
   * - DR13
     - Egress space reserved at commit for a parked load stayed reserved for
       the whole miss. The egress buffer then either limited miss bandwidth or
       needed 64 KB per slice, and a single-port macro cannot be written and
       read in the same cycle.
     - major
     - A parked request reserves egress space only when its answer is
       scheduled. The buffer is sized for the hit loop and split into two
       flit-wide banks.
     - ``fig_hit_bw_1tenant``, ``fig_hit_bw_8tenant`` and
       ``dr13_fill_egress_full`` (a fill whose tenant's egress share is full)

Second review
-------------

A second reading of the fixed architecture found six more cases. Each was
worked through the architecture and holds. The rules that fix them (M9, M10,
S1, S3, S5 and S6) are stated with the protocol models, and unit tests are
named with their folder.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - SR1
     - Misses served without a way keep their data in the small fill buffer
       until their tags arrive. When enough of them wait for tag lines (a
       tag-line read waits for its write-back, so data comes first), the buffer
       fills, RREADY drops, and the tag beats they need are stuck behind it.
       The slice hangs, and any tenant's no-way misses can cause it.
     - critical
     - Rule S1. Every data read owns a fill-buffer line from issue until the
       pipeline takes its last beat, each tenant has one line of its own, and
       tag-line reads land in a queue of their own, so RREADY never drops.
     - ``dv/l2mem`` ``fill_hang``, and top-level ``sr1_noway_fill_tag_wait``
   * - SR2
     - A tag store to present line 40 whose tag line is being fetched for line
       41 parks on line 41's MSHR. A later load of line 40 finds no MSHR of its
       own line, hits with the old tags, gets a false TAG_FAULT, and the L1
       installs the stale tag. A store to an absent line is overtaken the same
       way by a later miss.
     - critical
     - Rule M10. The tag store (or store) allocates a tag-only MSHR for its own
       line, which waits for the pending tag line, so later accesses to its
       line queue behind it.
     - message-level model ``BUG`` 5, and ``pm_tag_store_shared_tag_line``
   * - SR3
     - A two-flit store needs two credits at once. While other inputs of the
       same tenant offer one-flit loads to the same slice, every returning
       credit is granted to a load, so the count never reaches two and the
       store, and its warp's release, starve.
     - major
     - Rule S3. A channel whose round-robin candidate is a two-flit store
       lacking its second credit locks on that input, and returning credits
       are kept for the store until it has two.
     - ``dv/xbar`` ``store_starve`` and ``store_lock``, and top-level
       ``sr3_two_flit_store_starve``
   * - SR4
     - A write-around is acknowledged when it enters the write-back buffer. A
       probe of the line that follows finds no line and no MSHR and responds
       while the write has not reached memory, so the host reads stale data.
       A flush can report done in the same state.
     - critical
     - Rule M9. A probe responds, and a flush reports done, only after every
       earlier write of the selected lines has its write response. A slice
       reports a command done only when every write outstanding at the end of
       its walk has its response.
     - message-level model ``BUG`` 6, the ``maint_flush_*`` tests (memory
       checked after done), and ``pm_probe_write_around``
   * - SR5
     - One miss can need two write-back entries (a dirty data victim and a
       dirty tag-line victim), but each tenant has one reserved entry. While
       aggressors keep the shared entries full, the victim's miss squashes
       without bound.
     - critical
     - Rule S5. Dirty tag lines are written back through a pool of their own
       (two buffer and four tracking entries), so one miss needs at most one
       entry of its tenant's space. Two reserved entries per tenant in a
       24-entry buffer would also fix it. A dirty tag-cache victim goes
       through a slot of one buffer and one tracking entry of its tenant (the
       buffer has 24 entries), and other tag-line write-backs are queued only
       with room in the shared entries. A tag-line read waits only for
       write-backs of its own way or tag line, and op-queue room is claimed in
       rounds that let every refused tenant in once.
     - ``sr5_two_writeback_entries``, ``dr7_isolation_tag_set``, and
       ``dv/l2mem`` ``tag_pool_bound`` and ``tag_room_claim``
   * - SR6
     - Crossbar outputs are shared round-robin by input, so when the crossbar
       is the bottleneck (two-flit stores) each tenant gets a share in
       proportion to its SM count and the programmed weights have no effect.
     - major
     - Rule S6. Each crossbar output picks among eligible tenant channels by
       deficit round-robin with the programmed weights, charged per flit.
     - ``dv/xbar`` ``xbar_drr_equal`` and ``xbar_drr_3to1``,
       ``fig_isolation_nine_sm``, and top-level ``sr6_xbar_weights``

Cases found during design
-------------------------

The cases below were found while the design was built, after both reviews.
Their fixes change the architecture and have not had a review of their own.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DC1
     - Tenant 7 writes a line that lies in tenant 6's system window but not in
       its own, so the write is not written through and the line is dirty in
       the L2. Tenant 6's system acquire makes the line old, its walk clears
       the way, and tenant 7's data is lost. The same happens when a stale
       MSHR of tenant 6 drops the way of a line that tenant 7 had written, and
       a SYS-scope acquire load of tenant 6 overwrote tenant 7's dirty
       sectors with memory data. A load of tenant 6 after its acquire could
       also park on tenant 7's MSHR and take a fill read before the acquire.
     - critical
     - A line with dirty sectors is never old. A stale MSHR's way keeps the
       dirty sectors it had before the miss. For a tenant's requests to a line
       in its window that is not its own clean system line, only dirty sectors
       count as valid, and such a request never parks on another tenant's
       MSHR.
     - ``sys_shared_line``
   * - DC2
     - Slice 2 has four probes outstanding, each waiting for a write
       response. A fifth probe to slice 2 waits in the router, and a probe to
       slice 5 behind it waits at the host port until slice 2 takes one.
     - minor
     - The router holds one probe for each slice, so only a second waiting
       probe to the same slice holds up the port.
     - ``probe_outstanding``

Review of the tag-line admission change
---------------------------------------

A further review worked cases through the change that lets a request whose tag line
is refused take its MSHR instead of stopping its channel, and that gives tag RAM writes
their own port. Slice tests are named with their folder.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - TR1
     - A tenant with a one-way mask misses on many lines of one L2 set and one
       tag-cache set. Each MSHR without a way sends its data read at once, the
       data returns before the tag lines that wait for room, the fill buffer
       fills with them, and other tenants' reads of the slice are held behind.
     - critical
     - An MSHR whose tag line was refused issues no line read until a
       tag-line allocation slot of its tenant has found the tag line a way,
       found it present or found it being fetched. The waiting MSHRs of one
       tag line retry together, so an allocation that finds the tag cache's
       join table full completes at once, and its MSHR waits for the pending
       line at its install.
     - ``tr1_one_way_tag_set``, and ``dv/slice`` ``no_alloc`` for the full
       join table
   * - TR2
     - A miss commits at t and takes way w of set s from clean line Y, and its
       tag RAM write lands at t+1. A store to Y that read set s at t-1 hits w,
       commits at t+1 over the pending way and is lost when the fill arrives.
       Two misses can take one way the same way.
     - critical
     - Writes reaching the RAM in a slot's S1 and S2 cycles replace its
       entries in S2. Writes committed while it is in S2 or S3 are compared
       with its hit way, victim way and line, and a match replays it. The
       register-file wrapper returns the old entry on a read of the word being
       written.
     - ``dv/slice`` ``tr2_same_set_commits``, and the assertion
       ``a_pending_way_kept`` of the ``wbl_l2_pipe_front`` checker
   * - TR3
     - A waiting MSHR of tenant B takes tag-cache way w, which holds tag line T
       of tenant A, while A's tag store that looked up w two cycles before has
       not yet committed. The store writes into B's pending way and is lost.
     - critical
     - The tag-line allocation of a waiting MSHR is a pipeline slot that
       changes tag-cache state at commit. Ways looked up by requests in S2
       and S3 are avoided as victims, and a tag store whose line was evicted
       since its lookup, also by an allocation in the cycle of its S1, is
       applied to the old copy and written back.
     - ``dv/slice`` ``tr3_tag_store_vs_allocation``
   * - TR4
     - A tag store to a present system line waits for its tag line, and a
       system acquire of its tenant marks the waiting MSHR stale, so the tag
       line is not installed and the acknowledged tag store is lost. A data
       read error also answered tag stores waiting on the same tag line with
       BUS_ERROR.
     - major
     - A tag store waits on a tag-only MSHR of its own line, which an epoch
       flip never marks stale. A tag line that reads correctly is always
       installed in the tag cache, whatever happens to the data MSHR that
       fetched it, and a data read error answers only that MSHR's targets.
     - ``tr4_sys_tag_store_pending``
   * - TR5
     - A tag store to present line X parks on the MSHR of line Y that fetches
       their shared tag line. A GPU-scope acquire load of X behind it on the
       same channel hits X and is checked against the old tag.
     - major
     - Built otherwise than the architecture asks. The tag store takes a
       tag-only MSHR of its own line and its channel sleeps until the tag line
       arrives, then it replays and updates the line and the tag cache, and the
       acquire load behind it replays after it. Parking only the tag-cache
       merge would need a per-tag-line store of merges applied before any MSHR
       waiting on that tag line reads its tags. The storing tenant alone waits,
       for one tag-line round trip.
     - ``tr5_tag_store_then_acquire``
