Verification plan
=================

Warbler-L2 is verified at three levels. Self-checking unit testbenches cover
the L1, the crossbars, the slice and the memory side. The top-level testbench
drives ``wbl_top`` through its ports and checks every response against the
transaction-level reference model. The scope, tag and probe protocol and the
slice pipeline are model-checked in Murphi. This plan gives the invariants,
the corner cases, the rules that the tests depend on, the cover points and the
directed tests. Tests are named as in the ``tests.txt`` list of their testbench
(``dv/top`` unless a unit is named), and a test that is in no list is marked
not yet written.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - invariant
     - how it is checked
     - where
   * - Every request gets exactly one response.
     - The scoreboard matches each response to an outstanding ID and fails on
       an unknown or repeated ID. The watchdog and the end-of-test drain fail
       on a missing one. ``wbl_one_response_chk``, bound to ``wbl_top``,
       asserts at the SM ports that an ID is never answered more often than
       it was requested. The protocol models check it on every
       path.
     - every top-level test and both models
   * - A GPU-scope acquire sees every write and tag store released before it.
     - The reference model keeps a visibility horizon per SM, which an
       answered GPU- or system-scope acquire moves forward, and fails a load or
       atomic that returns a value hidden by a write visible to it. The
       message-level model checks the invariant on every interleaving at its
       size, and for system scope through memory.
     - ``msg_pass``, ``msg_pass_release``, ``rand_shared``, ``rand_tags`` and
       the message-level model
   * - A tenant's fill never evicts another tenant's line from a way that
       tenant owns.
     - ``wbl_way_owner_chk`` keeps a copy of the owner and address tag of each
       way from the tag RAM writes and asserts at every eviction that the
       victim is the filling tenant's own line or a line whose owner's mask
       excludes the way. It is not in ``slice_chk.f`` yet, because in the
       slice random tests it reports tenant 3 (ways 8 to 15) replacing a line
       of tenant 0 (every way) in way 8, and whether the checker or the slice
       is at fault has not been found. The pipeline model asserts the same
       rule. In ``inv_way_owner`` tenant 1 fills all sixteen ways of a set,
       then owns ways 0 to 7 while tenant 2, owning ways 8 to 15, streams 32
       misses into the set. Exactly eight of tenant 1's lines must still hit.
     - ``inv_way_owner`` and the pipeline model
   * - A tenant's reserved MSHRs are always free to it.
     - The MSHR checker (``wbl_l2_mshr_chk``) asserts that a reserved MSHR is
       never given to another tenant and never allocated beyond quota.
       ``wbl_mshr_reserve_chk`` asserts that a tenant holding fewer than four
       MSHRs, and fewer than its quota, can always allocate. In
       ``inv_mshr_reserved`` seven tenants hold all 64 shared MSHRs of slice 0
       at a memory latency of 1500 cycles, and the victim's four misses must
       hold its four reserved MSHRs within 300 cycles. The pipeline model asserts both at its
       size.
     - slice unit test ``mshr_reserved``, ``inv_mshr_reserved`` and the
       pipeline model
   * - A tenant whose responses are not taken leaves every other tenant the
       egress flits of its weight share.
     - ``wbl_slice_egress_chk`` asserts that no tenant's flits grow beyond its
       two own flits and its cap. In ``egress_share`` tenants 0 and 1 have
       weight 16 and the others weight 1. Tenant 0 fills the egress of the
       slice toward its two SMs, whose grants are withheld, and tenant 1 then
       streams 400 full-line hits. Tenant 1 must receive at least its weight
       share (16/38 = 0.421 flit per cycle), and received 1.000 with tenant 0
       holding 12 flits.
     - slice unit test ``egress_share``; a copy without the cap failed it
       with tenant 0 holding 18 flits and tenant 1 at 0.154 flit per cycle
   * - The target head that commit reads is the head of the queried MSHR.
     - The head is registered a cycle ahead of its use. ``wbl_l2_mshr_chk``
       asserts that it equals the head slot of the queried MSHR's target list
       whenever that list is not empty.
     - every slice and top-level test; a copy whose early head update ignored
       the query's own allocation failed ``slice/random_1`` on this assertion

Required corner cases
---------------------

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - case and test
     - stimulus
     - expected outcome
   * - A tag store races an acquire load to the same granule
       (``cc_tag_store_vs_acquire``)
     - Tenant 1 in SYNC mode. SM 0 tag-stores granule G to tag 5 with a
       GPU-scope release, 40 cycles after SM 1 starts GPU-scope acquire loads
       of G with pointer tag 5 in a loop. The tag line is present, absent and
       pending (its read delayed by 1,500 cycles) in three runs. SM 1 holds
       another line Y in its L1.
     - The order is free. An acquire ordered before the tag store returns
       TAG_FAULT carrying the old allocation tag and does not invalidate the
       L1, so a load of Y after it hits in six cycles. One ordered after
       returns OKAY with tag 5. Once SM 1 has seen tag 5, every later acquire
       sees it, and every acquire issued after the release completed sees it.
   * - The same race at system scope (``cc_tag_store_vs_sys_acquire``)
     - As above for tenant 6, with G and Y in its system window, a SYS-scope
       release on the tag store and SYS-scope acquire loads.
     - As above. The acquire load reads its data from memory but is checked
       against the slice's tags, so no stale tag returns from the carve-out.
   * - A data hit meets a tag-cache miss (``dr5_tag_miss``)
     - A line present in the L2 whose tag line has been evicted from the tag
       cache receives a tag store, then loads. An absent line whose tag line
       is not cached receives a store.
     - The tag store allocates a tag-only MSHR, is applied when the tag line
       arrives and is acknowledged then. The loads return the new tags.
   * - A way mask shrinks while the removed ways hold dirty lines
       (slice unit test ``mask_shrink`` and top-level ``cc_way_mask_shrink``)
     - Unit test: tenant 1 fills ways 0 to 15 of several sets with dirty
       lines. Its shadow mask is set to ways 0 to 7 and applied. Tenant 2,
       whose mask holds ways 8 to 15, then streams misses to the same sets.
       Top level: tenant 5 stores sixteen whole lines to one set of slice 0,
       its mask shrinks to ways 0 to 7 through ``APPLY``, it loads the lines,
       then tenant 6 (all ways) loads sixteen other lines of the set.
     - The apply completes after tenant 1 quiesces. Tenant 1's lines in ways 8
       to 15 still hit until tenant 2's fills evict them with a write-back.
       Tenant 1's later loads return its stored data from the L2 or memory and
       its new fills use only ways 0 to 7. At the top level no line of tenant
       5 reaches memory before tenant 6's fills, at least one does after
       them, and every load of both tenants returns the model's data.
   * - A host probe hits a line with a fill pending
       (``cc_probe_fill_pending``)
     - A load of X misses with a long memory latency. The host probes X while
       the MSHR is pending, and a second load of X follows the probe.
     - The parked load is answered with memory data first. The probe then
       invalidates X and responds. The second load misses and reads memory.
   * - A tag-mismatched compare-swap arrives under async mode
       (``cc_cas_async_mismatch``)
     - Tenant 2 in ASYNC mode issues a compare-swap whose compare value
       matches but whose pointer tag differs from the granule's tag, 32-bit on
       a present line and 64-bit on an absent one. A faulting ASYNC store
       follows.
     - TAG_FAULT with both tags, no update in the L2 or memory. The fault
       queue holds one record per compare-swap with operation ATOMIC and
       ASYNC clear, so neither is taken as the first fault. The store is
       answered OKAY and its record has ASYNC set. ``FAULT`` counts three.

The specification states both outcomes of the GPU-scope race. Its ordering
table treats a tag store and a load of the same sector as a write and a read
of one line, which the slice orders, and its tag-check rules give the answer
of a faulting acquire. It does not state where a SYS-scope acquire load of a
system-attribute line takes its allocation tags. Rule M7 (tags are not written
through, and a system acquire does not refetch tag lines) is stated only with
the protocol models. The tests read it as a user would: a system acquire load
is checked against the slice's tags like any other acquire, and a tag store
performed at the slice before the acquire arrives is seen by it.

Rules for the tests
-------------------

The behaviour that the architecture leaves open, or that review and model
checking changed, is fixed by rules M1 to M12, P1 to P4 and S1, S3, S5 and
S6, stated with the protocol models. The reference model's expected values follow them.
The table gives the tests that check each rule.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - rule
     - subject
     - tests
   * - M1, M2
     - parking order, atomics on a live MSHR
     - ``atomics``, ``amo_contention`` and ``pm_atomic_park_order``, and slice
       unit tests ``pm_atomic_park_order`` and ``atomic_miss_ops``
   * - M3, M8
     - loads and victims at a tag-only MSHR
     - ``dr5_tag_miss``
   * - M4
     - system-scope acquire load reads memory
     - ``sys_acquire_load_host``, ``sys_msg_pass_from_host``,
       ``pm_dr2_stale_mshr``
   * - M5
     - acquire markers and their acknowledgments
     - ``pm_dr3_marker_ack``, ``pm_dr3_walk_wait``, ``fig_sys_acquire_loaded``
   * - M6, M7
     - system scope covers the window only, tags are not written through
     - ``sys_window``, ``pm_sys_tags``, ``cc_tag_store_vs_sys_acquire``
   * - M9
     - probe and flush wait for write responses
     - ``maint_flush_tenant``, ``maint_flush_range``, ``maint_flush_all``,
       ``maint_flush_tags``; ``pm_probe_write_around``,
       ``cc_probe_fill_pending``
   * - M10
     - tag-only MSHR for a tag line fetched for another line
     - ``pm_tag_store_shared_tag_line``
   * - M11
     - tag store updates line and tag cache in one commit
     - ``tag_modes``, ``rand_tags``
   * - M12
     - MSHR completion waits for write-back space
     - ``pm_atomic_writearound``, and slice unit test ``dr4_atomic_no_way``,
       which fills the write-back space with write-arounds before an atomic
       miss. The commit checker asserts in every slice and top-level test
       that an atomic result's write-back space is reserved for the tenant it
       is pushed under (``a_amo_wbb_tenant``).
   * - P1 to P4
     - pipeline squash, victim choice, sleep and wake, commit order
     - ``same_line_seq``, ``rand_private``, ``rand_shared``,
       ``pm_same_set_misses`` and ``pm_fill_meets_parking_load``
   * - S1
     - fill-buffer ownership
     - ``sr1_noway_fill_tag_wait``
   * - S3, S6
     - credit lock for two-flit stores, tenant DRR at crossbar outputs
     - ``sr3_two_flit_store_starve``, ``sr6_xbar_weights``, and crossbar
       unit tests ``store_lock``, ``store_starve``, ``xbar_drr_equal``,
       ``xbar_drr_3to1``, ``drr_stalled_holder``, ``ingress_stalled_holder``,
       ``ingress_store_3to1``, ``ingress_store_beside_loads``,
       ``ingress_store_beside_loads_equal`` and ``drr_first_refill`` (a walker of weight 1
       requesting alone from the first cycle after reset is granted in every
       cycle)
   * - S5
     - tag-line write-back pool, the victim slot of each tenant and the room
       claims of the tag lookups
     - ``sr5_two_writeback_entries``, ``dr7_isolation_tag_set``, and
       ``dv/l2mem`` ``tag_pool_bound``, ``tag_room_claim`` and
       ``tag_redirect_room``

Cover points
------------

Each cover point is a counter in a bound checker or the testbench, and the
coverage run reports it. A point that stays at zero fails the coverage target.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - unit
     - cover points
   * - L1
     - * a write marks a live miss entry stale while loads are merged
       * a flash invalidate with a live miss entry
       * a fill arrives for a stale entry
       * a second flit for new sectors of a live entry
       * all 32 miss entries busy
       * a tenant switch with a pending fault record
       * a fill and a copy writing one sector in the same cycle
       * a response held for its line buffer read
       * a presented request held back by an install taking its slot
   * - crossbar
     - * a channel at zero credits
       * a two-flit store waiting with one credit, and the credit lock
       * a destination blocked while another receives
   * - slice pipeline
     - * a squash for each wait reason
       * a squash and a wake of one tenant in one cycle
       * a stale pick replayed after a same-set commit
       * a fill install with a younger pick of its line in flight
       * a negative deficit
       * a walk step charged to its tenant
   * - MSHRs
     - * all target slots full
       * a tenant at its quota
       * a tenant using its reserved entries while the shared 64 are full
       * a miss served without a way, and an all-owned set
       * a stale MSHR with parked targets, and a request waiting on it
       * a tag-only MSHR waiting for another line's tag-line fetch
       * a read held by write tracking
       * a read error with parked loads and an atomic
   * - atomics
     - * an atomic parked behind and ahead of loads
       * an atomic written around after a fill without allocation
       * a tag-mismatched atomic in each mode
   * - memory side
     - * a tag-line read held by its write-back
       * a dirty tag line evicted
       * a dirty data victim and a dirty tag line evicted by one miss
       * the write-back buffer full
       * every fill-buffer line taken
   * - scope
     - * a system-scope acquire while the walk runs
       * a second system-acquire marker waiting for the walk
       * a system release waiting for write responses
       * a GPU release with writes in flight at every slice
   * - probes and maintenance
     - * a probe waiting on an MSHR
       * a probe of a dirty line
       * a probe waiting for a write-around's response
       * a flush by range, by tenant and of the whole cache with pending lines
   * - tenants
     - * a way mask shrink with dirty lines in the removed ways
       * an apply with requests held in an L1
       * a fault queue overflow

Directed tests for cover points
-------------------------------

Four cover points are not reached by the random tests or the top-level
tests, so each has a directed unit test. Each test checks its outcome against
the reference model or the figures of the specification, whether or not its
point is hit.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - test and point
     - stimulus
     - expected outcome
   * - ``dv/l2mem`` ``wbb_full`` (``cp_wbb_full``)
     - Three tag lines are made dirty. With every AXI ready held low, tenant 0
       queues eight whole-line writes and tenants 1 to 7 two partial writes
       each, and a clean of every tag line is started. The ready signals are
       then raised again.
     - While the port is held, tenant 0 has reserved seven entries (its own
       and the six shared ones) and every other tenant one, no tenant has
       space, all sixteen entries are valid and the clean is not done, because
       the third tag line finds both tag-line entries taken. After the release
       the clean completes, every write reaches memory with the reference data
       and the three tag lines hold the stored tags.
   * - ``dv/l2mem`` ``fill_buffer_full`` (``cp_fill_buffer_full``)
     - With every read taking 1,500 cycles, tenants 0 to 3 queue 13 line
       reads each and tenants 4 to 7 twelve each, interleaved, followed by
       two more reads of every tenant.
     - The first 100 reads are accepted, so every tenant holds its four
       reserved lines and the 68 shared lines are taken. All 100 lines of the
       fill buffer stay busy for at least 1,000 cycles, during which no tenant
       has space and no further read is accepted. Once data return, the later
       reads are accepted, and every fill carries the reference data.
   * - slice unit test ``flush_tenant_pending``
       (``cp_flush_tenant_pending``)
     - Tenants 2 and 3 write eight and four whole lines. A load of tenant 2
       misses in set 3 with its read delayed by 3,000 cycles, and a flush of
       tenant 2 is started 40 cycles later.
     - The flush completes more than 3,000 cycles after its start and after
       the load is answered. Tenant 2's lines are in memory with the model's
       data, and they and the loaded line miss afterwards. Tenant 3's lines
       are not written back and still hit.
   * - slice unit test ``gpu_release_writes``
       (``a_gpu_release_no_write_wait``)
     - With write responses delayed by 1,500 cycles, tenant 1 writes around
       four absent lines with partial stores and then sends a GPU-scope
       release marker.
     - The marker is answered OKAY within 300 cycles, while the writes still
       wait for their responses. Loads of the four lines then return the
       stored bytes, and memory holds them.

A GPU-scope release marker is answered once the earlier requests of its
channel are ordered (interface specification, Memory model), and only a
SYS-scope marker waits for write responses. The commit cover checker
therefore asserts that a GPU release marker is never squashed for writes
(``a_gpu_release_no_write_wait``), and ``gpu_release_writes`` checks the
answer while the writes are still outstanding.

Directed tests from the protocol models
---------------------------------------

Each counterexample of the protocol models becomes a top-level test, with the
stimulus and expected outcome given with the model results. The tests
``dr1_stale_entry``, ``pm_dr2_stale_mshr``, ``pm_dr3_marker_ack``,
``pm_dr3_walk_wait``, ``pm_parked_marker_flip``, ``pm_tag_store_shared_tag_line``,
``pm_same_set_misses``, ``pm_fill_meets_parking_load``, ``pm_probe_write_around``,
``pm_probe_load_order``, ``pm_release_parked_atomic`` and
``pm_release_later_atomic`` exist.
The counterexamples that concern system scope are message-level ``BUG`` 2
(``pm_dr2_stale_mshr``), ``BUG`` 3 and 7 (``pm_dr3_marker_ack``, whose second
round also needs the wait for the walk), ``BUG`` 4 (``pm_dr3_walk_wait``),
``BUG`` 9 (``pm_release_later_atomic``), ``BUG`` 10
(``pm_release_parked_atomic``) and ``BUG`` 11 (``pm_parked_marker_flip``). Message-level ``BUG`` 8 and pipeline ``BUG`` 4
are checked for a load by ``pm_probe_load_order``.
``make model`` runs both models with ``BUG`` 0, and the switches
(message-level model ``BUG`` 1 to 11, pipeline model ``BUG`` 1 to 4) are run
by hand. Each must fail except message-level ``BUG`` 7, which no longer finds
an error because system-acquire markers commit in channel order (see the
protocol model results).

Further directed tests for the rules
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - test
     - stimulus
     - expected outcome
   * - ``pm_atomic_park_order``
     - Loads of X from SM 1, an atomic add on X from SM 2 and loads of X from
       SM 3 all reach the slice while X's MSHR is pending (memory latency
       400 cycles, 20 cycles between the groups), on four lines.
     - SM 1's loads return the memory value, the atomic returns it as its old
       value, and SM 3's loads return the sum.
   * - ``pm_sys_tags``
     - A tag store to a line in the system window that another SM holds in
       its L1, a system-scope release fence, then a system-scope acquire load
       (or an acquire fence and a relaxed load) from the other SM.
     - The load returns the new tag. No tag-line write appears on AXI because
       of the release.
   * - ``pm_atomic_writearound``
     - Tenant 4 has an empty way mask and a quota of 4, and write responses
       are delayed by 1,500 cycles. Four partial stores to absent lines of
       one slice are written around and take the tenant's four tracking
       entries there. An atomic add then misses in the same slice, followed
       by a load of its line, on four slices at both widths.
     - The atomic returns the model's old value and is answered only after
       a write response of that slice has come back. Memory holds the
       atomic's result and every write-around.

Maintenance commands
--------------------

Each test programs the command through APB and polls ``MAINT_START``. Lines are
made dirty by whole-line stores, a third of them followed by a partial store.
Memory contents are read behind the AXI ports once the block is idle. A flushed
line must hold the reference model's data there. An invalidated line becomes a
host write of the memory contents in the model, so later loads must return what
memory holds. Every line written is then loaded again and checked by the model.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - test
     - stimulus
     - expected outcome
   * - ``maint_flush_tenant``, ``maint_flush_range``, ``maint_flush_all``
     - Tenants 1 to 4 on four SMs each write 24 lines per SM. The command
       selects tenant 2, the lines of SMs 8 and 9 by range, or everything.
       Three tenants that are not selected stream loads and partial stores to
       lines of their own from before the start until the end.
     - Every selected line is in memory and still reads correctly. The
       streaming tenants' response rate during the command is at least 75% of
       their rate before it (walk weight 16 against three tenants of weight
       16). ``FIGURE maint_<name>_cycles`` and ``_stream_ratio`` are printed.
   * - ``maint_inval_tenant``, ``maint_inval_range``, ``maint_inval_all``
     - As for the flushes with an invalidate. ``maint_inval_all`` has no
       streaming tenants, because their lines would be selected.
     - Selected lines read as memory, which still holds the data from before
       the stores, and at least one dirty line was discarded. Lines not
       selected keep their data.
   * - ``maint_flush_tags``
     - Tenant 3 stores a tag to 64 lines in eight tag lines per slice, each
       changing the memory value. Flushes follow by range (three tag lines per
       slice), an invalidate of everything, a flush by a tenant that owns no
       line, new tag stores to half of the lines and a flush of everything.
     - No tag line is in memory before the first flush. When each flush is
       done no tag-line write is outstanding, the range flush has written
       exactly the 24 tag lines of its range, the invalidate none, and the
       later flushes every dirty tag line. Acquire loads then read the model's
       tags.
   * - ``maint_walk_tag_stream``
     - Tenant 0 has four dirty lines in set 0x5A of each of slices 0 to 3,
       and tenant *t* of 1 to 4 holds three lines of that set in slice
       *t* - 1. A flush of tenant 0 runs alone, then again with new dirty
       lines while each of tenants 1 to 4 streams tag stores from three SMs
       to the last of tenant 0's lines in its slice, the line the walk works
       on last. A walk slot is stale when a tag write of its way commits one
       or two slots ahead of it, and tag stores of one tag line commit at
       least three slots apart, so each slice meets one streaming tenant.
       Tenant 0 keeps GPU acquire loads of eight lines of the next set of
       slice 0 queued on SMs 1 and 2. They fill the slots between the tag
       stores, and tenant 0 comes before tenant 1 in the round-robin, so a
       pick of the walker can follow a tag store directly. The streamed flush
       is repeated with the stream and walker weights of up to eight tries (1
       and 1, 16 and 16, 1 and 16, 2 and 4, 16 and 1, 4 and 4, 2 and 1, 1 and
       2) until the walk of slice 0 takes the hold.
     - Every streamed flush completes within 30,000 cycles and meets at
       most six stale slots in a row in slice 0, one of them meets four and
       takes the hold, and every flushed line is in memory. The longest
       flush is printed as ``maint_walk_tag_stream_cycles``, with the walk
       slots of slice 0 by result in each try.
   * - ``maint_reset_mid_flush``
     - A flush of everything is reset 600 cycles after its start, with an SM
       load and an APB read of ``MAINT_START`` in the first cycle after reset.
       A second flush follows new stores.
     - ``MAINT_START``, ``MAINT_DONE`` and ``MAINT_CMD`` read their reset
       values. Every request is answered, and the second flush completes with
       every line in memory.
   * - ``apb_regs``
     - Reset values, every field of the maintenance registers, the reserved
       ``SELECT`` value, the weight clamp, a write of 0 to ``MAINT_START``,
       ``MAINT_DONE`` write-one-to-clear, and ``PSLVERR`` from 0x11C to 0x3FC.
       An empty range is flushed.
     - As in the interface specification.

System scope and atomics
------------------------

These tests drive system scope and atomics through the SM ports. Host writes
are made through the memory model's backdoor, and the reference model makes a
host write to a system-attribute line visible to an SM from its next
system-scope acquire on (and to a system-scope acquire load of that line).
The memory model can delay the reads of one address range and every write
response, which the tests use to hold a tag line pending or a system release
open.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - test
     - stimulus
     - expected outcome
   * - ``sys_msg_pass``
     - Four producer and consumer pairs of tenant 2 in its system window. The
       consumer holds the data lines in its L1. The producer stores them and
       writes the flag with a SYS release store, or in the second round with a
       SYS release fence and a relaxed store. The consumer polls with SYS
       acquire loads, or with a SYS acquire fence and a relaxed load.
     - The AXI memory holds every data store when the release is answered,
       the consumer sees the flag and then the new data, and memory holds
       every line at the end.
   * - ``sys_msg_pass_to_host``
     - Four rounds in which SM 0 of tenant 2 stores eight system lines (whole,
       sector and byte stores, half of them absent from the L2) with write
       responses delayed by 300 cycles, then writes a flag with a SYS release
       store or a SYS release fence and a relaxed store. The host polls the
       flag in memory every cycle.
     - When the flag reaches memory every data store is already there.
   * - ``sys_msg_pass_from_host``
     - SM 1 of tenant 2 holds four system lines and a flag in its L1 and the
       L2. The host writes the lines and then the flag in memory. SM 1 polls
       the flag with SYS acquire loads, or with a SYS acquire fence and a
       relaxed load, and then loads the lines.
     - The flag is seen, and the lines return the host's data.
   * - ``sys_acquire_load_host``
     - A system line is loaded twice (held in the L1 and the L2), the host
       writes it, and a SYS acquire load follows, on every slice. Then, with
       400-cycle memory latency, a SYS acquire load of a line whose MSHR read
       left before the host write.
     - Every SYS acquire load returns the host's data.
   * - ``pm_dr3_marker_ack``
     - First, stores to system lines on every slice, with every write
       response delayed by 1,500 cycles, and a SYS release fence. Then the
       protocol-model case, while four other tenants stream misses to the
       slice so that fills take its top-priority slots: a system line held in
       the L2 is written by the host, and a SYS acquire fence and an atomic
       add follow. A second round first runs a SYS acquire of the tenant from
       SM 2, so that the marker of the next acquire waits for its walk, and
       loads the line only after it.
     - The release is answered only when every system write-through of the
       tenant has its write response, and memory holds the stores. Each
       atomic returns the host data, and memory holds the sum after a SYS
       release.
   * - ``pm_dr3_walk_wait``
     - Four rounds. SM 0 loads four system lines of one slice, in sets 0x00,
       0x55, 0xAA and 0xFF, so that the walk meets some of them late whatever
       its order. SM 1 issues a SYS acquire fence, the host writes the lines,
       and SM 0 issues a SYS acquire fence at once and loads them, while four
       other tenants keep the slice busy.
     - Every load returns the host data. The second acquire is answered more
       than 256 cycles after the first was offered, because it waits for a
       walk of 256 steps.
   * - ``pm_parked_marker_flip``
     - Four rounds while four other tenants keep slice 4 busy. SM 1 issues a
       SYS acquire fence, SM 0 then loads a system line of slice 4, which is
       filled during the walk, the host writes the line, and SM 0 issues a
       SYS acquire fence and loads the line again.
     - The marker of SM 0's fence is parked in slice 4 in every round, and
       every load after the fence returns the host data.
   * - ``pm_release_parked_atomic``
     - Reads take 20 cycles, except 600 for an absent system line X of slice
       6, and write responses are delayed by 400 cycles. SM 1 of tenant 3
       sends an atomic add on X, and 40 cycles after its handshake SM 0 of
       tenant 3 offers a SYS release fence.
     - The atomic's read of X leaves before the fence is offered. The fence
       is answered after the write response of X, memory then holds the sum,
       and the atomic returns the old value. The fence latency is printed as
       ``pm_release_parked_atomic_fence_cycles``.
   * - ``pm_release_later_atomic``
     - Reads take 20 cycles, except 1,000 for an absent system line X of
       slice 6, and write responses are delayed by 400 cycles. SM 0 of tenant
       3 offers a SYS release fence with no write outstanding, and SM 1 of
       tenant 3 sends an atomic add on X 24 cycles later (about 20 cycles
       after the markers leave the L1). A second case first stores a whole
       system line Y of slice 6 from SM 0, so that the marker there waits
       for Y's write response, and sends the atomic 100 cycles after the
       fence is offered.
     - The fence is answered before the read of X returns, and in the second
       case after Y's write response. The second case is reached only if the
       atomic's read of X leaves before Y's write response, and the test
       fails if it does not. The fence latencies are printed as
       ``pm_release_later_atomic_fence_cycles`` and
       ``pm_release_later_atomic_write_ahead_fence_cycles``.
   * - ``fig_sys_acquire_loaded``
     - Tenants 1 to 7 (two SMs each) keep slice 3 busy with GPU acquire loads
       of warm lines. Tenant 0 issues six SYS acquire fences back to back.
     - Every acquire is answered OKAY within the bound below. The worst
       latency is printed as ``sys_acquire_loaded_latency_cycles``, with the
       time of every marker arrival, squash, flip and walk end in the slices
       as ``TRACE`` lines. Every slice takes at least 256 walk
       steps of tenant 0 per acquire, and the sixteen lines loaded before the
       acquires all miss afterwards.
   * - ``sys_acquire_other_warps``
     - SM 1 warms 96 lines of tenant 0 for loads and 96 for stores in the
       slices other than slice 3, and tenants 1 to 7 keep slice 3 busy as in
       ``fig_sys_acquire_loaded``. In each of two rounds SM 1 issues a SYS
       acquire fence, which starts the walk of tenant 0, then warps 2 to 5 of
       SM 0 issue a load and warps 6 to 9 a full-line store of those lines,
       and warp 1 issues a SYS acquire whose marker to slice 3 waits for that
       walk. Warp 1's acquire follows 800 cycles after the fence, when the
       walks of the slices other than slice 3 have ended. The acquire is a
       load of a line of slice 1 in the first round and an atomic add in the
       second, so that its held answer sits on the fill side and then on the
       acknowledgment side of the L1. Each of warps 2 to 9 then issues one
       request at a time, 8 cycles after the last answer, until the acquire
       is answered or its lines run out.
     - At least eight answers of warps 2 to 9 arrive more than 60 cycles
       after the acquire was taken and before it is answered, and every load
       and store of those warps is answered within 150 cycles of being
       offered. The worst is printed as ``sys_acquire_other_warp_cycles``.
   * - ``sys_acquire_behind_walk``
     - As the first round of ``sys_acquire_other_warps``, but warp 1's SYS
       acquire load follows SM 1's fence at once, so its markers reach every
       slice while the walk of tenant 0 that the fence started still runs
       there.
     - As ``sys_acquire_other_warps``. The worst is printed as
       ``sys_acquire_behind_walk_cycles``.
   * - ``sys_acquire_marker_entries``
     - Two rounds while four other tenants keep slice 4 busy. SM 0 loads
       three system lines of slice 2 with warps 1 to 3, SM 1 issues a SYS
       acquire fence, which starts the walk of tenant 3, and the host writes
       the lines. Warps 1 to 3 of SM 0 then issue SYS acquire loads of the
       lines, and warp 4 issues a SYS acquire fence once the marker of the
       first answered load has parked in slice 4.
     - Each acquire load returns the host data and the fence is answered
       OKAY. Slice 4 holds markers of SM 0 in both of its entries for that SM
       at some point of each round, and no acquire of SM 0 is answered before
       the walk in slice 4 has ended.
   * - ``sys_walk_tag_stream``
     - Tenant 0 issues two SYS acquire fences alone, then two more while SMs 4
       to 11 stream tenant 1's tag stores to eight lines it holds in set 0x5A
       of slice 0, so the walk of the first acquire meets a set that tag
       writes keep stale.
     - The second acquire beside the stream is answered OKAY within 6,000
       cycles. Its latency is printed as ``sys_walk_tag_stream_cycles``.
   * - ``sys_shared_line``
     - Tenant 7 shares lines of tenant 6's system window. Four rounds each of:
       tenant 7 writes a system line of tenant 6 and tenant 6 acquires at SYS
       scope; tenant 7 writes sector 0 of an absent line and tenant 6's miss on
       sector 1 is made stale by its acquire; tenant 7's miss is in flight when
       the host writes the line and tenant 6 acquires and loads it; tenant 6
       issues a SYS acquire load of a line that tenant 7 holds dirty. The
       lines are probed at the end.
     - Every load of either tenant returns tenant 7's data, or the host's data
       after the host write, and memory holds tenant 7's data once the lines
       are probed.
   * - ``sys_reset_walk``
     - A reset 100 cycles into the tag RAM walk. Then three resets in the
       middle of SYS acquire fences and SYS acquire loads of four SMs, while
       four other tenants stream misses to slice 3, at different points of
       the rounds. Every SM presents a request in the first cycle after each
       reset. System stores, releases and acquires follow the last one.
     - No SM port is ready and no AXI request is issued within 256 cycles
       after a reset. Every request after each reset is answered and checked,
       and memory holds every store made after the last reset.
   * - ``sys_reset_marker``
     - Four SMs of tenant 1 issue system stores, SYS release and acquire
       fences with write responses delayed by 400 cycles. The block is reset
       300 cycles later, every SM presents a request in the first cycle after
       reset, and the same traffic follows.
     - Every request after reset is answered and checked, and memory holds
       every store made after reset.
   * - ``amo_ops``
     - Every operation at both widths (FP32 add at 32 bits only), a miss and
       then a hit on one element per case, with every semantics at CTA and GPU
       scope, and CAS with matching and differing compare values. Then adds to
       lines that another SM holds in its L1.
     - Each old value equals the model's exact value, ``atags`` holds the
       model's tag of the element's sector and zero elsewhere, and later loads
       see the results.
   * - ``amo_malformed``
     - Opcodes 11 to 15, a wide FADD, misaligned, oversized, undersized and
       empty byte enables, a sector mask other than the element's, and scope
       3, each followed by a well-formed add.
     - REQ_ERROR and no effect.
   * - ``amo_fp32_vectors``
     - 2,048 of the vectors that ``dv/amo/gen_vectors.py`` writes at build
       time (all special-value pairs, the rest sampled evenly), on 64 words.
       Each vector is an exchange of operand *a* followed by an FADD of *b*.
     - The FADD returns *a*, and the next exchange returns the SoftFloat sum.
   * - ``amo_contention``
     - Sixteen SMs of one tenant, four warps each, issue four adds each to one
       32-bit word, and then each SM adds to its own 64-bit word of one line.
     - The returned old values form one chain from the initial value, each
       used once, and the chain ends at the value loaded afterwards.
   * - ``dr4_amo_read_error``
     - An atomic and a load miss on a line whose memory read fails, three
       times, then a GPU release of the same warp, then the error is removed.
     - BUS_ERROR once for each atomic and load, the release completes, and
       the atomic after the error is performed.
   * - ``dr4_amo_no_way``
     - Tenant 3's way mask is emptied through ``SHADOW_WAY_MASK`` and an
       apply. The tenant then issues an add and an xor on each of eight absent
       lines and loads them, one request at a time. On eight more lines an
       add, an xor and a load are issued from three SMs at once.
     - Every atomic is performed once, the loads see the results, and memory
       holds them.
   * - ``amo_sys_line``
     - Integer atomics on system lines, present and absent, one with SYS
       release semantics, then a SYS release fence, then an ACQ_REL SYS
       atomic and a release fence.
     - Memory holds every result when the release is answered.
   * - ``amo_msg_pass``
     - Four producer and consumer pairs. The producer stores data and writes
       a flag with a RELEASE exchange at GPU scope, or an ACQ_REL exchange at
       SYS scope on system lines. The consumer polls with ACQUIRE add or or
       atomics and then loads the data.
     - The consumer sees the token and then the new data.

The bound of ``fig_sys_acquire_loaded`` follows from the walk. A SYS acquire
of a tenant waits for the walk of its previous one, and the walk takes 256
steps in each slice, each a pick of the tenant in the slice's deficit
round-robin. With every tenant backlogged, a tenant of weight *w* gets *w* of
every *W* pipeline cycles, where *W* is the sum of the weights, so the walk in
the loaded slice takes at most 256 *W* / *w* cycles, plus one round of *W*
cycles for the deficit carried in. A further 400 cycles cover the marker round
trips and the flash invalidate. With the reset weights (16 for every tenant)
the bound is 256 x 8 + 128 + 400 = 2,576 cycles. The test reads the active
weights before it computes the bound. Latency is counted from the cycle the
fence is offered at the SM port, because the L1 holds a fence at its port,
without a handshake, for the whole marker round.

The slice testbench has its own system-scope tests, which drive slice flits
directly and write memory behind the slice. Requests sent after such a host
write are checked against the slice testbench model only, because the SM-level
reference model has no host writes.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - slice test
     - stimulus
     - expected outcome
   * - ``sys_acquire``
     - A system line is loaded, a system-acquire marker follows, and the line is
       loaded again.
     - The second load misses.
   * - ``pm_dr2_stale_mshr``
     - A system line misses with a read latency of 400 cycles, a second load
       parks on its MSHR, and a line outside the window misses too. The host
       writes the line, then a system-acquire marker and two more loads
       follow. Memory changes after the first fill has been read.
     - The parked load gets the old data, the load after the marker the new
       data, the line outside the window keeps its MSHR, five loads miss, and
       the line read after the marker is installed and hits.
   * - ``pm_dr3_marker_ack``
     - A system write-through with write responses delayed by 400 cycles, four
       written-around stores of the same tenant 150 cycles later, then a
       system release marker.
     - The marker is answered between 150 and 350 cycles after it is sent, and
       memory holds the write-through.
   * - ``pm_dr3_walk_wait``
     - Three tenants stream hits. Tenant 0 sends two system-acquire markers
       back to back, the host writes a system line, and tenant 0 loads it.
     - The second marker is answered at least 256 cycles after the first,
       every walk step is a pick of tenant 0, at least 256 steps are taken,
       each other tenant gets at least a fifth of the picks, and the load
       misses and returns the host data. The walk time and tenant 0's pick
       share are printed as ``slice_walk_cycles`` and
       ``slice_walk_pick_share_pct``.
   * - ``reset_mid_walk``
     - Reset while a walk runs and a system release marker waits for its write
       responses, with a load queued for the first ready cycle, twice.
     - The load is sent in that cycle, and later markers and loads are
       answered.
   * - ``model_reset_check``
     - The reference model alone: a store of one SM answered while an older
       store of another SM to the same line is not, then a reset and a load
       of the line.
     - The load is checked, and the model is quiet. The test fails on a copy
       of the model whose reset leaves the answered store unresolved.

Host probes
-----------

Each probe test sends probes through the host probe model. When a checked
probe is answered, the testbench requires that the memory model holds no
write of the line in its write queues and that memory holds the line as the
reference model gives it (``probe_expected_memory``). The expected status
comes from ``probe_expected_status``.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - test
     - stimulus
     - expected outcome
   * - ``host_probe``
     - On every slice, probes of an absent line, a clean line and a dirty line
       (a full-line store and a partial store), then loads of the clean and
       dirty lines from another SM.
     - Every probe is answered OKAY, and both loads read memory again. The
       worst latency of the absent-line probes is printed as
       ``probe_absent_latency_cycles``.
   * - ``cc_probe_fill_pending``
     - As in the corner case above, with a memory latency of 600 cycles and
       the probe 100 cycles after the load, on every slice.
     - The probe is answered no earlier than 600 cycles after the load, and
       the line is read twice.
   * - ``pm_probe_write_around``
     - Write responses delayed by 1,500 cycles. A partial store written around
       an absent line, then a probe of it, on every slice. A full-line store
       and a probe on every slice. Seventeen dirty lines of one set, so one
       is evicted, then probes of all seventeen.
     - The probes of written-around lines take at least 1,500 cycles, and no
       probe is answered while a write of its line is outstanding.
   * - ``pm_probe_load_order``
     - Tenant 0 has a quota of four MSHRs and every read takes 600 cycles.
       SM 0 sends eight loads of absent lines of slice 5 and then a load of
       an absent line X of that slice, which waits in the slice's ingress
       behind the quota. X is probed 26 cycles after the load's handshake,
       and the host writes X through the backdoor in the cycle the probe is
       answered.
     - X is read after the probe is sent, the probe is answered after that
       read has returned, and the load returns the value X held before the
       host write. The probe latency is printed as
       ``pm_probe_load_order_probe_cycles``.
   * - ``probe_errors``
     - Write responses delayed by 600 cycles and failing for two lines of
       slice 3. A dirty line and a written-around line are probed. Then a
       load misses on a line whose read fails and the line is probed while
       the fill is pending.
     - BUS_ERROR for both failed writes and ``irq_error`` raised. The parked
       load gets BUS_ERROR, the probe of its line OKAY, and a later load of
       the line succeeds.
   * - ``probe_outstanding``
     - Six probes to one slice (four entries) and three to one dirty line,
       back to back. Then five probes of dirty lines of slice 2, with write
       responses delayed by 1,500 cycles, and a probe of an absent line of
       slice 5. Then 96 probes with random gaps of lines that sixteen SMs of
       four tenants load and store at random, while the host takes only 30%
       of the probe responses offered.
     - Every probe is answered OKAY, and every SM request passes the
       reference model. The probe to slice 5 is answered within 1,000
       cycles and before any of the five probes to slice 2.
   * - ``probe_busy_slice``
     - Eight dirty lines of slice 2, with write responses delayed by 1,500
       cycles, are probed back to back (four held by the slice and four by
       the router), followed by one probe of an absent line in each other
       slice.
     - Every probe is answered OKAY. Each probe to another slice is answered
       within 400 cycles of the first probe of the burst, which is printed as
       ``probe_beside_busy_slice_cycles``, and no probe to slice 2 is
       answered within 1,000 cycles.
   * - ``probe_reset``
     - A probe waits for a write-back whose response is delayed by 1,500
       cycles when the block is reset. A probe is presented in the last
       reset cycle and held into the first cycle after reset. The dirty
       line is probed again afterwards.
     - The port is quiet from the first reset edge to the end of the tag
       walk. The discarded probe gets no answer, and the probe presented at
       reset is accepted after the walk and answered OKAY.

The slice unit test ``probe`` probes dirty, partly written, clean and absent
lines, a written-around line with write responses delayed by 800 cycles, and a
line with a fill pending that is loaded again after the probe. It requires no
write of the line to be outstanding at each answer, memory to hold the
model's line and three misses on reloading the probed lines.

Directed tests from the design review
-------------------------------------

Rules S1, S3 and S6 are also checked at unit level by ``dv/l2mem``
``fill_hang`` and ``dv/xbar`` ``store_starve``, ``store_lock``,
``xbar_drr_equal``, ``xbar_drr_3to1``, ``drr_stalled_holder``,
``ingress_stalled_holder``, ``ingress_store_3to1`` and
``ingress_store_beside_loads``. In ``store_lock`` a
two-flit store of SM 15 reaches the head of its channel with fewer than two
credits, and SMs 1 to 14 then offer one load each in index order while the
slice frees one credit every 12 cycles. The store must arrive within 48
cycles. Without the lock every load would take a credit ahead of it.

The next three tests check that a tenant which waits at an input without
being eligible leaves the other tenants their weighted shares. In
``drr_stalled_holder`` tenants 0, 1 and 2, of weights 8, 1 and 16, stream
whole-line stores to slice 0. The slice holds back the commits of tenant 0 for
400 cycles and then commits normally for 300, eight times over, so tenant 0
spends its credits and then waits at the crossbar output without them. In
``ingress_stalled_holder`` the same tenants send loads, the pipeline takes a
pick in 60 percent of cycles, and tenant 0 is put to sleep at the slice input
for 400 cycles of every 1,000, twelve times over, by a squash of its oldest
pick. In ``ingress_store_3to1`` tenants 0 and 1, of weights 48 and 16, stream
whole-line stores to slice 0 while the pipeline takes a pick in 40 percent of
cycles, so a store's channel is often not eligible in the cycle after its
pick.

While tenant 0 lacks credit or sleeps, tenants 1 and 2 must share the output
flits or the picks 1:16, and at other times the three tenants must share them
8:1:16. The stores of ``ingress_store_3to1`` must be picked 3:1. Every share
must lie within 5 percent (relative) of the weight share, and the arbiter under
test must grant in every cycle in which it is enabled and has an eligible
requester. ``drr_stalled_holder`` also requires at least 0.99 flit per cycle
at the output. On a copy of the arbiter in which a requester that waits
without being eligible holds the round open for as long as it waits, instead
of for 15 cycles, tenant 1 took 0.494 of the output in ``drr_stalled_holder``
and 0.493 of the picks in ``ingress_stalled_holder``. With the arbiter that ended a round whenever no
eligible requester was in credit, tenant 0 of ``ingress_store_3to1`` took
0.567 of the stores.

``ingress_store_beside_loads`` mixes request sizes at one input. Tenant 0
streams whole-line stores from SMs 0 to 5, and tenants 1 and 2 stream loads
from SMs 6 to 10 and 11 to 15, all to slice 0, whose pipeline takes a pick in
every cycle except the second slot of a store, which it charges to the store's
tenant as the slice does (the bench's ``line_gap``). Every source keeps requests queued, so all three tenants stay
backlogged. With weights 8, 1 and 16 tenant 0 must receive 0.32 of the flits
picked at the slice input, a store counting two flits and a load one, tenant 1
0.04 and tenant 2 0.64, each within 5 percent (relative). Every source must
have a request queued in at least 99 percent of the 4,000 measured cycles, and
both the output arbiter and the ingress arbiter must grant in every enabled
cycle with an eligible requester. ``ingress_store_beside_loads_equal`` repeats
the test with every weight at 16, where each tenant must receive a third of the
flits.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - test
     - stimulus
     - expected outcome
   * - ``sr1_noway_fill_tag_wait``
     - The tenants are placed as in ``fig_isolation``, but tenants 1 to 4 have
       empty way masks and a quota of 68. Their eight SMs tag-store 320 new
       tag lines of slice 3, so dirty tag lines are evicted. With write
       responses delayed by 300 cycles and tag-line reads by 300 cycles more
       than data reads, each SM then loads 24 of its tag-stored lines, oldest
       first, between tag stores to new tag lines. The victim runs as in
       ``fig_isolation`` meanwhile.
     - Every load returns the model's data and tags, no R beat is held back
       by a low RREADY, a dirty tag line is written back while the loads
       run, the no-way streams still run at the end of the window, and the
       victim meets the ``fig_isolation`` pass condition.
   * - ``pm_tag_store_shared_tag_line``
     - As listed with the model results (SR2).
     - No false TAG_FAULT, and the L1 installs the new tag.
   * - ``sr3_two_flit_store_starve``
     - SMs 1 to 15 of tenant 1 stream GPU-scope acquire loads of warm lines
       of slice 3, which bypass their L1s. SM 0 of the same tenant loads a line of the
       stores' tag line, then sends 24 full-line stores to slice 3, one at a
       time, 20 cycles apart.
     - Every store is acknowledged within 200 cycles of its handshake, and
       the loads are answered at no less than half the rate measured over
       2,000 cycles before the stores.
   * - ``pm_probe_write_around``
     - As listed with the model results (SR4). The flush by range of the line
       is not yet written.
     - The probe completes only after the write response, and memory holds the
       write.
   * - ``sr5_two_writeback_entries``
     - Setup as ``fig_isolation``. Tenants 1 and 2 stream full-line stores
       that evict dirty lines, tenants 3 and 4 write-arounds and tenants 5 to
       7 tag stores that each need a new tag line and evict dirty tag lines.
       The victim runs eight rounds of 16 loads that miss and evict its own
       dirty lines, each in a tag line of its own, and then stores to the
       loaded lines.
     - Every victim miss is answered within 2,000 cycles: two write round
       trips for its tag write-back to enter the pool and one tag read, at
       500 cycles each for 400-cycle memory with queueing, and 500 cycles for
       the rest of the path. The aggressors must still have requests queued
       at the end.
   * - ``dr7_isolation_tag_set``
     - As ``sr5_two_writeback_entries``, but every aggressor sends tag stores
       to new tag lines of one tag-cache set in each slice, and the victim's
       lines have their tag lines in the same set.
     - As ``sr5_two_writeback_entries``.
   * - ``sr6_xbar_weights``
     - Tenant 1 on two SMs with weight 48 and tenant 2 on fourteen SMs with
       weight 16 stream full-line stores to one slice. Each SM stores to 16
       lines of its own, which stay in the L2, so memory does not limit the
       stream. Acknowledgments are counted over 3,000 cycles after a lead of
       1,000, at two flits each, and every SM must still have stores queued
       at the end.
     - Tenant 1 receives at least 90% of three quarters of the slice input
       bandwidth in flits (67.5% of the flits of both tenants).
   * - ``share_store_beside_loads``, ``share_store_beside_loads_equal``
     - Way masks and quotas keep their reset values, and 64 lines of slice 4,
       four for each SM, are loaded into the L2 first. Tenant 1 on SMs 0 to 5
       sends relaxed whole-line stores, and tenants 2 and 3 on SMs 6 to 10 and
       11 to 15 send single-sector GPU-scope acquire loads, each SM to its own
       lines and with four requests queued. The weights of tenants 1, 2 and 3
       are 8, 1 and 16, or 16 in every tenant for the second test. Answers are
       counted over 4,096 cycles after a lead of 1,000, as flits of the slice
       input, two for a store and one for a load.
     - Every tenant receives its weight over the sum of the three weights of
       the flits within 5% of it, no AXI read is accepted in the window, and
       each tenant's ports are held back in at least half of its SM cycles.
   * - ``dr7_tag_store_read_error``
     - On slices 1 and 5, line A is present in the L2 and its tag line has
       been pushed out of the tag cache by sixteen tag lines of the same
       tag-cache set. The tag line's read is delayed by 1,200 cycles and
       fails. A load of line B, which shares the tag line, misses, and 100
       cycles later a tag store to A and a store to the absent line D of the
       same tag line follow. A second tag store to A then fetches the tag
       line itself and fails again. The error is removed, and A, B and D are
       loaded and A is tag-stored once more.
     - The load of B and both tag stores are answered BUS_ERROR, the first
       tag store no earlier than the failing R beat. A keeps its old tags in
       GPU acquire and relaxed loads, and the last tag store takes effect.
   * - ``dr9_duplicate_miss``
     - As ``fig_isolation``, but each aggressor tenant's two SMs load the
       same new lines one sector at a time, so that up to eight loads of a
       line reach its slice while the line is missing.
     - As ``fig_isolation``.
   * - ``dr13_fill_egress_full``
     - Six SMs of tenant 1 stream full-line GPU acquire loads of warm lines of
       slice 3. Two flits are answered per pick and the egress sends one flit
       per cycle, so the tenant's egress share should stay full, although the
       ports do not show it. Every 60 cycles
       SMs 6 and 7 of tenant 1 load one new line of slice 3 together, so the
       second load parks on the first one's MSHR. Tenant 2 on SMs 8 and 9
       offers a GPU acquire load of a warm line of slice 3 every 8 cycles
       for 3,000 cycles.
     - Every parked load is answered once with the model's data, and tenant
       2 has at least 90% of its loads answered within the window and a 99th
       percentile latency of at most 120 cycles.

Requests that meet at the top level
-----------------------------------

These tests take the rules of the interface specification where two events
meet on one register, line or memory write, each with its outcome from the
specification and the reference model. A write-around is made by a store of a
few bytes to an absent line, because a store of whole sectors is installed.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - test
     - stimulus
     - expected outcome
   * - ``cc_err_status_races``
     - Write-arounds to failing addresses of slices 2 and 6, first one at a
       time, then together with the write delay of slice 2 steered so that
       the failing responses arrive in the same cycle or up to two cycles
       apart. Then sixteen clears of ``ERR_STATUS`` whose last cycle moves
       across the failing response of a single write.
     - The first error is kept with its ``AWADDR``, a later one sets MULTIPLE
       only, and a tie records slice 2. ``irq_error`` rises within eight
       cycles. An error not yet visible when a clear ends is recorded after
       it, and at least one clear must meet such an error.
   * - ``cc_flush_write_around``, ``cc_flush_other_range_write``
     - Write responses delayed by 1,500 cycles. Write-arounds on every slice,
       then a flush and, in a second round, an invalidate by range, whose
       range holds the written-around lines or lies elsewhere.
     - The command completes only when no write of those lines is
       outstanding, because it waits for every write outstanding at its
       start.
   * - ``cc_maint_start_busy``
     - A flush by range runs with write responses delayed. Meanwhile
       ``MAINT_CMD`` is rewritten to a flush of every line and
       ``MAINT_START`` is written again. A further start follows the end.
     - The second start has no effect, so lines outside the range stay
       dirty. The next start flushes them and clears ``MAINT_DONE``.
   * - ``cc_malformed_release``
     - A SYNC-mode store waits 1,500 cycles for its tag line. The same warp
       then sends a malformed release (six kinds, GPU and SYS scope) and a
       GPU release fence. A CTA fence is answered first, so the L1's tag RAM
       clear after reset is not part of the answer times.
     - REQ_ERROR within 240 cycles of the store, ahead of it, and no marker
       leaves the L1 between the malformed release and its answer. The fence
       is answered after the store.
   * - ``cc_probe_parked_writes``
     - On every slice a load misses with a 600-cycle read, a store and an
       atomic of the line follow, then a probe and a further load.
     - The probe is answered after the store and the atomic, with memory
       holding both, and the load after it reads memory. The slice test
       ``probe_parked_writes`` makes the same case on one slice.
   * - ``cc_probe_quiet_paths``
     - Probes of an absent line, and of a dirty line with a dirty tag line
       that another SM holds in its L1.
     - The absent line costs no memory access, the tag line is not written
       back, and the L1 copy still hits.
   * - ``cc_apply_waits_writes``
     - Tenant 3 has write-arounds outstanding for 1,500 cycles when an apply
       starts. A load of the tenant, shadow writes and a second start follow
       during the apply. An idle apply follows.
     - The apply ends after the write responses, with the shadows written
       during it, and the load is answered after it. The idle apply ends
       within eight cycles.
   * - ``cc_tag_refetch_hit``
     - A SYNC tenant's line stays in the L2 while its dirty tag line is
       pushed out of the tag cache before each of five requests: acquire
       loads with the right and a wrong tag, a relaxed load from another SM,
       a wrong-tag store beside a miss on a line of the same tag line, and a
       store.
     - The tag line reaches memory, and every request sees the stored tags.
   * - ``cc_reset_clears_state``
     - Full and overflowing fault queues, counters, a write error, an apply,
       a system window and a finished command, then a reset with an APB read
       in the first cycle after it.
     - Every output is quiet in reset, the read completes with one wait
       state, every register reads its reset value, and a fault after reset
       is queued alone.
   * - ``cc_fault_queue_edges``
     - An ASYNC tenant pops an empty queue, then faults on sectors 1 and 3
       but not 0 with a load, a store and an acquire load, then overflows the
       queue.
     - The pop has no effect. The records name sector 1 in order, with ASYNC
       set for the load and the store only. ``irq_fault`` falls with the pop
       that empties the queue, and a write clears ``FQ_OVERFLOW``.

Bounds under load
-----------------

These tests load the block until a bound of the specification is reached and
check it at the ports. A bound that the specification gives in walk slots or
steps is turned into cycles with the share of the deficit round-robin, and a
delay for which the specification gives no bound is printed as a ``FIGURE``
line only.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - test
     - stimulus
     - expected outcome
   * - ``bound_maint_walk``
     - At a fixed memory latency of 40 cycles, tenant 0 has four dirty lines
       in set 0x3C of slice 0 and four in set 0x7C, and tenant 1 holds eight
       further lines of set 0x3C. A flush of tenant 0 runs alone, then while
       SMs 4 to 11 stream tenant 1's GPU acquire loads of its eight lines,
       whole-sector stores to 32 other lines of the set in turn (each
       allocates its line with a tag write of the set), or tag stores to the
       last of tenant 0's lines there, the line the walk works on last, while
       SMs 1 and 2 keep GPU acquire loads of tenant 0 to eight lines of set
       0x3D queued. The tag-store flush is repeated with the weights of tenant
       1 and the walker of up to eight tries (2 and 2, 16 and 16, 1 and 16, 2
       and 16, 4 and 16, 1 and 1, 16 and 1, 2 and 4) until one meets four
       stale slots in a row.
       The spacing of the flush's write-backs on the AXI port gives the walk
       slots spent per line in each set.
     - Beside the tag stores the walk meets four stale slots in a row in
       slice 0. Beside every stream and in every try the write-backs of set
       0x3C are at most 37 times as far apart as those of set 0x7C, and the
       flush takes at most the quiet flush plus 444 walk slots of 24 cycles
       (one per set, one per own line, 36 stale slots ahead of each result
       at set 0x3C).
   * - ``bound_sys_walk``
     - The loads and tag stores of ``bound_maint_walk`` at set 4 of slice
       0, then its stores, while tenant 0, holding four system lines in the
       streamed set, issues two SYS acquire fences back to back, so that the
       second waits for the walk of the first. A step is stale when a store
       ahead of it takes one of tenant 0's old ways as its victim, and the
       stores take them soon after the flip, so the stores are tried at sets
       4, 8, 12, 16, 2, 6, 10 and 20 until the walk restarts.
     - Beside the stores the walk of slice 0 restarts and takes more steps
       than beside the loads. Beside every stream and in every try it takes
       at most 256 + 4 x 36 steps, and the second acquire is answered at
       most (256 + 4 x 36) *W* / *w* + *W* + 400 cycles after the first,
       where *w* is tenant 0's weight and *W* the sum of the weights of
       tenants 0 and 1.
   * - ``bound_sys_walk_hold``
     - Tenant 0 holds twelve clean system lines in one set of slice 0, and
       tenant 1 the other four ways, to which SMs 4 to 11 store 32 lines in
       turn while tenant 0 issues two SYS acquire fences back to back. After
       the flip every allocation of the stores takes the lowest of tenant
       0's old ways, and a step at the set is stale when such a store
       commits one or two slots ahead of it. A step that finds the set
       unchanged clears every old way there, so the set lies within a few
       steps of the start. The tries use sets 4, 8, 12, 5, 6, 0, 4 and 8 with
       weights of tenants 0 and 1 of 16 and 16 in the first five, then 1
       and 4, 8 and 16, and 4 and 16, until the walk takes the hold.
     - The walk of slice 0 rewinds four times in a row at the set and takes
       the hold in one try, and no try rewinds one set more than six times
       in a row. In every try the walk takes at most 256 + 4 x 36 steps and
       the second acquire is answered within the bound of
       ``bound_sys_walk``. The longest answer and walk are printed as
       ``bound_sys_walk_hold_cycles`` and ``bound_sys_walk_hold_steps``.
   * - ``bound_l1_queue``
     - Tenant 2 has a quota of four MSHRs, and the memory latency is a fixed
       3,000 cycles. SMs 1 to 7 of tenant 2 fill tenant 2's channel in slice 5
       with misses. SM 0 of tenant 2 then offers a miss to slice 5, 39 misses
       to other slices and, on one line, a store, a load, a sector store, a
       load, an atomic add and a load, each from a warp of its own.
     - In the 900 cycles after its first request SM 0 takes exactly eleven
       requests (eight queue rows, the presented flit and the two entries of
       the crossbar input) and answers none. Its first miss is answered at
       least two memory latencies after it was taken, so it waited for a
       credit. Every answer passes the reference model, so the loads of the
       shared line see the writes before them in port order.
   * - ``bound_sys_release_atomics``
     - SMs 1 to 7 of tenant 3 keep atomic adds on new system lines of slice 6
       queued, so each misses and parks. SM 0 of tenant 3 issues a SYS release
       fence alone, then twice while the stream runs. The stream stops when
       the fence is answered, or at the latest 3,000 or 9,000 cycles after
       it is offered. At slice 6 the testbench counts the atomics of tenant 3
       taken before the marker and the write responses on the tenant's
       write-through ID.
     - The fence is answered OKAY, at most 1,000 cycles after the last atomic
       of the stream is answered. Slice 6 answers each marker no earlier than
       the write response of the last atomic taken before it, and at most 64
       cycles after that response or the marker's arrival, whichever is later
       (Release in Memory model). The fence delays are printed as
       ``bound_sys_release_parked_atomics_<cycles>_cycles`` and the slice's
       answer delays as ``bound_sys_release_<case>_answer_cycles``.
   * - ``bound_probe_loaded``
     - Tenant 0 holds four dirty and four clean lines of slice 2, and four
       lines are absent. Each of the twelve is probed on its own, with the
       slice quiet, while tenants 1 to 7 on SMs 2 to 15 load warm lines of
       their own there, and while they load new lines.
     - Every probe is answered OKAY with memory holding the line. The worst
       and mean latencies are printed as ``FIGURE`` lines, with the worst
       for each line state, because the specification gives no probe bound
       for a loaded slice.

Directed tests of the pick skid, the MSHR query and the tag-cache slots
-----------------------------------------------------------------------

These tests aim at the slice changes most likely to hide a fault: the pick skid
and the squash taken in the pick cycle, the registered MSHR query with its
forwarding, the tag victim slot per tenant with the fresh-line rule, the
registered candidates of the request crossbar, and the probe order. Every response is checked by the reference model, and each test
ends with a flush of every line, after which memory is checked against the
model (with tags, except in ``vf_probe_behind_writes``).

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - test
     - stimulus
     - expected outcome
   * - ``vf_flush_tenant_stream``
     - Tenant 1 on SMs 0 to 11 streams loads, acquire loads, stores,
       write-arounds, atomics and tag stores to 16 lines of slice 3 with no
       gaps, and tenant 2 on SMs 12 to 15 streams to 16 lines of its own
       there. 24 further lines of tenant 1 in slice 3 are made dirty before
       each round and only loaded during it. A flush of tenant 1 starts 100
       to 500 cycles into the stream, in four rounds with walk weights 1,
       16, 4 and 64.
     - Every request is answered once with the model's data, and at the end
       of each flush memory holds every dirty line that was not written
       during it. The flush length of each round is printed.
   * - ``vf_acquire_squash_stream``
     - Tenant 1 on SMs 0 to 9 streams as above to eight ordinary and eight
       system lines of slice 3, while SM 10 issues SYS acquire fences and
       SYS release stores and SM 11 SYS acquire loads and ACQ_REL atomics of
       the system lines, 24 of each in every round of three, so that
       markers squash tenant 1's channel while its picks stream. Tenant 2
       streams beside it.
     - Every request is answered once with the model's data and status.
   * - ``vf_fill_race_ops``
     - At a fixed memory latency of 300 cycles, a load, an atomic or a
       write-around starts the miss of a new line, and 0 to 6 cycles later
       SMs 1 to 8 send a store, two atomic adds on the same element, GPU
       acquire loads, a write-around, a tag store, and from SM 6 a load, a
       write-around, an atomic and a load back to back, in 36 rounds over
       all slices.
     - Every answer as the model gives it, the atomic adds chained, and a
       final GPU acquire load and memory as the model gives them.
   * - ``vf_fill_return_window``
     - At a fixed memory latency of 200 cycles, a load, an atomic or a GPU
       acquire load misses a new line, and a store, a load, an atomic, a
       write-around and a GPU acquire load of that line follow from SMs 1 to
       5, with a miss and a write-around of a second new line of the slice,
       150 to 330 cycles later in steps of 3, so that they meet the fill,
       the install and the free of the first MSHR at every offset.
     - As ``vf_fill_race_ops``.
   * - ``vf_tag_alias_tenants``
     - Tenants 1 and 2 in SYNC mode tag-store 12 lines each in slice 6 whose
       tag lines share one tag-cache set (tag-line numbers 4,096 apart), then
       SMs 0 to 7 (tenant 1) and 8 to 15 (tenant 2) stream tag stores, acquire
       and relaxed loads and stores of their lines, with a wrong pointer tag
       in one request of ten, and loads and stores of new lines of the same
       tag-cache set checked with the tags memory holds.
     - Every answer and fault as the model gives it, and the tags in memory
       after the final flush.
   * - ``vf_probe_behind_writes``
     - While tenant 2 on SMs 8 to 15 streams full-line stores and
       write-arounds to slice 5, a line of slice 5 is written by a full-line
       store, a write-around, a system write-through, a system atomic, or a
       write-around that meets the line's pending fill, and is probed as soon
       as the write is answered, in 30 rounds.
     - Every probe is answered OKAY with memory holding the line and no
       write of the line outstanding, and a GPU acquire load after it
       returns the model's data. The stream must still have writes queued
       after the last probe.
   * - ``vf_xbar_weights_stream``
     - Eight tenants on two SMs each stream as in ``vf_flush_tenant_stream``
       through slice 1 with no gaps, 250 requests per SM, on eight lines of
       their own and four lines that every tenant writes, while the weight
       of one tenant at a time is applied, six times.
     - Every request is answered once with the model's data, and ``WEIGHT``
       shows each applied value.

Constrained-random test
-----------------------

``rand_full_mix_a`` to ``rand_full_mix_d`` run every operation of the SM port
together, on four fixed seeds, and ``long_rand_full_mix`` runs ten times as
long outside the regression. The stimulus, its shares and the events of each
phase are given in the verification manual. The test aims at the interactions
that the directed tests take one at a time.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Interaction
     - How the test produces it
   * - Scope rules across SMs and tenants
     - Relaxed, acquire and release requests at CTA, GPU and SYS scope on
       private, shared and system lines of eight tenants at once.
   * - Tag checks
     - OFF, SYNC and ASYNC tenants, pointer tags wrong in about one request
       in seven, tag stores that change a line's colour.
   * - Atomics
     - Every operation at both widths on every kind of line, mixed with
       stores and tag stores to the same lines.
   * - Host side
     - Host writes to system lines, loads of lines only the host writes, and
       probes of random lines while the SMs run.
   * - Maintenance and applies
     - Flushes of every selection under traffic, invalidates of every
       selection on a quiet block, and applies of random way masks (some
       empty), weights and quotas under traffic.
   * - Memory
     - Latency random or fixed from 150 to 400 cycles, ready stalls, failing
       read and write ranges for one phase.
   * - Reset
     - One reset in mid-traffic with a request at every SM in the first
       cycle after it.

Every response is checked by the reference model. Memory is checked after the
probes of every line and at the end, after a flush of every line, where each
byte and tag must hold a write that no other performed write is ordered
after. A seed that fails stays in ``dv/top/tests.txt`` and is listed in
``dv/known_failures.txt``.

Stress tests of the tag stream
------------------------------

Both tests run traffic that the specification allows together against one
slice's tag cache, with every response checked by the reference model and
memory checked with tags after a final flush of every line. Requests are made
a few at a time for each SM, so pointer tags follow the tag stores accepted so
far. The seed chooses the memory timing, either that of
``tag_store_victim_stream`` (reads of 20 to 60 cycles, write responses 150 to
400 cycles later) or a random latency of 150 to 400 cycles, and ready stalls
of up to 19%.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - test
     - stimulus
     - expected outcome
   * - ``stress_tag_tenants``
     - Every tenant gets a random ``WEIGHT`` of 1 to 255 through an apply,
       and a random check mode. Tenants 1 to 4 on three SMs each send tag
       stores, GPU acquire loads, relaxed loads and stores to 256 tag lines
       of slice 0 in overlapping windows of 112, twice the tag cache, and
       loads and stores to sixteen data lines shared with tenant 0 on SMs 13
       to 15. SM 12 (tenant 1) sends SYS acquire loads and SYS acquire fences
       from warps 0 to 5 and relaxed loads from warps 6 to 11, and tenant 1
       also stores to its system lines, some as SYS releases. The weight of a
       random tenant is applied again under traffic.
     - Every request is answered once with the model's data, tags and
       status, and ``WEIGHT`` shows each applied value.
   * - ``stress_tag_mode_switch``
     - As ``stress_tag_tenants``, with tenants 1 to 4 in SYNC or ASYNC and
       about a third of their stores given a wrong pointer tag. Every 200
       to 800 cycles ``CHECK_MODE`` of one of them is switched between SYNC
       and ASYNC. Their relaxed loads go only to lines whose tags never
       change.
     - As ``stress_tag_tenants``. A store accepted before its tenant's mode
       write completed may follow either mode, and its check, data and
       memory contents must agree with the mode its answer shows. At least
       one store must be in flight across a mode write.

Tests of the tag-line admission review
--------------------------------------

Rows TR2 and TR3 are checked in the slice testbench. In ``dv/slice``
``tr2_same_set_commits`` tenants 0 and 1 have way 0 only. In each of 48 rounds
tenant 0 loads line Y, then tenant 0 misses on line X of the same set while tenant 1
stores to Y (in both orders), then tenant 0 sends two one-sector misses of the set
back to back. Memory must hold the model's data for every line after the sets are
swept, and the checker of ``wbl_l2_pipe_front`` must see no pick write a pending
way. In ``dv/slice`` ``tr3_tag_store_vs_allocation`` tenant 1 sends 240 one-sector
misses over new tag lines of one tag-cache set, so that most of them wait for room
and allocate in their own slots, while tenant 0 tag-stores lines of six present tag
lines of that set. Acquire loads in SYNC mode must see every tag store, and memory
must hold the tags after the set is swept.

In ``dv/slice`` ``tag_store_stream`` tenant 1 loads eight lines of one L2 set, each in
a tag line of its own, and stores a tag to each. It then sends 400 one-sector tag
stores to them from its two sources as fast as its credits allow. The stores fill the
tag cache's op queue, so many lookups are refused while the tag lines stay present and
the stores wait on tag-only MSHRs that no tag-line fetch completes. Every store must be
answered, and acquire loads of every sector in SYNC mode must see the last tag stored.

In ``dv/slice`` ``answer_after_install`` tenants 2 and 3 have way 0 only. With egress
grants withheld, four loads of tenant 2 miss on line X and are parked, and 40 hits of
tenant 2 take its egress space, so that the install answers none of them. Tenant 2's
mask then moves to way 1, and tenant 3 stores a whole line Y of the same set, whose tag
line is present. Once grants resume, every load of X must return X's data.

The same change is checked in the unit testbenches as follows. ``dv/slice``
``no_alloc`` runs tenants without ways beside one that allocates, so that many waiting
MSHRs retry the same tag lines at once and the tag cache's join table fills. Every
request must be answered. In ``dv/l2mem`` ``tag_dirty_refetch`` the lines of the
target's set are dirtied until the target has been written back and evicted, and the
refetch must return the stored tags while write responses come 600 cycles late.
``tag_room_claim`` fills the op queue to its refusal level with eight tag stores in
eight cycles, made to six lines of one set so that the set keeps two clean ways and no
clean op refuses the lookups that follow. The assertion ``a_clean_fetch_bound`` of the ``wbl_tag_cache`` checker
runs in every unit and top-level test, and ``a_clean_victim_first`` fails a test in
which a dirty victim is taken beside a free clean way.

The victim slots are checked by ``dv/l2mem`` ``tag_pool_bound``, in which seven
tenants take dirty victims while write responses come 3,000 cycles late and the
shared tag tracking entries are full. Every fetch must complete within 1,000 cycles,
a tenant with a held slot must be refused a dirty way and woken when the slot is
freed, and another tenant must not be refused. ``a_victim_slot_free`` and
``a_victim_slot_bound`` of the ``wbl_tag_cache`` checker run in every unit and
top-level test, as does ``a_slot_wait_unprotected``, which requires a tenant with a
held slot to take a clean way that the lookups in S2 and S3 have not hit when the set
has one. No directed test reaches that case yet. ``dr7_isolation_tag_set`` gives the top-level bound, but it also
passed on a copy without the slots (1,602 cycles at most against 1,262), so only
``tag_pool_bound`` fails without them. The same test failed with the slots and without
the fresh-line rule (3,207 cycles), because the victim's two tag lines of the set
took each other's way.

In ``dv/slice`` ``tag_victim_wait`` tenant 0 sends 200 tag stores, each to a new tag
line (local line 0x1000000 + 32 *k* + *r*, *r* random below 32), with reads answered in
20 to 60 cycles and writes in 150 to 400. Dirty tag lines leave through the tenant's
victim slot, so tag-only MSHRs wait for their allocation while the slot is held.
``tag_victim_wait_acquire`` does the same with tenants 0 to 2, 72 stores each, and a
GPU-scope acquire load of the stored line after every third. Every request must be
answered. Both hang on a copy whose waiting MSHRs are retried only on tag-line
completions. ``dv/l2mem`` ``tag_redirect_room`` fills the shared tag tracking entries with clean
write-backs whose responses come 3,000 cycles late, then looks up a line in S1 beside
an allocation in S4 that takes its clean way. The allocation's fetch must complete
within 600 cycles, and the line's tags must reach memory. On a copy whose lookups claim
no entry, the redirected store waits at the head of the op queue and
``a_shared_wb_track`` and ``a_clean_fetch_bound`` fire. ``a_shared_wb_track`` of the ``wbl_tag_cache`` checker
requires every shared write-back at the head of the op queue to have its tracking
entry.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - test
     - stimulus
     - expected outcome
   * - ``tr1_one_way_tag_set``
     - Tenant 1 has way 0 only and a quota of 68. Four of its SMs stream 480
       loads of slice 0 that share one L2 set and one tag-cache set, each in a
       tag line of its own. After 2,000 cycles tenant 0 on SM 0 loads 60 new
       lines of slice 0, one at a time, 20 cycles apart.
     - Every load of tenant 0 is answered within 1,000 cycles, and tenant 1's
       stream still runs at the end.
   * - ``tr4_sys_tag_store_pending``
     - Tenant 2 has a system window. Line X of slice 3 is present and its tag
       line has been pushed out of the tag cache. At a fixed memory latency of
       400 cycles a load of line Y, which shares the tag line, misses. 40 cycles
       later a tag store to X follows, and 10 cycles after it a system acquire
       fence of tenant 2 from another SM. A system release from SM 0, a system
       acquire on SM 1 and a GPU-scope acquire load of X on SM 1 follow. A
       second round fails the data read of Y.
     - The acquire load sees the new tag in both rounds, and every answer
       matches the model (BUS_ERROR for Y in the second round only).
   * - ``tr5_tag_store_then_acquire``
     - Tenant 0 in SYNC mode. Line X is present and its tag line has been
       pushed out of the tag cache. At a fixed memory latency of 400 cycles a
       load of line Y, which shares the tag line, misses, and 30 to 42 cycles
       later SM 0 sends a tag store to X followed by a GPU-scope acquire load
       of X with the new tag. Four rounds on slices 0 to 3.
     - The acquire load is answered OKAY with the new tags, and so is a
       later acquire load of X from another SM.

Performance figures
-------------------

Each figure test prints ``FIGURE`` lines and fails below its target. A window
must measure what it names, so the hit-throughput tests fail if any AXI read
is accepted inside their window, and the isolation test fails if the victim's
L2 miss counter moves inside its window. Memory latency is random between 150
and 400 cycles unless a fixed value is given.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - test
     - stimulus
     - pass condition
   * - ``fig_l2_hit``
     - One GPU-scope acquire load and one relaxed load that miss the L1 and
       hit the L2, unloaded, on each slice.
     - at most 36 cycles from request to response
   * - ``fig_tag_check_cost``
     - GPU-scope acquire loads that hit the L2 on each slice, from tenant 2
       with checking off and from tenant 3 in SYNC mode with matching pointer
       tags, unloaded.
     - the checked load takes at most 2 cycles more on every slice
   * - ``fig_hit_bw_1tenant``, ``fig_hit_bw_8tenant``
     - Every SM streams full-line loads over a warm set of 1024 lines of its
       tenant, larger than its L1. A slice receives 128 consecutive local
       lines of each tenant, so eight tenants place four lines in each set.
       Responses faster than 8 cycles (L1 hits) are not counted. The window
       is 3000 cycles.
     - at least 85% of 64 B per cycle per slice, summed over the eight slices
   * - ``fig_miss_bw``
     - All 16 SMs of one tenant stream loads of new lines to slice 0 at a
       fixed memory latency of 173 cycles (300 ns).
     - at least 25.6 GB/s of R beats on the slice's AXI port
   * - ``fig_miss_bw_all_slices``
     - As ``fig_miss_bw``, with the loads spread over all eight slices.
     - at least 25.6 GB/s of data-line R beats per slice
   * - ``fig_wb_bw``
     - 8,192 full-line stores of one tenant to sixteen sets per slice, so
       each set receives 64 lines and evicts 48 dirty lines, at a fixed memory
       latency of 173 cycles. SM ``s`` sends its ``k``-th store to slice
       ``(s + k) mod 8``, so the SMs start on different slices. The 1500-cycle window opens 200 cycles after
       every slice has written back, and the stream must still run at its end.
     - W beats in the window, reported per slice and as the mean and the
       minimum over the slices
   * - ``fig_tag_cache``
     - Sequential loads of new lines over all slices.
     - at least 95% of tag lookups need no tag-line fetch
   * - ``fig_isolation``
     - Every tenant runs on two SMs with weight 16. Tenants 1 to 7 have a
       quota of eight MSHRs and ways 2 to 15. The victim (tenant 0) owns ways
       0 and 1 and holds 2048 warm lines, one per set. It offers 0.5 full-line
       loads per cycle, its one-eighth share of 64 B per cycle per slice.
       The loads arrive one every second cycle, dealt to the victim's SMs in
       turn, and queue at the SM while its port is stalled, so a stall does
       not lower the offered rate. Each run continues the victim's lines
       where the previous run stopped, so none is requested while its L1 can
       still hold it. There are four runs in which the aggressors stream
       loads of new lines, partial stores of new lines (write-arounds),
       full-line stores to sixteen sets per slice that evict dirty lines, and
       tag stores that each need a new tag line and evict dirty tag lines.
       Each run measures 3000 cycles after an 800-cycle lead.
     - the victim receives at least 90% of its share, and the 99th
       percentile of its L2-hit latency is at most 120 cycles, in every run
   * - ``fig_isolation_nine_sm``
     - As ``fig_isolation`` with aggressor loads, but the victim runs on SM 0
       alone, tenant 1 on SMs 1 to 9 and tenants 2 to 7 on one SM each. A
       second run offers the same victim load with every other SM quiet
       (``isolation_nine_sm_alone``), which gives the victim's own limit.
     - as ``fig_isolation``, in both runs
   * - ``share_pair_store_8_24_a``, ``_b``, ``_c``
     - Way masks and quotas at their defaults, ``WEIGHT`` 8 for tenant 1 and
       24 for tenant 2 through the shadow registers and an apply. 64 lines of
       slice 1 are loaded into the L2, 32 by each tenant. Tenant 1 runs on
       SMs 0 to 7 and tenant 2 on SMs 8 to 15, and every SM keeps four
       relaxed whole-line stores (all 128 byte enables) queued at its port,
       each to one of its tenant's 32 lines drawn from the test's ``+seed``
       (101, 211 and 307). Answers are counted by tenant over 4,096 cycles
       after a lead of 1,000. Either tenant alone is answered at one store
       every two cycles.
     - Each tenant's part of the answers is its weight over the sum of the
       two (25% and 75%) within 5% of that share. The window must measure
       what it names: at least 85% of one whole-line store every two cycles,
       the ports of each tenant held back in at least half of its SM cycles,
       and no AXI read. The arbiter of c3c90ee gave 33.35% and 66.65% at
       seeds 101 and 211 and 50% and 50% at 307.
   * - ``share_pair_store_48_16_a``, ``_b``, ``_c``
     - As ``share_pair_store_8_24_a`` on slice 4, with ``WEIGHT`` 48 for
       tenant 1 and 16 for tenant 2, at seeds 401, 503 and 601.
     - 75% and 25%, as ``share_pair_store_8_24_a``. The arbiter of c3c90ee
       gave 50% and 50% at seeds 401 and 503 and 66.70% and 33.30% at 601.
   * - ``share_pair_store_1_3_a``, ``_b``, ``_c``
     - As ``share_pair_store_8_24_a`` on slice 3, with ``WEIGHT`` 1 for
       tenant 1 and 3 for tenant 2, at seeds 701, 809 and 907.
     - 25% and 75%, as ``share_pair_store_8_24_a``. The arbiter of c3c90ee
       gave 33.3% and 66.7% at every seed.
   * - ``share_pair_load_1_16_a``, ``_b``, ``_c``
     - As ``share_pair_store_8_24_a`` on slice 6, with ``WEIGHT`` 1 for
       tenant 1 and 16 for tenant 2, at seeds 1009, 1103 and 1201, but every
       request is a GPU-scope acquire load of one sector, line and sector
       drawn from the seed. These loads bypass the L1, and either tenant
       alone is answered at one load per cycle.
     - 5.88% and 94.12% within 5% of each, at least 85% of one load per
       cycle, the backlog and no AXI read as ``share_pair_store_8_24_a``. The
       arbiter of c3c90ee gave 12.5% and 87.5% at every seed.
