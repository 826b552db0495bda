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
       on a missing one. The protocol models check the same on every path.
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
     - A bound checker on the slice asserts at every eviction that the victim
       is invalid, the filling tenant's own line, or a line whose owner's
       active mask excludes the way. The pipeline model asserts the same.
     - slice checker (not yet written) and the pipeline model
   * - A tenant's reserved MSHRs are always free to it.
     - The MSHR checker (``wbl_l2_mshr_chk``) asserts that a reserved MSHR is
       never given to another tenant and never allocated beyond quota. A
       further assertion that an allocation by a tenant holding fewer than
       four never fails for lack of an entry is not yet written. The pipeline
       model asserts both at its size.
     - slice unit test ``mshr_reserved`` and the pipeline model

Required corner cases
---------------------

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - case and test
     - stimulus
     - expected outcome
   * - A tag store races an acquire load to the same granule
       (``cc_tag_store_vs_acquire``, not yet written)
     - SM 0 tag-stores granule G to tag 5 and releases at GPU scope. SM 1
       issues GPU-scope acquire loads of G with pointer tag 5 in a loop, with
       the tag line present, absent and pending in three runs.
     - The order is free. An acquire ordered before the tag store returns
       TAG_FAULT carrying the old allocation tag and does not invalidate the
       L1, and one ordered after returns OKAY with tag 5. Once SM 1 has seen
       tag 5, every later acquire sees it, and every acquire issued after the
       release completed sees it.
   * - A data hit meets a tag-cache miss (``dr5_tag_miss``)
     - A line present in the L2 whose tag line has been evicted from the tag
       cache receives a tag store, then loads. An absent line whose tag line
       is not cached receives a store.
     - The tag store allocates a tag-only MSHR, is applied when the tag line
       arrives and is acknowledged then. The loads return the new tags.
   * - A way mask shrinks while the removed ways hold dirty lines
       (slice unit test ``mask_shrink``; the top-level ``cc_way_mask_shrink``
       is not yet written)
     - Tenant 1 fills ways 0 to 15 of several sets with dirty lines. Its
       shadow mask is set to ways 0 to 7 and applied. Tenant 2, whose mask
       holds ways 8 to 15, then streams misses to the same sets.
     - The apply completes after tenant 1 quiesces. Tenant 1's lines in ways 8
       to 15 still hit until tenant 2's fills evict them with a write-back.
       Tenant 1's later loads return its stored data from the L2 or memory and
       its new fills use only ways 0 to 7.
   * - A host probe hits a line with a fill pending
       (``cc_probe_fill_pending``, not yet written)
     - A load of X misses with a long memory latency. The host probes X while
       the MSHR is pending, and a second load of X follows the probe.
     - The parked load is answered with memory data first. The probe then
       invalidates X and responds. The second load misses and reads memory.
   * - A tag-mismatched compare-swap arrives under async mode
       (``cc_cas_async_mismatch``, not yet written)
     - Tenant 2 in ASYNC mode issues a compare-swap whose pointer tag differs
       from the granule's tag, present and absent in the L2.
     - TAG_FAULT with both tags, no update in the L2 or memory, the tenant's
       first-fault record is not latched, and the fault queue holds the record.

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
     - ``atomics``, and an atomic parked between two loads
       (``pm_atomic_park_order``, not yet written)
   * - M3, M8
     - loads and victims at a tag-only MSHR
     - ``dr5_tag_miss``
   * - M4
     - system-scope acquire load reads memory
     - ``sys_window``, ``pm_dr2_stale_mshr`` (not yet written)
   * - M5
     - acquire markers and their acknowledgments
     - ``pm_dr3_marker_ack`` (not yet written)
   * - M6, M7
     - system scope covers the window only, tags are not written through
     - ``sys_window``, and a tag store in the window followed by a system
       release (``pm_sys_tags``, not yet written)
   * - M9
     - probe and flush wait for write responses
     - ``pm_probe_write_around``, ``cc_probe_fill_pending`` (not yet written)
   * - M10
     - tag-only MSHR for a tag line fetched for another line
     - ``pm_tag_store_shared_tag_line``
   * - M11
     - tag store updates line and tag cache in one commit
     - ``tag_modes``, ``rand_tags``
   * - M12
     - MSHR completion waits for write-back space
     - atomic on a no-way miss with the buffer full (``pm_atomic_writearound``,
       not yet written)
   * - P1 to P4
     - pipeline squash, victim choice, sleep and wake, commit order
     - ``same_line_seq``, ``rand_private``, ``rand_shared``,
       ``pm_same_set_misses`` and ``pm_fill_meets_parking_load``
   * - S1
     - fill-buffer ownership
     - ``sr1_noway_fill_tag_wait`` (not yet written)
   * - S3, S6
     - credit lock for two-flit stores, tenant DRR at crossbar outputs
     - ``sr3_two_flit_store_starve``, ``sr6_xbar_weights`` (not yet written)
   * - S5
     - tag-line write-back pool
     - ``sr5_two_writeback_entries`` (not yet written)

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

Directed tests from the protocol models
---------------------------------------

Each counterexample of the protocol models becomes a top-level test, with the
stimulus and expected outcome given with the model results. The tests
``dr1_stale_entry``, ``pm_tag_store_shared_tag_line``, ``pm_same_set_misses``
and ``pm_fill_meets_parking_load`` exist. ``pm_dr2_stale_mshr``,
``pm_dr3_marker_ack``, ``pm_dr3_walk_wait`` and ``pm_probe_write_around`` are
not yet written.
``make model`` runs both models with ``BUG`` 0, and the switches
(message-level model ``BUG`` 1 to 7, pipeline model ``BUG`` 1 to 3) are run
by hand and must each fail.

Further directed tests for the rules
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - test
     - stimulus
     - expected outcome
   * - ``pm_atomic_park_order`` (not yet written)
     - Loads of X from SM 1, an atomic add on X from SM 2 and loads of X from
       SM 3 all reach the slice while X's MSHR is pending.
     - SM 1's loads return the memory value, the atomic returns it as its old
       value, and SM 3's loads return the sum.
   * - ``pm_sys_tags`` (not yet written)
     - A tag store to a line in the system window, a system-scope release,
       then a system-scope acquire and load from another SM.
     - The load returns the new tag. No tag-line write appears on AXI because
       of the release.
   * - ``pm_atomic_writearound`` (not yet written)
     - A tenant whose way mask is empty fills its write-back space with
       write-arounds, then issues an atomic that misses.
     - The atomic is answered with the old value once an entry frees, and
       memory holds its result.

Directed tests from the design review
-------------------------------------

Rules S1, S3 and S6 are also checked at unit level by ``dv/l2mem``
``fill_hang`` and ``dv/xbar`` ``store_starve``, ``xbar_drr_equal`` and
``xbar_drr_3to1``.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - test
     - stimulus
     - expected outcome
   * - ``sr1_noway_fill_tag_wait`` (not yet written)
     - Several tenants with empty way masks miss on lines whose tag lines must
       be read back after a dirty tag-line write-back, with data reads
       returned before tag reads. A victim tenant streams L2 hits.
     - Every miss is answered with correct data and tags, RREADY never stays
       low for more than the fill-buffer drain time, and the victim keeps its
       hit rate.
   * - ``pm_tag_store_shared_tag_line``
     - As listed with the model results (SR2).
     - No false TAG_FAULT, and the L1 installs the new tag.
   * - ``sr3_two_flit_store_starve`` (not yet written)
     - SM 0 sends a full-line store to slice 3 while SMs 1 to 15, all of the
       same tenant, stream one-flit loads to slice 3.
     - The store is acknowledged within 200 cycles and the loads keep
       flowing.
   * - ``pm_probe_write_around`` (not yet written)
     - As listed with the model results (SR4), plus a flush by range of the
       line.
     - The probe and the flush complete only after the write response, and
       memory holds the write.
   * - ``sr5_two_writeback_entries`` (not yet written)
     - Seven tenants stream dirty evictions and write-arounds. The victim
       misses on lines whose set holds its dirty line and whose tag-cache set
       holds a dirty tag line.
     - The victim's misses complete within the isolation latency bound.
   * - ``sr6_xbar_weights`` (not yet written)
     - Tenant 1 on two SMs with weight 48 and tenant 2 on fourteen SMs with
       weight 16 stream full-line stores to one slice.
     - Tenant 1 receives at least 90% of three quarters of the slice input
       bandwidth in flits.
