Protocol models
===============

The scope, tag and host-probe protocol and the slice pipeline that carries it
are model-checked with rumur before and beside the RTL. Two Murphi models are
kept in ``model/``:

* ``scope_protocol.m`` is a message-level model of two SMs, two slices and one
  line with its tag line. Every message that a state does not expect is an
  error.
* ``slice_pipeline.m`` is a cycle-level model of one slice pipeline with its
  tag state, MSHRs, target slots, write tracking, channels and host probe.

Both are run by ``make model``, outside CI. Each model has a ``BUG`` constant.
The value 0 checks the rules as specified below. Every other value undoes one
rule, or brings back an earlier one, so that the failing case can be
reproduced.

Running the models
------------------

Each model is translated and compiled as follows (shown for the message-level
model, the pipeline model is built the same way).

.. code-block:: sh

   mkdir -p build/model
   rumur --threads 2 --deadlock-detection stuck \
     --output build/model/scope_protocol.c model/scope_protocol.m
   cc -O2 -mcx16 -o build/model/scope_protocol build/model/scope_protocol.c -lpthread
   build/model/scope_protocol

The verifier prints ``No error found`` and exits with status 0 when every
property holds. A switch is tried by copying the model with its ``BUG``
constant changed, for example
``sed 's/^  BUG: 0;/  BUG: 2;/' model/scope_protocol.m > build/model/bug2.m``.

Deadlock detection is ``stuck``. Both models bound every source of requests
and every environment event, so every path ends, and a rule named ``idle`` is
enabled only when every request has been answered and every table is empty. A
state with no enabled rule is therefore a request that is never answered,
which is how lost responses and hangs are reported.

Each model also lists cover statements for the situations its run must reach
(for example a stale MSHR holding parked requests, a system-acquire marker
parked behind the walk, a probe waiting for a write response, a stale request
reaching commit, a fill committing while a younger request of its line is in
flight). A cover that is never reached fails the run, so a rule that is never
exercised cannot pass unnoticed. With ``BUG`` 0 every cover is reached.

Results
-------

The last run of ``make model`` (rumur 2025.02.02, two threads per model)
gave the following. Both models found no error and reached every cover.

.. list-table::
   :header-rows: 1
   :widths: 26 18 18 18

   * - model
     - states
     - rules fired
     - time (s)
   * - ``scope_protocol.m``
     - 10,208,093
     - 37,669,694
     - 269
   * - ``slice_pipeline.m``
     - 2,354,819
     - 5,565,727
     - 68

The times are the verifiers' own wall-clock figures on the shared eight-core
machine, whose load average was between 8 and 11 during the run. The whole
target, both translations and compilations included, took 376 s of wall-clock
time and 254 s of CPU time. An earlier run of the same message-level model at
a load average of about 8 took 101 s. Both models stay under five minutes on
two threads, so neither was cut down further than described under What it
leaves out.

The switches below were run once each on the same machine, each with two
threads, while other jobs loaded it to a load average of between 8 and 25.
A run that finds an error stops at the first one.

.. list-table::
   :header-rows: 1
   :widths: 22 10 48 20

   * - model
     - ``BUG``
     - result
     - states, time
   * - ``scope_protocol.m``
     - 1
     - a load merged into a miss entry after the SM's own store is answered
       from a read that the slice ordered before the store (DR1)
     - 91,197, 2 s
   * - ``scope_protocol.m``
     - 2
     - a load after a system-scope acquire parks on a stale MSHR and misses a
       host write released before the acquire (DR2)
     - 1,650,764, 49 s
   * - ``scope_protocol.m``
     - 3
     - as 4, reached through acquires that are not acknowledged
     - 3,171,522, 224 s
   * - ``scope_protocol.m``
     - 4
     - a further system-acquire marker flips the epoch back before the walk has
       cleared an old line, which hits again and returns data older than a
       later write (DR3)
     - 3,349,767, 132 s
   * - ``scope_protocol.m``
     - 5
     - a store parked on another line's MSHR is overtaken by a later miss of its
       own line, whose read leaves for memory before the store's write-around
       (SR2)
     - 21,107, 1 s
   * - ``scope_protocol.m``
     - 6
     - a host probe is answered while an atomic's write-around of its line is
       still in the write-back buffer, and memory lacks the write (SR4)
     - 55,775, 3 s
   * - ``scope_protocol.m``
     - 7
     - no error, see below
     - 9,727,702, 555 s
   * - ``scope_protocol.m``
     - 8
     - a load of SM 0 reaches the slice, then a probe of its absent line acts
       at once and is answered while the load still waits in its channel, so
       the load is ordered after the probe
     - 1,442, 0 s
   * - ``scope_protocol.m``
     - 9
     - SM 0's system release marker commits with no write outstanding, an
       atomic of SM 1 then misses and parks, and the marker waits for that
       atomic although nothing ordered before it is outstanding
     - 20,514, 0 s
   * - ``scope_protocol.m``
     - 10
     - an atomic of SM 1 misses and parks, SM 0's system release marker
       commits after it, and the release is answered before the atomic has
       been performed
     - 44,225, 0 s
   * - ``scope_protocol.m``
     - 11
     - SM 1's acquire starts the walk, SM 0 then misses on the line, which is
       installed in the new epoch, the host writes memory, and SM 0's acquire
       marker is parked and answered after the walk without a flip, so SM 0's
       next load hits the line and misses the host write
     - 3,707,792, 36 s
   * - ``slice_pipeline.m``
     - 1
     - two back-to-back load misses to different lines of one set take the same
       victim way
     - 8,702, 0 s
   * - ``slice_pipeline.m``
     - 2
     - as 1, with the in-flight check comparing lines instead of sets
     - 8,967, 0 s
   * - ``slice_pipeline.m``
     - 3
     - a load that read an MSHR match parks on the MSHR after its fill was
       installed and the MSHR freed
     - 261,441, 6 s
   * - ``slice_pipeline.m``
     - 4
     - a load of line A reaches the channel, a probe of A is accepted next
       and is issued, acts on the absent line and is answered before the load
       commits
     - 17,627, 0 s

The verifiers search with several threads, so the number of states before the
first error, and the trace found, can change from run to run.

``BUG`` 7 no longer fails. System-acquire markers now commit in channel order
at the slice, so a request that the SM issues after the acquire is behind the
marker in the same channel and meets the new epoch, whether or not the L1
waits for the acknowledgment. The model has one line and so one home slice,
and cannot show a case where the acknowledgments are needed. ``BUG`` 3 fails
only because it also removes the wait for the walk.

``BUG`` 8 and pipeline ``BUG`` 4 restore the earlier probe rule, and ``BUG``
9 the earlier release rule. The shortest traces that the verifiers find for
the probe involve a load, whose ordering after the probe the earlier rule
allowed. The case that the probe rule was changed for is a store that reached
the slice while the line's fill was pending and was performed after the probe
was answered. With the rules as specified both models reach it (the covers of
a probe waiting for a store of its line) and answer the probe only after the
store's write response.

The earlier release rule holds a marker on an atomic ordered after it
(``BUG`` 9), but the message-level model cannot show that such a wait is
unbounded. Its one line has one MSHR, so every atomic parked behind the
marker is performed in the same completion, after which nothing holds the
marker. A marker starves only while some atomic of its tenant is parked in
every cycle, which needs atomics on other lines that park before the earlier
ones are performed, and rumur checks no liveness under fairness. The top-level test ``bound_sys_release_atomics``
measures the delay.

With the rules as specified neither model finds an error. Writing the models
found the open points listed under Rules, and the switches show that each rule
is needed at this size, except the system-acquire acknowledgment as above.

Message-level model
-------------------

Contents
~~~~~~~~

The line is homed on slice 0, and slice 1 holds no copy, so slice 1 only
answers markers. Each SM has one warp, an L1 copy of the line, two miss
entries and a scope engine.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - part
     - modelled state and actions
   * - SM 0
     - Loads, stores, tag stores and GPU-scope release fences, and inside the
       system window system-scope release and acquire fences. At most three
       requests, one data write and one tag store.
   * - SM 1
     - Loads, atomics and GPU-scope acquire loads, and inside the system
       window system-scope acquire loads and fences. At most two requests and
       one data write.
   * - L1
     - The line's data and tags, two miss entries that merge up to two loads
       each and are marked stale by writes and by the flash invalidate, the
       outstanding-write counter, and release and acquire sequencing with
       marker acknowledgments.
   * - request channel
     - One in-order channel from each SM to slice 0, two requests deep.
       Markers commit in channel order like other requests.
   * - slice 0 line
     - Valid, data, tag bits, dirty and system epoch. A system-attribute line
       hits only with a matching epoch.
   * - slice 0 MSHR
     - One per line, data or tag-only, with a stale flag, a way or none, the
       data read state and two target slots (loads, acquire loads and atomics,
       or stores and tag stores on a tag-only MSHR).
   * - tag cache
     - The tag line absent, pending (fetched by this line's MSHR or by another
       line's) or present and possibly dirty.
   * - write-back buffer and write tracking
     - Two ordered writes of the line, held until their write responses and
       marked for pending system-release markers and for a probe, and one
       tag-line write-back.
   * - system scope
     - A release marker is acknowledged once the system writes in the
       write-back buffer at its commit have their responses, and the atomics
       parked on the MSHR at its commit have been performed and their writes
       have their responses. Acquire markers flip the epoch, mark a system
       line's MSHR stale and start the walk. A further marker that meets the
       walk leaves the channel and is parked. A parked marker is answered once
       a flip has covered it, or after the walk with a flip of its own that
       covers every other parked marker.
   * - host
     - One write to memory of a system-attribute line, made only while no GPU
       write of the line is in flight, and one probe of a line outside the
       window. The probe marks every request then in a channel, and every
       store or tag store parked on a tag-only MSHR, as ahead of it. It acts
       when none of those is left and the line has no MSHR, and blocks every
       other request of the line until it is answered.
   * - environment
     - One capacity event per run, which evicts the line or the tag line or
       starts a fetch of the tag line for another line's miss.

Data and tags are version numbers. Every write performed at the slice and the
host write take the next data version, and every tag store the next tag
version, so a version order is the order of writes at the point of coherence.

Properties
~~~~~~~~~~

* A load returns data and tags no older than the SM's own earlier write and
  tag store, and never its own later one.
* A load or atomic after a GPU-scope acquire returns versions no older than
  every write and tag store whose release finished before the acquire was
  issued. After a system-scope acquire the same holds for host writes.
* When a system-scope release of a system-attribute line finishes, memory
  holds the released write. When a slice acknowledges a system release
  marker, every atomic parked before the marker has been performed and memory
  holds every system write ordered before the marker.
* A system release marker waits for nothing else. Once every write and
  atomic ordered before it is done, its acknowledgment is enabled.
* When a probe is answered, every request that reached the slice before it
  has been performed, the line is invalid, and memory holds every write
  performed at the slice before the probe acted.
* A response is delivered only to a request that waits for it, and at most
  once. Every request is answered (deadlock check).
* A system-attribute line is never dirty, and no memory read of the line is in
  flight while a write of the line is tracked.

What it leaves out
~~~~~~~~~~~~~~~~~~

To finish in under five minutes the model leaves out the following.

* Tenants. Every request belongs to one tenant, so nothing in this model
  depends on the tenant, and two tenants never share the line. Quotas,
  weights, way masks (a miss may or may not get a way) and egress space are
  left out with them.
* The slice's single channel per tenant. Each SM has its own channel, so the
  requests of the two SMs reach commit in any order, which includes the order
  of the slice's channel.
* Sectors and partial-sector merging. A store at an absent line either
  allocates or is written around, chosen freely.
* Tag mismatches, check modes, faults and the fault queue. Tags are checked
  for order only.
* Read and write errors, maintenance commands, reset and tenant switches.
* More than one warp per SM, GPU-scope acquire fences (an acquire load covers
  the flash invalidate) and atomics with acquire or release semantics (equal
  to fences around a relaxed atomic).
* Tag stores and probes with the line inside the system window, and system
  scope with the line outside it. Two start states split these.
* The state of slice 1, whose markers are answered as they arrive. Write,
  atomic and marker acknowledgments are delivered at once, because a later
  arrival only holds the SM back. Fill and acquire-load responses travel with
  delay.
* Pipeline timing. A write is performed and pushed to the write-back buffer
  in one step, so the count of a system atomic's write from S5, the six cycles
  between an atomic's answer slot and its push and the probe's drain delay
  are not modelled. The release waits for exactly the writes ordered before
  its marker, which is the rule the counters must implement.
* Release markers come from SM 0 and atomics from SM 1 only, so a marker never
  meets an atomic of its own SM, which the SM has already seen answered.
* Requests of other lines. The probe's wait for them is in the pipeline
  model.

Slice pipeline model
--------------------

Contents
~~~~~~~~

One set of two ways is shared by three lines: lines A and B of tenant 0 and
line C of tenant 1. Tenant 0's way mask holds both ways and tenant 1's only
way 1. Tenant 0 sends up to three requests and tenant 1 up to two, each a load
or a full-line store of one of its own lines, in any order and at any time.
A second start state adds one host probe of line A, which arrives at any
time, and tenant 0 then sends up to two requests.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - part
     - modelled behaviour
   * - select
     - A fill whose data has returned goes first, then a probe that may
       issue, otherwise a ready channel. When both channels are ready either
       may go (DRR weights are not modelled).
   * - tag read
     - Reads the tag state, matches the MSHRs and chooses the victim, all from
       the state before this cycle's commit.
   * - compare
     - Carries the tag-read result. The architecture's compare and tag-cache
       data stages are one stage here, so two older commits fall inside a
       request's window instead of three.
   * - commit
     - Hit, park, miss with MSHR and way allocation and dirty-victim
       write-back, store allocation or write-around, fill install with answers
       to parked loads, squash with rollback, sleep and wake.
   * - tag state
     - Valid, pending, line, dirty and data version of each way.
   * - MSHRs
     - Three (one reserved for each tenant and one shared), a quota of two per
       tenant and two target slots each.
   * - write tracking
     - Two entries, one reserved for each tenant. A read waits for every
       tracked write of its line, and writes of one line complete in order.
   * - channels
     - Requests, pick pointer, commit pointer, sleep flag and wait reason
       (own event or probe) of each tenant. A squash rolls the pick pointer
       back.
   * - probe
     - At acceptance a copy of each tenant's count of requests that have
       arrived and not committed, decremented at each commit of the tenant.
       The probe issues when every count is zero. Its slot reads the tags like
       a pick and is made stale by every commit that changes the set. At
       commit it waits when stale, when its line has an MSHR or when a dirty
       line's owner has no write-tracking room, and otherwise invalidates the
       line and pushes a dirty line's write-back. It is answered once no write
       of the line is tracked. Until then a pick of the line whose tenant has
       no count left squashes and sleeps until the probe is answered or an
       MSHR is freed.

Properties
~~~~~~~~~~

* A channel commits in pick order.
* A load returns exactly the last store to its line that committed before it
  (same-line order).
* Every request is answered exactly once.
* A line is in at most one way, no two MSHRs share a line or a way, an MSHR's
  way stays pending until its fill, every pending way belongs to an MSHR, and
  a line with an MSHR is not valid in a way (one way has one owner).
* A fill never evicts another tenant's line from a way in that tenant's mask.
* A tenant's reserved MSHR is never held by another tenant, and a tenant that
  holds no MSHR always finds one.
* When the probe is answered, every request that arrived before it has
  committed, no way holds its line, no MSHR is live for it, and memory holds
  the line's last store.
* Every request and the probe are answered (deadlock check), which covers
  lost wakes.

What it leaves out
~~~~~~~~~~~~~~~~~~

The model leaves out sectors, tags and the tag cache, atomics, markers and the
system release counters, egress space, the data RAM stages after commit, the
tag write queue and store gaps, errors and maintenance. There is one probe, of
line A, and only in the second start state, where tenant 0 sends two requests
instead of three so that the run stays under five minutes. A probe that did
not act is offered again once it can act (its line has no MSHR, and the owner
has write-tracking room for a dirty line), which stands for the retries after
four and 64 cycles and on an MSHR free. The probe's ten-cycle drain delay and
answer register are left out, because the model's writes reach write
tracking at commit. No line is shared between tenants: lines A and B
belong to tenant 0 and line C to tenant 1, so two tenants only meet in a set
and in its ways, and never park on each other's MSHR or wait for each other's
write of one line. The slice design gives a younger pick of the same line
the MSHR that an older commit allocated (a bypass), where the model squashes
that pick instead. Both are safe, and the model checks the squash.

Rules
-----

The models needed the following decisions, which the specification must
state. Rules M1 to M13 come from the message-level model, P1 to P5 from the
pipeline model, and S1, S3, S5 and S6 from the second design review.

M1. The targets of an MSHR are answered in the order they parked. A parked
atomic is performed at its place in that order on the fill data, so loads
parked before it return the old value and loads parked after it the new one.

M2. An atomic that meets a live MSHR of its line that is neither stale nor
tag-only parks in a target slot. It waits on its channel when the MSHR is
stale or tag-only, or when the slots are full.

M3. A load that meets a tag-only MSHR waits on its channel, because the MSHR
brings no data.

M4. A system-scope acquire load of a system-attribute line never parks. It
waits on its channel while the line has an MSHR, then drops a present copy
(never dirty) and reads memory through its own MSHR.

M5. System-acquire markers commit in channel order, and a marker that meets a
running walk of its tenant waits on its channel. The L1 waits for all eight
acknowledgments before it flash-invalidates and responds. An earlier design
took the markers out of the channel at slice ingress, and then the wait was
needed because later requests of the channel could reach the line first.

M6. A system-scope release covers system-attribute lines only. Writes outside
the system window are made visible at GPU scope and are not pushed to memory.

M7. Allocation tags are not written through to memory. A system-scope release
does not write back dirty tag lines, and a system-scope acquire does not
refetch tag lines. The host must not write the tag carve-out while a tenant
runs.

M8. A line with a live MSHR (including a tag-only MSHR) is never chosen as a
victim.

M9. A host probe acts only after every request that reached the slice before
it has been performed, of any line, and while its line has no MSHR. A store
or tag store that waits on a tag-only MSHR has not been performed. From its
acceptance until its answer the probe blocks every later request of its line
(``BUG`` 8 fails when it waits only for the MSHR and blocks every request). At
commit it invalidates the line, queues a dirty line's write-back, and responds
only after every write of the line that was buffered or outstanding at its
commit, and its own write-back, has its write response (``BUG`` 6 fails
without the wait). A completed flush waits in the same way for the writes of
the lines it selected.

M10. A tag store, or a store that needs the tags of an absent line, whose tag
line is being fetched for another line allocates a tag-only MSHR for its own
line, which completes when the tag line arrives. It never parks on the other
line's MSHR (``BUG`` 5 fails when it does).

M11. A tag store to a line whose tag line is cached updates the line's tag
bits (when the line is present) and the tag cache in the same commit. A tag
store to an absent line updates only the tag cache.

M12. An MSHR completes only when the write-back space for the write-arounds of
its parked atomics and stores is available, and holds its fill until then.

M13. A system release marker is acknowledged once every system write ordered
before it has its write response. These are the system writes performed
before the marker's commit and the atomics of its tenant that were parked at
its commit, each from its performance until its write response. The marker
waits for no atomic parked after it (``BUG`` 9 waits for every parked atomic,
and ``BUG`` 10 for none).

P1. Commit squashes a request, and replays it at once without sleeping, when
its tag read came before a commit that wrote the tag RAM of its set (valid,
pending, tag, owner or dirty of any way) or allocated or freed an MSHR of a
line in its set. The compare must use the set, not the line (``BUG`` 2), and a
fill install counts as such a commit (``BUG`` 3).

P2. A way qualifies as a victim when it is in the tenant's way mask, is not
pending, and is invalid, owned by the tenant, or owned by a tenant whose mask
does not contain it. An invalid qualifying way is taken first.

P3. A request squashed for full target slots, a full MSHR quota or no
write-back space puts its channel to sleep until its own tenant frees an MSHR
or write-back entry. Because each tenant has reserved entries, a tenant never
waits on another tenant's event.

P4. A channel commits in pick order, and a squash rolls its pick pointer back
to the squashed request and drops every younger request of that tenant still
in the pipeline.

P5. A probe copies each tenant's count of requests that have arrived and not
committed, and issues only when every copy has counted down to zero. Because a
tenant commits in arrival order, a pick whose tenant still has a count left
arrived before the probe and passes the line block. Every other pick of the
line squashes and sleeps until the probe is answered (pipeline ``BUG`` 4
fails without the counts).

Rules from the design review
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The second design review added four rules that neither model covers. Its
other two cases are fixed by rules M9 and M10 above. The numbers follow the
review cases SR1 to SR6.

S1. Every data read owns a fill-buffer line from the cycle it is issued until
the pipeline takes its last beat. Each tenant has four fill-buffer lines of its
own, and tag-line reads land in a tag fill queue of their own, so RREADY never
drops and a fill waiting for its tag line never blocks that tag line.

S3. When the round-robin candidate of a channel at a crossbar output is a
two-flit store that lacks its second credit, the channel locks on that input.
Credits that return are kept for the store until it has two, and no one-flit
request of the same channel overtakes it.

S5. Dirty tag lines are written back through a write-back pool of their own
(two buffer entries and four tracking entries), so one miss needs at most one
entry of its tenant's write-back space.

S6. Each crossbar output picks among its eligible tenant channels by deficit
round-robin with the programmed weights, charged one per flit, and inputs of
one tenant are served round-robin.

Directed tests from the counterexamples
---------------------------------------

Each counterexample becomes a top-level test. Memory latency and the order of
returns are set per test with the memory model's controls.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - test
     - stimulus
     - expected outcome
   * - ``dr1_stale_entry``
     - ``BUG`` 1. Warp 3 of SM 0 loads sector 0 of X (miss, long memory
       latency). Warp 7 stores sector 0 of X, then loads it. Data and tag-store
       variants.
     - the second load returns the stored data (or tag)
   * - ``pm_dr2_stale_mshr``
     - ``BUG`` 2. X is a system-attribute line whose tag line is absent, and
       tag-line reads are slow. SM 0 loads X, which misses, and its data read
       returns before the host writes X in memory. While the MSHR still waits
       for the tag line, SM 1 issues a system-scope acquire fence and then
       loads X.
     - SM 1's load returns the host's data
   * - ``pm_dr3_marker_ack``
     - ``BUG`` 7. X is a system-attribute line held in the L2. The host writes
       X in memory. SM 1 issues a system-scope acquire fence and then an atomic
       add on X, while fills keep the slice's higher-priority sources busy.
     - the atomic's old value is the host's data, and memory then holds the sum
   * - ``pm_dr3_walk_wait``
     - ``BUG`` 4. X is a system-attribute line held in the L2. SM 1 issues a
       system-scope acquire, the host writes X, and SM 0 issues a second
       system-scope acquire at once while other tenants keep the slice busy.
       SM 0 then loads X.
     - SM 0's load returns the host's data, and the second acquire responds
       only after the first walk
   * - ``pm_parked_marker_flip``
     - ``BUG`` 11. X is a system-attribute line. SM 1 issues a system-scope
       acquire, SM 0 then loads X, which is filled during the walk, the host
       writes X, and SM 0 issues a system-scope acquire whose marker is
       parked, while other tenants keep the slice busy. SM 0 then loads X.
     - SM 0's load returns the host's data
   * - ``pm_tag_store_shared_tag_line``
     - ``BUG`` 5. Line 40 is present with tag 1 and its tag line absent. A load
       of line 41 (same tag line) misses and its tag-line read is delayed. SM 0
       tag-stores tag 2 on line 40, then loads line 40 with pointer tag 2. A
       store variant writes an absent line 42 and then loads it.
     - the load returns OKAY with tag 2, no fault is reported, and the store
       variant returns the stored data
   * - ``pm_probe_write_around``
     - ``BUG`` 6. A partial store (and an atomic on a line with no qualifying
       way) is written around to X, and the memory model holds its write
       response. The host probes X.
     - the probe is answered only after the write response, and memory holds
       the write when it is
   * - ``pm_same_set_misses``
     - Pipeline ``BUG`` 1 and 2. One tenant sends back-to-back loads to two
       absent lines of one set, then a store to the first.
     - the lines take two different ways and every request is answered once
   * - ``pm_fill_meets_parking_load``
     - Pipeline ``BUG`` 3. A load of X misses, and its fill returns so that the
       fill commits while a second load of X is between tag read and commit.
     - the second load is answered once, with the fill data
   * - ``cc_probe_parked_writes``
     - ``BUG`` 8 and pipeline ``BUG`` 4, store case. A load of X misses with a
       600-cycle read, a store and an atomic of X follow, then a probe of X
       and a further load.
     - the probe is answered after the store and the atomic, with memory
       holding both
   * - ``pm_probe_load_order``
     - ``BUG`` 8 and pipeline ``BUG`` 4, load case. X is absent from its
       slice, tenant 0 has a quota of four MSHRs, and reads take 600 cycles.
       SM 0 of tenant 0 sends eight loads of absent lines of that slice and
       then a load of X, so that the load of X waits in the slice's ingress
       behind the quota. The host probes X 20 cycles after the crossbar takes
       the load of X, and writes X in memory through the backdoor in the cycle
       the probe is answered.
     - the probe is answered after the load of X has read memory, and the
       load returns the value that X held before the host write
   * - ``pm_release_parked_atomic``
     - ``BUG`` 10. X is a system-attribute line of tenant 3, absent from its
       slice, with a 600-cycle read and write responses delayed by 400
       cycles. SM 1 of tenant 3 sends an atomic add on X, and 40 cycles later,
       with the atomic parked, SM 0 of tenant 3 issues a SYS release fence.
     - the fence is answered only after the atomic's write response, and
       memory then holds the sum
   * - ``pm_release_later_atomic``
     - ``BUG`` 9. X is a system-attribute line of tenant 3, absent from its
       slice, with a 1,000-cycle read. SM 0 of tenant 3 issues a SYS release
       fence with no write outstanding, and SM 1 of tenant 3 sends an atomic
       add on X 20 cycles after the fence's markers have left the L1. A
       second case first writes a system line Y of the same slice, with
       write responses delayed by 400 cycles, so that the marker there waits,
       and sends the atomic 100 cycles after the fence.
     - the fence is answered without waiting for the atomic, so well before
       its read returns. On the RTL of this run neither case reaches the
       rule. In the first the atomic misses after the fence is answered, and
       in the second its read of X leaves only after Y's write response, so
       it never parks while the marker waits and the test fails as not
       reached.
