Verification
============

The top-level testbench (``tb_top`` in ``dv/top``) drives ``wbl_top`` through
its ports only. Sixteen SM models issue warp streams, eight AXI4 memory models
stand in for the HBM pseudo-channels, and APB and host-probe models drive the
remaining ports. Every response is checked against one transaction-level
reference model, written from the interface specification, which the slice
testbench also uses. The testbench is module-based SystemVerilog with tasks
and bus-functional models and runs under Verilator 5.052 with assertions on.

Testbench structure
-------------------

.. code-block:: text

   tests (tb_top_tests.svh) --push--> wbl_sm_agent x16 <--> wbl_sm_bfm x16 --> SM ports
                                                                                 |
   wbl_apb_bfm ----------------------------------------------------------> APB   wbl_top --> AXI4 x8 --> wbl_axi_mem x8
   wbl_probe_bfm --------------------------------------------------------> probe   |
                                                                                   v
   scoreboard (tb_top.sv): request handshake -> model.accept, response -> model.answer

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``dv/common/wbl_ref_model.sv``
     - Package ``wbl_ref_model_pkg``: address map, initial memory contents,
       malformed-request rules, atomic and FP32 results, and the class
       ``wbl_ref_model``
   * - ``dv/common/wbl_sm_agent.sv``
     - Package ``wbl_sm_agent_pkg``: per-SM warp queues, ID allocation,
       responses and latency statistics (``wbl_sm_agent``), request builders
       and the test-data stream (``wbl_stim``)
   * - ``dv/common/wbl_sm_bfm.sv``
     - Pin driver of one SM port, with handshake assertions
   * - ``dv/common/wbl_apb_bfm.sv``
     - APB4 requester with wait-state count and assertions
   * - ``dv/common/wbl_probe_bfm.sv``
     - Host-probe requester with random response backpressure
   * - ``dv/common/wbl_axi_mem.sv``
     - AXI4 memory of one channel (shared with the slice testbench)
   * - ``dv/common/wbl_axi_mem_ports.svh``
     - Port map of ``wbl_axi_mem``, used by every testbench that has one
   * - ``dv/top/tb_top.sv``
     - Instances, scoreboard and watchdogs
   * - ``dv/top/tb_top_tests.svh``
     - Test tasks, selected with ``+test=<name>``
   * - ``dv/top/tb_top_scope_tests.svh``
     - System-scope tests, with the system-window, host-write and AXI
       monitor helpers
   * - ``dv/top/tb_top_amo_tests.svh``
     - Atomic tests
   * - ``dv/top/tb_top.vlt``
     - Verilator configuration that keeps the design apart from the
       testbench, so that a testbench change recompiles only the testbench
   * - ``dv/top/l1_block.f``
     - Checkers bound inside ``wbl_l1``, which is built as a hierarchical
       block of its own
   * - ``dv/top/tests.txt``
     - The regression list
   * - ``dv/top/tests_long.txt``
     - Longer random runs, outside the regression

SM models
~~~~~~~~~

A test pushes requests into the queue of a warp (48 per SM). Each cycle the
SM model picks the next warp round-robin among warps that may issue, takes a
free ID and presents that warp's oldest request, holding it stable until it is
accepted. A warp that has issued an acquire, a release or a fence issues
nothing more until that response arrives, and the model asserts at every
handshake that the warp had no such request in flight. A request pushed with
``hold`` also blocks its warp until its response, which tests use to order
writes through acknowledgments. The model keeps every response per warp, the
latency of each request (handshake cycle to response cycle) and, in a
measurement window, the bytes returned by responses slower than a given
latency.

Memory models
~~~~~~~~~~~~~

Each slice has its own ``wbl_axi_mem`` holding one channel. The slice, slice
smoke and memory-side testbenches use the same model, and all of them connect it
with ``WBL_AXI_MEM_PORTS(<prefix>)`` from ``dv/common/wbl_axi_mem_ports.svh``,
which maps its ports onto the nets ``<prefix>awvalid`` to ``<prefix>rlast``.
The top-level testbench redefines ``WBL_AXI_MEM_NET`` around its eight instances
so that each takes its own lane of the packed AXI buses. Latency is drawn per burst
from 150 to 400 cycles on a fixed seed per channel, or fixed for the figures.
Ready backpressure (a percentage of stalled cycles), a 25.6 GB/s rate limit, read
and write error ranges, an address range whose reads take extra cycles, extra
cycles for reads whose ID has its top bit set (the tag-line reads), an extra
delay before every write response and interleaved read data are set per test.
Tests write memory behind the block, as a host would, through the model's
``poke`` function. The memory returns SLVERR on a read or write burst that
overlaps an error range and does not apply a failing write. It asserts the AXI
rules that the interface specification gives (INCR bursts of 64 B beats within
4 KB, valid held until ready, stable payload, WLAST on the last beat, no
overlapping outstanding accesses). The ``MAX_LEN`` parameter limits the burst
length, and the memory-side testbench sets it to one (two beats).

A write becomes visible in the model's storage when its write response is
accepted (the B handshake), not when its data is, so later reads, ``peek``
and the host side see it only from then on. The response follows the last W
beat after a delay drawn like a read latency, plus the extra write delay. A
failing write is dropped at the same point. At a reset the model keeps every
write whose data it has received in full, because the memory completes it and
only the response is lost, and drops every other access in flight. A system
release that is acknowledged before the write responses of the system lines it
covers is therefore seen by a host that polls memory. On a copy of the RTL whose
system release marker waits only until its write-throughs are accepted by the
write-back buffer (``behind = target - accepted`` in ``wbl_l2_sys``),
``top/sys_msg_pass_to_host`` fails in its first round: when the flag reached
memory, two data bytes there still held their old values.

``slice/atomic_sys_lines`` sends a system release marker behind atomics on system
lines, among them an AND parked on the MSHR of local line 0x2b66. It fails on a copy
of the RTL whose ``wbl_l2_sys`` does not count a system atomic from S5 to its push,
and on a copy whose marker target stops following the counters as soon as the last
parked atomic's slot frees. In both, the memory check after the marker's answer
(cycle 1376) finds the line without the AND's result.
On a copy whose ``wbl_l2_amo_slots`` never reports a parked atomic with a result
for memory, the same test stops on ``a_release_after_parked`` of
``wbl_l2_release_chk``, because the marker is answered while the atomic in slot 0
is still parked. On the same copy with that checker left out,
``top/bound_sys_release_atomics`` fails in its first stream, where slice 6 answers
the marker 217 cycles before the write response of the last of the 28 atomic
writes ahead of it.

With interleaving on, the model sends each beat from a burst picked at random
among the oldest due burst of every ID, so the beats of different IDs mix while
each burst's own beats stay in order.

Never-written memory holds a hash of the channel and address: the 64-bit word
at 8-byte-aligned channel-local address ``a`` of channel ``c`` is
``w ^ (w >> 29)`` with ``w = ((c << 37) | a) * 0x9E3779B97F4A7C15`` modulo
2\ :sup:`64`. The reference model uses the same function for data and for the
tag carve-out, so loads of lines that were never written, and their allocation
tags, are checked exactly.

Scoreboard and watchdogs
~~~~~~~~~~~~~~~~~~~~~~~~

Every request handshake is passed to ``model.accept`` with its cycle, and every
response to ``model.answer``. The scoreboard flags a response whose ID has no
request in flight and an ID reused while in flight, so every request must get
exactly one response. At the end of a test every request must have been
answered and checked. A test fails on the first reference-model error beyond
twenty, when any check fails, when no response arrives for 40,000 cycles while
requests are in flight, or after 3,000,000 cycles in total. The slice unit
testbench stops a test in the same way after 100,000 cycles without a response
(``+stall=<cycles>``) or 2,000,000 cycles in total.

A second watchdog covers everything else the testbench can wait for: probes
waiting at the port or in flight, a maintenance command, an apply, memory
transactions and reference-model checks still waiting. It counts as progress
every SM response, probe handshake and AXI handshake (address, data beat or
response) and the end of a command or an apply. When something is outstanding
and none of these happens for 40,000 cycles (``+stall_cycles``), the test fails
with a list of what is outstanding. A probe that is unanswered 40,000 cycles
after it was taken (``+probe_cycles``) or a command that is not done after
200,000 cycles (``+maint_cycles``) also fails the test. The top-level
testbench runs about 330 cycles per second (``top/rand_full_mix_d``, 155,256
cycles in 465 s), so 40,000 cycles take about two minutes.

Reset and initial state
~~~~~~~~~~~~~~~~~~~~~~~

The design is built with ``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2`` on a fixed seed, so every flop and RAM starts from
a random value. The SM models assert that no request is accepted and no
response is given from the second cycle of reset on. The reset test resets the
block in the middle of random traffic with every SM presenting a request during
reset, checks that each SM presents it in the first cycle after reset, and
continues with new traffic. After a reset the model treats every line written
before it as unknown, because dirty data in the caches is lost, until it is
written again. A write that was answered before the reset but whose check was
still waiting for an older write is kept as performed, and its check is dropped
with the reset, so later requests of its line are checked as usual.

Reference model
---------------

The model records every write (store, tag store, atomic) of each line with
the SM that issued it, its acceptance cycle and its response cycle. A load is
checked byte by byte, and its allocation tags sector by sector, against the
values the specification allows. A write answered TAG_FAULT, BUS_ERROR or
REQ_ERROR counts as not performed, so each check waits until every write to the
line accepted before the response has been answered.

Visibility
~~~~~~~~~~

A write is visible to a request of SM ``s`` when one of these holds:

* it was accepted earlier from SM ``s`` (the L1 keeps acceptance order on one
  line);
* it was answered before the horizon of SM ``s`` at the request's acceptance;
* the request is performed at the slice (GPU or SYS acquire load, store, tag
  store, atomic) and the write was answered before the request was accepted.

The horizon of an SM moves when one of its GPU- or SYS-scope acquires is
answered OKAY. From that response on, every write answered before the acquire
was accepted is visible, and so is every write answered before the write that
the acquire observed was accepted. A release observed by an acquire also makes
visible every write that the releasing SM had accepted before it and its own
horizon at that time. A tenant switch on an SM moves the horizon to the
acceptance of the new tenant's first request.

Host writes are recorded with the cycle at which the test made them. A host
write to a line in the reading tenant's system window is visible from the
SM's next SYS-scope acquire (load, atomic or fence) that was accepted after
it, and to a SYS-scope acquire load of that line accepted after it, which
reads memory. Before that, a read may return the host's value or an older
one. A host write to a line outside the window is never required.

A value is allowed for a byte when some write, accepted before the response
and not a later write of the same SM, holds it and no visible write is ordered
after it. Two writes are ordered when the first was answered before the second
was accepted, or when both come from one SM in acceptance order. The initial
contents are allowed when no visible write covers the byte. A load of a line
that no other SM writes is therefore checked exactly, a relaxed load may return
any value not hidden by a visible write, and a GPU-scope acquire load sees every
write answered before it was accepted.

Memory contents
~~~~~~~~~~~~~~~

Memory is checked once a line is quiet and written back (``check_memory``).
Each byte, and each sector's tag, must hold the value of a performed write
that no other performed write of the line is ordered after, or the initial
contents when no write was performed. Where the slice was free to order two
writes, either result is accepted, and nothing else is.

A failing write range can lose the dirty data of its lines. For such a line
the test opens a window in the model (``lost_data_open``) before the range is
set and closes it after the range is removed. The window counts as a write
of unknown data that is ordered after every write answered before it opened
and before every write accepted after it closed, so reads answered in or after
the window, and memory, may hold any value until a later write replaces it.

Status and fields
~~~~~~~~~~~~~~~~~

=======================  ==========================================================
Request                  Expected status
=======================  ==========================================================
malformed                REQ_ERROR; no other request may get REQ_ERROR
LOAD, mode OFF           OKAY
LOAD relaxed, SYNC       OKAY with every returned tag equal to ``ptag``, or
                         TAG_FAULT when an allowed tag differs
LOAD relaxed, ASYNC      OKAY
LOAD acquire             as SYNC unless the mode is OFF; GPU and SYS acquires use
                         the slice's visibility
STORE                    SYNC: TAG_FAULT when the slice's tags can differ from
                         ``ptag`` on a requested sector, and OKAY when they cannot;
                         ASYNC and OFF: OKAY
TAG_STORE                OKAY, never checked
ATOMIC                   as a SYNC store unless OFF; the old value is checked and the
                         written value computed from it (FP32 add gives the default
                         NaN ``0x7FC00000`` for every NaN result)
FENCE                    OKAY
any                      BUS_ERROR only when the line's data or tag line lies in a
                         read-error range of its channel
=======================  ==========================================================

A TAG_FAULT is also checked for ``fault_addr`` (lowest faulting requested
sector), ``fault_scope``, ``fault_ptag`` and an allowed ``fault_atag``. Fields
that the specification gives as zero (data and tags outside the requested
sectors, every payload field of a write, fence or error response, and the fault
fields outside TAG_FAULT) are checked to be zero. The model checks the
specified behaviour, so requests of kinds that are not built (atomics,
releases, fences) fail against the current design.

Tests
-----

Tests are tasks in ``tb_top_tests.svh``. Each one ends by waiting until every
SM is idle and every check has run, and prints ``TEST PASSED`` or
``TEST FAILED``. Every test uses a fixed seed (``+seed``, default 1).
Addresses are built from a slice number and a local line from ``2^24`` up, which
keeps data away from the tag carve-out at any ``TAG_BASE`` the tests use.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and check
   * - smoke_one_sm
     - One SM and slice 0: load miss and L1 hit, partial-sector load, full and
       partial stores (write-around), tag store, hit store, GPU acquire load,
       then the same back to back from several warps.
   * - all_sm_slices
     - All 16 SMs on lines of all 8 slices: loads, full-sector and partial
       stores, tag stores and reloads, each SM on its own lines (exact).
   * - rand_private
     - Random loads, acquire loads, stores of any byte pattern and tag stores
       by 48 warps of every SM on its own lines, random memory latency and 20%
       ready backpressure (exact values).
   * - rand_shared
     - Random mix by every SM on 16 shared lines, checked by the visibility
       rules.
   * - rand_tags
     - Random loads, acquire loads, stores and tag stores of a SYNC, an ASYNC
       and an unchecked tenant, pointer tags right three times in four.
   * - same_line_seq
     - A line passed from SM to SM: acquire load, store, tag store and load by
       each in turn; every SM first holds the line in its L1.
   * - msg_pass
     - Eight producer and consumer pairs. The consumer holds the data lines in
       its L1, the producer stores them and, after their acknowledgments,
       stores a flag; the consumer polls the flag with GPU acquire loads and
       then reads the data with relaxed loads.
   * - msg_pass_release
     - As msg_pass with the flag written by a GPU-scope release store; a
       consumer gives up after 200 polls.
   * - evict_wb
     - Forty lines per slice in one L2 set from full, partial and hit stores,
       so dirty lines are written back, then all read back.
   * - write_around
     - Partial stores to absent lines and partial stores to present lines,
       each followed by loads.
   * - merge
     - L1 sector merging of loads from eight warps, L2 misses from 16 SMs to
       one line, and a load that hits some sectors and misses others.
   * - dr1_stale_entry
     - Warp 3 misses on sector 0 of X, warp 7 stores to X (and, in a second
       pass, tag-stores it) and loads X; the load must see the write.
   * - dr5_tag_miss
     - A present line whose tag line was pushed out of the tag cache by 200
       other tag lines gets a tag store, and a store goes to an absent line
       whose tag line is not cached; both are read back.
   * - pm_tag_store_shared_tag_line
     - SYNC mode. A present line whose tag line is not cached gets a tag store
       and a load with the new tag while a miss of a neighbouring line is
       fetching that tag line; a store to a third line of the tag line is read
       back.
   * - pm_same_set_misses
     - Back-to-back misses to two absent lines of one L2 set in every slice,
       then a store to the first and loads of both.
   * - pm_fill_meets_parking_load
     - A second load of a missing line from another SM, issued 180 to 227
       cycles after the first with memory latency fixed at 200, so that it
       meets the fill at each pipeline stage in turn.
   * - dr6_wrong_tag_absent
     - SYNC stores with wrong tags to absent lines must fault and change
       neither data nor tags.
   * - tag_modes
     - Right and wrong pointer tags on loads, acquire loads and stores in
       OFF, SYNC and ASYNC.
   * - dr8_tenant_switch
     - One SM alternates tenants while another SM writes the lines it holds;
       after each switch the loads must see those writes. Then switches under
       load from the other SMs.
   * - malformed
     - Every malformed kind of the interface specification (18 requests)
       between well-formed ones.
   * - mem_read_error
     - SLVERR on the lines of a range: loads get BUS_ERROR, loads of other
       lines are unaffected, and the lines read correctly once the error is
       removed.
   * - mem_write_error
     - Dirty evictions into a failing range: ``irq_error``, ``ERR_STATUS``
       with the slice, ``ERR_ADDR`` inside the range, and the clear.
   * - apb_regs
     - Reset value of every register, write and read back, clamps on the
       shadow registers, read-only registers (including the active way mask,
       weight and quota), PSLVERR and zero data on unmapped offsets, at least
       one wait state per transfer.
   * - counters_faults
     - L2 hit and miss counters of one tenant, a SYNC load fault with its
       queue record, ``FAULT_PENDING``, ``irq_fault`` and ``FQ_POP``, then a
       queue overflow.
   * - tag_base
     - Random traffic with ``TAG_BASE`` moved; no tag-line read below it.
   * - sys_window
     - Loads, stores and SYS acquire loads of tenant 4 on lines of its system
       window; memory must hold every store once the block is idle.
   * - reset_mid_traffic
     - Reset during random traffic, an access in the first cycle after reset,
       then traffic to old and new lines.
   * - reset_check_waiting
     - Reset while a store of SM 1 is answered and its check still waits. The
       check waits because SM 1 hit in its L1 on a line whose atomic from
       SM 0 is held by a 3,000-cycle fill. The stored line is loaded into its
       slice before the fill is slowed, so the store is answered from the L2
       while the atomic waits. A load of the stored line after the reset must
       be checked, so the block goes idle.
   * - atomics
     - Integer, CAS and FP32 atomics and a reload (not built).
   * - fences
     - Release, acquire and acq_rel fences and a SYS acquire load (fences
       not built).
   * - host_probe, cc_probe_fill_pending, pm_probe_write_around,
       probe_errors, probe_outstanding, probe_reset
     - Host probes of absent, clean, dirty and written-around lines, probes
       meeting pending fills and failing writes, several outstanding, and
       reset, as given in the verification plan.
   * - probe_busy_slice, sys_acquire_other_warps, maint_walk_tag_stream,
       sys_walk_tag_stream
     - Progress of one tenant or slice beside another that is held up: probes
       beside a busy slice, loads and stores of other warps beside a waiting
       system acquire, and both walks beside a stream of tag stores to the walked
       set, as given in the verification plan.
   * - sys_msg_pass, pm_dr2_stale_mshr, pm_dr3_marker_ack, pm_dr3_walk_wait,
       pm_parked_marker_flip, pm_sys_tags, cc_tag_store_vs_acquire,
       sys_reset_marker, sys_shared_line
     - System scope, tag coherence through system release and acquire, and
       reset during marker rounds, as given in the verification plan.
   * - amo_ops, amo_malformed, amo_fp32_vectors, amo_contention,
       cc_cas_async_mismatch, pm_atomic_park_order, dr4_amo_read_error,
       dr4_amo_no_way, amo_sys_line, amo_msg_pass
     - Atomics through the SM ports, as given in the verification plan.
       ``amo_fp32_vectors`` reads the vector file that the test runner writes
       with ``dv/amo/gen_vectors.py`` before the top-level tests run.
   * - shadow_apply_traffic
     - Tenant 1 on SMs 0 to 7 and tenant 2 on SMs 8 to 15 run random traffic.
       New shadow values of tenant 1 stay inactive until its apply, the apply
       holds only tenant 1, completes, and moves the shadows to the active
       registers. A second apply of both tenants follows under traffic. A
       monitor fails the test when an active value of a tenant changes while
       any L1 or slice reports that tenant busy.
   * - rand_full_mix_a to rand_full_mix_d, long_rand_full_mix
     - Every SM operation at random over eight tenants, with probes,
       maintenance, applies, memory errors and a reset, as described in
       `Random mix`_.
   * - reset_mid_apply
     - Reset while an apply waits for a tenant with memory reads in flight,
       with an SM request and an APB read of ``APPLY`` in the first cycle
       after reset. The hold, the shadows and ``APPLY_DONE`` return to their
       reset values, and a later apply completes.

Random mix
~~~~~~~~~~

``rand_full_mix_*`` (``tb_top_random_tests.svh``) places the eight tenants
on the sixteen SMs at random, two SMs each, and gives them the check modes
OFF, SYNC and ASYNC in turn from a random start. Each SM has six private
lines, each tenant eight lines shared by its two SMs and eight lines of its
system window, two of which only the host writes. Every line first gets a tag
store of its own random colour, and later pointer tags and tag stores use that
colour with a probability of 85% and 90%, so tag mismatches stay a minority.

The requests of each SM are drawn from one stream. Every request is sent on
a random warp.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Request
     - Share
     - Choices
   * - LOAD
     - 40%
     - any sector mask; relaxed or acquire at a random scope, and 5% of all
       requests are SYS-scope acquire loads
   * - STORE
     - 24%
     - half whole sectors and half a random run of 1 to 40 bytes; relaxed or
       release at a random scope
   * - TAG_STORE
     - 6%
     - any sector mask; relaxed or release at a random scope
   * - ATOMIC
     - 24%
     - every operation, 32 and 64 bits (FP32 add at 32 bits only), any
       semantics and scope; half the compare-swaps compare with the line's
       initial contents
   * - FENCE
     - 6%
     - acquire, release or acq_rel at a random scope
   * - line
     -
     - private 40%, shared 35%, system 25% (loads only on the host's lines)

The requests are pushed in phases (``+phases``, default 10, sharing
``+ops`` requests per SM, default 200). Each phase draws the memory latency,
either random from 150 to 400 cycles or fixed in that range, and a ready
stall rate of up to 24%, and then one of the events below. One phase, drawn at
random after the first, is the reset phase instead: the block is reset 300 to
3,300 cycles after the phase's requests were pushed, with a request presented
at every SM in the first cycle after reset, and the registers are programmed
again once those requests are answered.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Event
     - Stimulus
   * - read errors
     - On a quiet block, a range of one to four times 64 lines of one channel
       starting at one of the test's lines fails every read for one phase of
       traffic with host probes.
   * - write errors
     - The same for writes, with a flush during the phase. The reference
       model treats the data of the lines in the range as lost from the
       start of the window to its end, and ``ERR_STATUS`` is cleared after it.
   * - invalidate
     - A phase with probes and an apply, then an invalidate on a quiet block
       of every line, of a tenant or of a range between two of the test's
       lines. Each selected line becomes a host write of the memory contents
       in the model.
   * - host writes
     - The host writes random sectors of one system line per tenant on a
       quiet block, then a phase with an apply and a flush runs, every line
       is probed, and memory must hold data that the model allows.
   * - traffic
     - A phase with host probes, an apply and a flush of a random selection
       (two chances in five).

Host probes go to random lines at random gaps and must be answered OKAY, or
BUS_ERROR while a write range fails. A probe is not waited for before the
next is sent. The testbench keeps the probes in flight in a table by probe ID,
filled when a probe is queued and cleared by its response at the port, and
every entry must be cleared by the end of the phase. The probes of every line
in the host-write phase go out back to back and are checked the same way.
Each phase prints its length, when the SMs went idle, when the probes,
the apply and the flush were done, and the summed and worst probe latency. An apply writes random shadow way masks
(an empty one in one case of eight), weights and quotas of one or two tenants,
and the active registers must show them with the clamps applied once
``APPLY_DONE`` is set. The test ends with a flush of every line, after which
the data and tags of every line of the test in memory are checked against
the model, and prints how many requests and events of each kind it ran.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Test
     - Arguments
     - Use
   * - rand_full_mix_a
     - ``+seed=11 +ops=240``
     - regression
   * - rand_full_mix_b
     - ``+seed=23 +ops=240``
     - regression
   * - rand_full_mix_c
     - ``+seed=37 +ops=240``
     - regression
   * - rand_full_mix_d
     - ``+seed=53 +ops=240``
     - regression
   * - long_rand_full_mix
     - ``+seed=71 +ops=2400 +phases=40 +max_cycles=30000000``
     - ``tests_long.txt``, outside the regression

With probes sent without waiting, ``long_rand_full_mix`` was run once, without
coverage, on a machine loaded to about 20 jobs on eight cores. It passed in
1,719,772 cycles and 4,563 s, with 38,450 requests, 2,238 probes and every event
kind. Its phases took 17,000 to 63,000 cycles, and each ended when the SMs went
idle, except one that waited 2,000 cycles more for its flush. The four regression mixes passed in the same conditions in 94,694 to
158,475 cycles (581 to 737 s). None of them has been timed with coverage since
the change.

Seed campaign and directed tests of the slice changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The four regression mixes were run on further seeds, without coverage, by
running the top-level simulator directly with ``+test=rand_full_mix_a`` to
``_d``, ``+seed=<n> +ops=240 +verilator+seed+1 +verilator+rand+reset+2``
(``run_tests.py --seed`` sets only the Verilator seed, and the mixes take their
stimulus from ``+seed``). The build was of the RTL at dfc98ae, two jobs at a
time on a machine shared with other builds.

.. list-table::
   :header-rows: 1
   :widths: 26 10 10 22 22

   * - Test
     - Seed
     - Result
     - Requests
     - Cycles
   * - rand_full_mix_a
     - 101
     - pass
     - 4,102
     - 88,368
   * - rand_full_mix_b
     - 102
     - pass
     - 4,200
     - 158,508
   * - rand_full_mix_c
     - 103
     - pass
     - 4,050
     - 141,338
   * - rand_full_mix_d
     - 104
     - pass
     - 4,203
     - 93,373
   * - rand_full_mix_a
     - 201
     - pass
     - 4,173
     - 146,094
   * - rand_full_mix_b
     - 202
     - pass
     - 4,091
     - 157,490
   * - rand_full_mix_c
     - 203
     - pass
     - 4,110
     - 147,583
   * - rand_full_mix_d
     - 204
     - pass
     - 4,087
     - 133,421
   * - rand_full_mix_a
     - 301
     - pass
     - 4,101
     - 147,752
   * - rand_full_mix_b
     - 302
     - pass
     - 4,129
     - 178,058
   * - rand_full_mix_c
     - 303
     - pass
     - 4,126
     - 149,581
   * - rand_full_mix_d
     - 304
     - pass
     - 4,160
     - 152,018

Each run took 150 to 300 s. The request count includes the requests that the
reset in the middle of each mix discards.

The ``vf_`` tests of the verification plan aim at the pick skid and the squash
taken in the pick cycle, the registered MSHR query and its forwarding, the tag
victim slot per tenant and the fresh-line rule, the request crossbar's
registered candidates and the probe order. They were run once each on the
same RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Test
     - Result
     - Run
   * - vf_flush_tenant_stream
     - pass
     - 19,392 requests in 55,733 cycles. The four flushes of tenant 1 took
       8,380 cycles at walk weight 1 and 3,464 to 3,572 at 4, 16 and 64, and
       every cold line was in memory at the end of each.
   * - vf_acquire_squash_stream
     - pass
     - 10,788 requests in 138,529 cycles, about 45,000 cycles per round, most
       of it the 24 system acquire fences of SM 10 in turn, each behind the
       walks of the one before.
   * - vf_fill_race_ops
     - pass
     - 468 requests in 21,819 cycles.
   * - vf_fill_return_window
     - pass
     - 610 requests in 36,734 cycles.
   * - vf_tag_alias_tenants
     - pass
     - 1,304 requests (195 answered TAG_FAULT) in 154,121 cycles, 450 of them
       misses of new lines of the shared tag-cache set, and 212 s. A first
       form with three times the requests passed in 447,292 cycles and 818 s,
       too close to the 900 s limit of one test, and was shortened. Both
       tenants' misses of the set go one tag-line fetch at a time, as the
       per-tenant pending limit of the tag cache allows.
   * - vf_probe_behind_writes
     - pass
     - 902 requests and 30 probes in 35,187 cycles. Tenant 2's background
       stream to slice 5 had about 800 of its 12,000 writes answered in that
       time, so it was still queued at the last probe. Its rate was not
       traced, and the specification gives no bound for it.
   * - vf_xbar_weights_stream
     - pass
     - 4,000 requests in 13,677 cycles with six applies.

No run found a fault of the design. No test was tried on a copy of the RTL
with its mechanism removed, so it is not shown that each of them fails without
the mechanism it aims at.

Figures
-------

Each figure is printed as ``FIGURE <name> <value>`` by its own test, at a
575 MHz clock for bandwidths.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Test, figure
     - Measurement
     - Target
   * - fig_l1_hit, l1_hit_latency_cycles
     - Handshake to response of a load repeated on an idle block.
     - 6
   * - fig_l2_hit, l2_hit_latency_cycles
     - GPU acquire load from another SM of a line just loaded, one per
       slice, worst case (``l2_hit_latency_relaxed_cycles`` gives the same for
       a relaxed load that misses its L1).
     - at most 36
   * - fig_hit_bw_1tenant, hit_bw_1tenant_pct
     - 16 SMs of one tenant stream full-line loads over 1,024 lines warmed in
       the L2 (twice the L1), 3,000 cycles from the 200th; bytes of responses
       slower than 8 cycles over 64 B per cycle per slice.
     - at least 85
   * - fig_hit_bw_8tenant, hit_bw_8tenant_pct
     - The same with eight tenants of two SMs each, each on its own lines.
     - at least 85
   * - fig_miss_bw, miss_bw_one_slice_gbps
     - 16,000 loads of distinct lines of slice 0 from one tenant on all SMs,
       memory latency fixed at 173 cycles (300 ns), AXI read beats of slice 0
       from cycle 1,500 to 4,500.
     - at least 25.6
   * - fig_miss_bw_all_slices, miss_bw_per_slice_all_slices_gbps
     - The same spread over all slices, counting data-line beats only (AXI
       read ID bit 7 clear). Every SM must still have loads queued at the end
       of the window. The occupancy of the L1 misses, the slices' MSHRs, the
       request credits, the response flits and the AXI reads in the window
       is printed as ``INFO miss path`` lines.
     - at least 25.6
   * - fig_wb_bw, writeback_bw_per_slice_gbps
     - 8,192 full-line stores on 64 lines per L2 set, SM ``s`` sending its
       ``k``-th store to slice ``(s + k) mod 8``, 300 ns memory, AXI write
       beats of each slice in 1,500 cycles from the point where every slice
       has written 128 beats (``writeback_bw_min_slice_gbps`` gives the
       slowest slice). The occupancy along the path is printed as for
       ``fig_miss_bw_all_slices``.
     - reported
   * - fig_tag_cache, tag_cache_hit_rate_pct
     - A sequential miss stream; tag-line reads (AXI read ID bit 7) against
       data-line reads.
     - at least 95
   * - fig_sys_acquire_loaded, sys_acquire_loaded_latency_cycles
     - Worst latency of six back-to-back SYS acquire fences of tenant 0
       while tenants 1 to 7 keep slice 3 busy.
     - at most 2,576 with the reset weights (derived in the verification
       plan)

Results
-------

The tests below were run on one build of the complete design, seed 1, with
every bound checker of ``dv/checkers`` compiled in. ``rand_tags`` failed on
that build through a fault of the reference model, which checked a load before
the earlier store whose TAG_FAULT showed that the store was not performed. The
model was corrected afterwards and the test passes against a behavioural
stand-in of the block, but it has not been rerun on the design.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outcome
     - Tests
   * - pass
     - smoke_one_sm, all_sm_slices, rand_private, rand_shared, same_line_seq,
       msg_pass, evict_wb, write_around, merge, dr1_stale_entry, dr5_tag_miss,
       pm_tag_store_shared_tag_line, pm_same_set_misses,
       pm_fill_meets_parking_load, dr6_wrong_tag_absent, tag_modes,
       dr8_tenant_switch, malformed, mem_read_error, mem_write_error, apb_regs,
       counters_faults, tag_base, sys_window, reset_mid_traffic, fig_l1_hit,
       fig_l2_hit, fig_hit_bw_1tenant, fig_miss_bw_all_slices, fig_tag_cache
   * - fail, feature not built
     - atomics, fences and msg_pass_release (answered REQ_ERROR), host_probe
       (no ready)
   * - fail, target missed
     - fig_hit_bw_8tenant (47.4%), fig_miss_bw (23.77 GB/s)
   * - fail
     - fig_wb_bw: a stream of 16,384 full-line stores to 128 lines per set
       shows no AXI write beat from cycle 1,000 to 3,000 and has not finished
       after 30,000 cycles.

The system-scope and atomic tests (``tb_top_scope_tests.svh`` and
``tb_top_amo_tests.svh``) and the model's host-write rules were elaborated by
Verilator without error, but no simulator was built from them and none of
them has been run. They stay in ``dv/known_failures.txt`` until they have
run against the design with system scope and atomics built, and
``sys_acquire_loaded_latency_cycles`` has not been measured.

.. list-table::
   :header-rows: 1
   :widths: 44 18 20 18

   * - Figure
     - Measured
     - Target
     - Met
   * - l1_hit_latency_cycles
     - 6
     - 6
     - yes
   * - l2_hit_latency_cycles (GPU acquire load)
     - 26
     - at most 36
     - yes
   * - l2_hit_latency_relaxed_cycles
     - 26
     - at most 36
     - yes
   * - hit_bw_1tenant_pct
     - 94.7
     - at least 85
     - yes
   * - hit_bw_8tenant_pct
     - 47.4
     - at least 85
     - no
   * - miss_bw_one_slice_gbps
     - 23.77
     - at least 25.6
     - no
   * - miss_bw_per_slice_all_slices_gbps
     - 20.03
     - bounded by the L1s
     - not a target
   * - writeback_bw_per_slice_gbps
     - not measured
     - reported
     - no
   * - tag_cache_hit_rate_pct
     - 96.9
     - at least 95
     - yes

Miss bandwidth from the SM ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fig_miss_bw`` was traced over its 3,000-cycle window with counters on slice 0
(run once, not kept in the testbench). The supply from the SMs is not the
limit. The slice pipeline is.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Quantity (window average)
     - Value
   * - tenant 0 credits in use at the request crossbar output
     - 11.7 of 12
   * - valid L1 miss entries, sixteen L1s
     - 216 of 512
   * - tenant 0 MSHRs of slice 0
     - 57.2 of 68 (at the quota in 8% of cycles)
   * - AXI reads open, data and tag lines
     - 54.7
   * - cycles with the tenant channel asleep
     - 8.5%
   * - pipeline slots: pick, drain, line gap, tag write, empty
     - 31%, 31%, 14%, 12%, 12%

Each miss costs a pick and an install, and the two alternate only when a
drain is waiting after every full-line pick. The sixteen SM streams are 1,000
lines apart, so the requests of one round all fall in sets of one parity and
their tag writes meet picks and installs that read the same tag RAM bank.
Tag write slots then displace picks. A load whose tag line is refused because
the tenant already has a tag line pending in that tag-cache set squashes the
channel until a tag fill arrives, about 145 cycles, and the MSHRs drain
meanwhile. The slice testbench fed the same sixteen interleaved streams
reaches 20.88 GB/s (26.20 GB/s with one stream), and 23.02 GB/s when tag
lines are never refused.

Running
-------

``make test`` builds every testbench and runs its ``tests.txt``. One top-level
test can be run with ``python3 scripts/run_tests.py --units top --only
top/<name>``, and the simulator directly with ``Vtb_top +test=<name>
+verilator+seed+1 +verilator+rand+reset+2``. ``+ops=<n>`` sets the length of
the random tests and ``+seed=<n>`` their data and choice stream.
``+trace_line=<hex line>`` prints every request and response of one line, and a
data mismatch prints the writes of the line that cover the byte.

Continuous integration
----------------------

``.ci/run`` installs what it needs (``g++``, ``make``, ``perl`` and
``python3`` from Debian when they are missing, ``softfloatpy`` from PyPI),
checks that Verilator, slang and Yosys are on the path, and runs ``make ci``.
It sets ``HOME`` to ``/tmp`` when it is unset, so it runs with an empty or
missing home directory. It prints the time taken by the package step, by
``make ci`` and in total (``ci: make ci took <n> s``).

``make ci`` runs lint, elaboration, the formal proofs, every test with coverage
on, the coverage report and the mutant rows marked ``ci`` on one pool of job
slots. ``make check`` runs the same without the
mutant rows, and ``make lint``, ``make elab``, ``make test`` and ``make
mutants`` run each part on its own. ``make mutants`` expects the builds of
``make check`` or ``make test`` in ``build/test`` and otherwise builds each
mutant's testbench in full.

``make lint`` runs Verilator and slang on ``wbl_top`` and ``wbl_atomic_alu``,
each as the behavioural build and as the build with ASAP7 RAM macros. The eight
runs go in parallel (two at a time under ``make check``), each to its own log in
``build/lint``, and any warning fails the step.

``make elab`` runs Yosys with ``read_slang``, ``proc`` and ``check`` three
times in parallel, on ``wbl_top`` with ``wbl_l1`` and ``wbl_slice`` read as
black boxes, on ``wbl_l1`` and on ``wbl_slice``, with a log each in
``build/elab``. A latch, a combinational loop inside a module, or an undriven or
multiply driven net fails the step. ``read_slang`` gives every instance its own
module, so one run on the whole design checked each of the sixteen L1s and
eight slices separately and took 402 s. ``wbl_slice`` does not use its
``SLICE_ID`` parameter, and ``wbl_l1`` is checked with ``SM_ID`` 0.

Scheduling
~~~~~~~~~~

``scripts/run_tests.py`` schedules every build, test, step and mutant row on
one pool of ``--jobs`` slots (the number of cores by default). Each testbench is
built once and all its tests run on that build. The top-level build takes four
slots and every other build one, and no build takes more than half the pool. The
unit builds kept only 1.2 to 1.9 cores busy on two slots in the last CI run,
because most of their C++ is one large file. Lint and the proofs take two slots
each, elaboration one, and each test and mutant row one.

Jobs start in the order of the longest chain of work each one opens. For a
build this is its own time and that of the longest test or mutant row that
waits for it, and for any other job its own time. The top-level build always
starts first, because its tests end the run. No job passes the first one in
the queue, so a wide job (the top-level build, lint or the proofs) is never
held back by a stream of one-slot tests, and a slot left free for it is taken
at the next end of a job. The times come from ``build/test/durations.json``
when an earlier run left it and otherwise from ``scripts/test_seconds.json``,
which holds the times of the last CI run. A test that runs past 900 s of
wall-clock time is stopped and fails with a ``TIMEOUT`` line; the cycle
watchdog of each testbench normally ends a hung test long before that.

A mutant row starts once its unit is built and keeps that build's unchanged
objects, including its coverage. Row 25's fault stops every answer of the slice
in ``slice/random_sync_1`` near cycle 12,600, and the test used to run on to
the 2,000,000-cycle watchdog: 1,751 s in the last CI run, and 1,478 s on a
build without coverage. The slice testbench's stall watchdog now stops it at
cycle 112,613. The whole row then took 340 s on a build without coverage,
including a rebuild of every testbench file, and that figure stands for row 25
in ``scripts/test_seconds.json`` until a CI run measures it.

``--dry-run <scale>`` runs the same schedule with every job replaced by a wait
of its time from the durations, scaled by ``<scale>``, and prints the wall time
the schedule would take. ``--times <file>`` takes those times from another
file while the durations still set the order.

Builds
~~~~~~

The top-level testbench builds ``wbl_l1`` as a hierarchical block. The runner
verilates ``wbl_l1`` on its own with the checkers of ``dv/top/l1_block.f`` into
``build/test/top/Vwbl_l1``, then verilates the testbench with the generated
wrapper of the block in place of the L1, and writes ``Vtb_top_hier.mk``, which
builds the block's library. Verilator's own ``--hierarchical`` mode cannot be
used, because it gives the block and the testbench the same file list, and the
L1 checker's bind, which reaches into the L1's submodules, then fails against
the wrapper. The sixteen L1s therefore share one copy of the L1's code. In a
flat build Verilator emitted a separate copy of the L1's logic for every
instance (111 of 229 MB of generated C++), because the temporaries of inlined
checker functions are numbered per instance and identical functions are not
merged. ``wbl_slice`` cannot be built the same way while
``top/inv_mshr_reserved`` reads the slice's MSHR valid bits by a hierarchical
reference, so the eight slices still give eight copies (59 MB).

Verilator's gate optimisation (``-fno-gate``) is turned off. It took 320 of the
552 s of a flat top-level verilation, and without it the slice testbench's
simulation took the same CPU time.

Verilator writes every output file again on each run, so make would compile
everything again. The runner therefore verilates into a fresh folder and gives
each generated ``.cpp`` and ``.h`` file that is byte for byte the same as in the
previous build of that testbench the time stamp it had there, and it copies the
previous objects, libraries, dependency files and precompiled headers next to
them, also in the block's folder. Make then compiles only the files that
changed. Makefiles keep their new stamps, because the hierarchical makefile
verilates again whatever is older than its sources. A previous build is used
only when it was made with the same Verilator and compiler versions and the
same options, which the runner stores in ``wbl_build.json`` in each build
folder. A run on a clean clone builds everything.

The C++ that Verilator generates is compiled with ``OPT_FAST`` and
``OPT_GLOBAL`` set per testbench and ``OPT_SLOW`` at ``-O0``, in place of
Verilator's default ``-Os``. Every generated file is compiled on its own
(``--output-groups 0``), the largest first, and ``dv/common/testbench.mk``
compiles the testbench module's own files at ``-O0``. Verilator turns the
top-level testbench's initial block, with every test task inlined, into one
coroutine of about 450,000 lines (32 MB), which took over twelve minutes at
``-O1`` and takes about 150 s at ``-O0``. A task that reads module signals
cannot be kept out of line (Verilator reports it as impure), so the testbench
as written sets this floor on the top-level build.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Testbench
     - ``OPT_FAST``
     - Reason
   * - ``top``, ``slice``, ``l2mem``, ``l1``
     - ``-O1``
     - long random and figure tests
   * - ``slice_smoke``, ``xbar``, ``ctrl``, ``amo``
     - ``-O0``
     - every test is short

Every build, test, step and mutant row prints its elapsed and CPU time
(``build top: <n> s (verilate <n> s, c++ <n> s), cpu <n> s, done at <n> s``,
``PASS top/merge [<n> s, cpu <n> s]``, ``step elab: <n> s, cpu <n> s``,
``mutant 25 rtl/slice/wbl_l2_mshr.v:583 killed [<n> s, cpu <n> s]``). The run
ends with the wall time, the CPU time of the builds, tests, other steps and
mutant rows with half their sum as the best case on two cores, the number of
mutant rows killed and the closing line ``<n> passed, <n> failed``.

Mutants
~~~~~~~

``dv/mutants/mutants.tsv`` lists one-line faults, each with the unit test that
must catch it. ``make ci`` and ``make mutants`` run the rows marked ``ci``. Each
row copies ``rtl``, ``dv`` and ``scripts`` to ``build/test/mutants/m<id>``,
applies its change, builds only its own testbench with one job and runs only
its named test. When the test step's build of that testbench is in
``build/test`` and the row needs no define, the mutant's build starts from its
objects as described above, so only the generated files that the fault changes
are compiled, at the test step's optimisation. Otherwise the testbench is built
in full at ``-O0``. The verdicts are:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Verdict
     - Meaning
   * - killed
     - the test failed, including a stop by the testbench's cycle watchdog
   * - survived
     - the test passed
   * - does not build
     - Verilator or the compiler failed
   * - timed out
     - the test ran past the wall-clock limit (1,800 s)
   * - line gone, or two or more copies of the line
     - the row's line could not be placed

Only ``killed`` passes. Rows marked ``waived`` or ``survived`` are not run, and
``--all`` adds the ``pending`` rows.

A row's line is found by its text. When that text occurs more than once in the
file, the ``context`` column (the two nearest non-blank lines above and below,
as JSON) picks the copy whose neighbours match best. When no copy matches a
neighbour, or two copies match equally, the row is not placed, and the stored
line number is never used to choose. ``python3 scripts/mutants.py refresh``
stores the current line and neighbours of every row. When a row's line is no
longer in its file, refresh looks for it in the other files of the same folder,
as after a module split, and moves the row to the copy there that the same rule
picks. A row that cannot be placed is reported with the reason, left as it was,
and makes refresh exit with status 1. Rows are never removed by the scripts.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A mutant that no stimulus can tell apart from the design is waived only with a
proof, and its row names the proof in the test column. ``make formal`` runs
them with the other proofs described under Formal proofs.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Row
     - Assumption
     - Result
   * - 30, ``line_recent_reg`` of ``wbl_l2_wake`` reset to ones
     - no squash reaches the wake unit in the first four cycles after reset
     - ``dv/formal/wake_reset.sby``: the original and the mutated module give
       the same ``m_wake`` and ``tag_event`` in every cycle out of reset,
       proved unbounded by ABC's PDR engine in about 4 s. A cover shows a
       line-only sleep woken by a recent line event at the fifth cycle after
       reset, and a bounded run with a three-cycle window (task ``short``)
       must find a difference.
   * - 33, ``tag_recent_reg`` of ``wbl_l2_wake`` reset to ones
     - as for row 30, and no slot reaches commit in the first four cycles
       after reset
     - ``dv/formal/wake_reset_tag.sby``: the same miter with ``tag_event``
       compared from the fourth cycle out of reset (``TAG_QUIET``), proved
       unbounded by PDR in about a second. With ``tag_event`` compared from
       the third cycle (task ``short``) a difference must be found.

The mutated module is written from its table row by ``dv/formal/mutant_copy.py``,
so the proof always checks the row's text. The assumption is also a concurrent
assertion, ``a_quiet_after_reset`` in ``wbl_l2_wake_chk``, bound into every
slice of the slice, smoke and top-level simulations. It holds because the
pipeline takes no slot until the 256-cycle tag walk after reset has ended.
The assumption of row 33 is ``a_empty_after_reset`` in
``wbl_l2_commit_chk``, which holds for the same reason.

MSHR proofs
~~~~~~~~~~~

Two properties of the MSHR file are proved on ``wbl_l2_mshr`` alone with 34
entries (``N``), the 32 reserved entries and two shared ones. Both read the
harness ``dv/formal/wbl_l2_mshr_harness.sv``, whose parameter ``CHECK`` selects
the property (0 for the line proof, 1 for the reserve proof), and each runs
with ``sby -f`` from that folder. Every input is free in every cycle except for
the assumptions listed, and reset is asserted in the first cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Proof
     - Assumption
     - Result
   * - ``mshr_line.sby``: no two valid MSHRs hold the same line
     - An allocation comes with ``a_ok``, for the line that the lookup of the
       cycle before missed, and not for the line allocated in the cycle before.
       Lines take 64 values, more than there are entries. Entries are freed
       only by ``c_free``, which may name any entry in any cycle and so gives
       every sequence of frees that answers and installs can make.
     - Unbounded, by k-induction at depth 4, for a pair of entries chosen
       freely at reset, in 122 s (47 s CPU). With the line match removed on a
       copy of the module, the base case fails at step 4 (depth 8).
   * - ``mshr_reserve.sby``: a tenant that holds fewer than its four reserved
       MSHRs gets one when it asks, unless its quota is used up
     - An allocation comes with ``a_ok``.
     - Unbounded, by k-induction at depth 4, with the helper assertion that a
       valid reserved MSHR belongs to its own tenant. With ``a_ok`` made to
       ignore the reserved entries on a copy of the module, the base case fails
       at step 7.

The line proof observes the harness's own record of lookups and allocations,
so it covers the match logic as well as the allocation. Both properties are
also concurrent assertions run in every simulation that contains the slice:
``a_line_unique`` in ``wbl_l2_mshr_chk`` and ``a_reserve_held`` in
``wbl_mshr_reserve_chk``, which counts the valid MSHRs of the asking tenant
rather than its ``owned_reg``.

Request crossbar proofs
~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/xbar_req.sby`` checks three properties of ``wbl_xbar_req`` at two
inputs, two slices and two tenants, with three credits per channel and both
weights at 16. The harness ``dv/formal/wbl_xbar_req_formal.sv`` asserts reset in
the first cycle only and gives every flit a slice and tenant in range, with the
two flits of a store accepted one after the other at the same input. The slices
are modelled by their credit returns, which never return more credits for a
channel than the flits it has received. Flits carry only their line, tenant,
flit count and a mark bit, so the solver is not given the data bits.
The credit property is proved for every
reachable state, and the other two are bounded proofs to the depth given.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Task
     - Property
     - Result
   * - ``credits``
     - For every slice and tenant, the output's credit count, the flits granted
       and not yet at the slice, and the flits the slice holds add up to the
       credits after reset.
     - Proved unbounded by ABC's PDR engine (18 minutes on a shared machine).
   * - ``flits``
     - One flit chosen by the solver carries the mark. It is accepted at most
       once, it is in one input entry, in one output register or delivered, and
       it is delivered at most once, at its own slice, with its line, tenant and
       flit count unchanged.
     - Bounded: no violation in the first 14 cycles after reset
       (``smtbmc`` with Yices). PDR did not finish within 45 minutes.
   * - ``bound``
     - A tenant whose channel at an output is eligible (a candidate input and
       enough credits for its flit count) is picked by the deficit round-robin
       within 16 cycles of continuous eligibility.
     - Bounded: no violation in the first 30 cycles after reset
       (``smtbmc`` with Yices). PDR did not finish within 45 minutes.

Each property is also a concurrent assertion that runs in every simulation of
the crossbar. ``wbl_xbar_req_output_chk`` has ``a_credits`` and
``a_pick_bound`` for every tenant of every output, and ``wbl_xbar_req_chk`` has
``a_delivered_once``, which keeps the accepted flits per input and slice and
requires every delivered flit to be the oldest of one of them. With the count
``a_conserved`` this shows that no flit is lost, duplicated or altered. The
simulation bound depends on the weights (in eighths of a flit). For a tenant of
weight *w* among *N* tenants of weights *w*\ :sub:`u` it is
(⌈24/*w*⌉ + 1) · (1 + Σ\ :sub:`u≠t` (2 *w*\ :sub:`u`/8 + 3)) + 2 *N* cycles.
The formula was derived for an earlier arbiter, in which a deficit was never
below -23 and one refill added the weight, with every other tenant using at
most 2 *w*\ :sub:`u`/8 + 3 cycles of a round. That is no longer true. The
current arbiter grants turns in debt while the round is held open and, at the
crossbar outputs, keeps every debt, and a cover run of the deficit arbiter
harness at the crossbar setting of commit 42f7467 (described under Deficit
arbiter proof), with covers on one deficit added, reached -100 at step 5 and
-300 at step 12. The bound is therefore an observed one. The crossbar list (22
tests) met it with the current arbiter, and the three ``xbar_req`` tasks,
``bound`` among them, passed with it in 60 s. It is 28 cycles at the size of
the proof. A tenant of weight 0 is never refilled and is not checked.

Each check was run once against a copy of the RTL with its mechanism broken.
A store that takes one credit instead of two fails ``a_credits`` in
``xbar/req_random`` and the ``credits`` task at step 5. An offer that does not
move past a granted entry fails ``a_route`` in ``xbar/req_random`` and the
``flits`` task at step 7. An output register that keeps its valid after the flit has left fails
``a_delivered_once`` in ``xbar/req_random`` and the ``flits`` task at step 6. A refill that does not add the weight fails
``a_pick_bound`` in ``xbar/xbar_drr_equal`` after 166 cycles and the ``bound``
task at step 19.

Deficit arbiter proof
~~~~~~~~~~~~~~~~~~~~~

``dv/formal/drr_arb.sby`` checks ``wbl_drr_arb`` alone. The harness
``dv/formal/wbl_drr_arb_formal.sv`` leaves every input free in every cycle,
including the weights (0 to 255), the cost (0 to 3), the charge and reset,
except that reset is asserted in the first cycle.

The properties are stated in terms of the round. A requester is active while
it has a request waiting (``backlog``) and is not stalled. It is stalled once it
has had ``backlog`` without ``req`` for 15 consecutive cycles, and the count
starts again with ``req`` or when ``backlog`` falls. An active requester with a
positive deficit holds the round open. A round ends in a cycle with ``enable``
in which no eligible requester is in credit and none holds the round open. The
round end is a lift when some requester is eligible and none would be in credit
after one quantum. With ``DEBT_LIMIT`` (the ingress tasks) each requester has a
debt limit, its quantum shifted left by 11 less the top bit of the largest
active quantum (16 to 128 quanta), capped at the largest deficit and registered
with the quanta. A requester is deep when a grant of three flits would take its
deficit below the limit, that is when the deficit less 24 is below minus the
limit. Without ``DEBT_LIMIT`` (the crossbar tasks) there is no limit and no
requester is deep.

A requester's debit is 8 for each flit of its grant (with ``advance``) and 8 for
a charge. At ``LATE_CHARGE`` 1 the grant debit of the cycle before is due before
a refill; the tables call the deficit less that debit its base. The charge is
taken after the refill, and so is the grant debit of the cycle at
``LATE_CHARGE`` 0; at ``LATE_CHARGE`` 1 it lands in the next cycle. The harness and
the checker keep their own stall counts, debits and round-robin position from
the arbiter's ports.

Every property is checked in every cycle out of reset. The deficit and quantum
properties compare each requester's values with those of the cycle before.

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - Property
     - Rule
     - Checker assertion
   * - Grant
     - The grant is at most one-hot and within the enabled requests, and a
       cycle with ``enable`` and any request has a grant. ``credit`` is set for
       the requesters with a positive deficit.
     - ``a_onehot``, ``a_grant_requested``, ``a_work_conserving``,
       ``a_credit_out``
   * - Grant order
     - The grant goes to an eligible requester in credit if there is one.
       Failing that it goes, at a round end, to one in credit after one
       quantum, failing that to one that is not deep, and else to any eligible
       requester. Within that set it goes to the first requester after the
       last grant with ``advance``, in round-robin order.
     - ``a_credit_first``, ``a_refill_credit_first``, ``a_shallow_first``,
       ``a_round_robin``
   * - Quantum
     - Each quantum is the requester's weight of the cycle before. For an
       active requester it is shifted left by the smallest amount that brings
       the largest active weight to at least 16, and the result is at most
       255. Each debt limit is the one given above for the cycle before.
     - ``a_quantum``, ``a_quantum_range``, ``a_debt_limit``
   * - Rise
     - A deficit whose base is positive never rises.
     - ``a_rise``
   * - Round end
     - A deficit rises only in a cycle in which the round ended, so never
       while an active requester held credit.
     - ``a_rise_at_round_end``
   * - Keep
     - Outside a round end a deficit becomes its base less the charge and the
       grant debit of the cycle, saturating at the most negative value of its
       register.
     - ``a_keep``
   * - Refill
     - At a round end that is not a lift, a base above the quantum becomes the
       quantum and a positive base is kept. A base at or below zero is first
       raised to minus the debt limit if it is below (``DEBT_LIMIT`` only), and
       then the quantum is added. The charge and the grant debit of the cycle
       are taken off and the result saturates.
     - ``a_refill``
   * - Lift
     - At a lift the same holds with sixteen quanta added in place of one. The
       sum is capped at one quantum for a requester that was not active in the
       cycle before and at the largest value of the register otherwise.
     - ``a_lift``

The rise rule is stated for a positive base rather than a positive deficit,
because at ``LATE_CHARGE`` 1 the late grant debit can take a positive deficit to
zero or below before the refill, which then treats it as a debt. A deficit of 1
with a late debit of 8 at a round end with a quantum of 16 becomes 9. The keep, refill and lift rules give
the next deficit exactly, so a wrapped deficit fails one of them. A deficit
after a lift may exceed the quantum, up to sixteen quanta, and is brought down
to one quantum at the next round end.

The tasks are proved for every reachable state by k-induction at depth 3
(``smtbmc`` with Yices). Helper assertions make the induction close. They state
that the harness's stall counts and late debits equal the arbiter's
``stall_reg`` and ``debit_reg``, and that the harness's round-robin position is
the one that the arbiter's ``pointer_reg`` encodes. ``python3 dv/formal/run.py --out <folder> drr_arb`` passed all five tasks in
16 s on the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Task
     - Settings
     - Result
   * - ``ingress``, ``ingress9``
     - *N* of 3 and 9, 12-bit deficits, debit in the cycle of the grant
       (``LATE_CHARGE`` 0), ``DEBT_LIMIT`` 1, as in the slice ingress
     - Proved.
   * - ``crossbar``, ``crossbar8``
     - *N* of 3 and 8, 11-bit deficits, debit one cycle later
       (``LATE_CHARGE`` 1), ``DEBT_LIMIT`` 0, as in the request crossbar
       outputs
     - Proved.
   * - ``cover``
     - as ``ingress``, 24 cycles
     - Every cover reached.

The cover task reaches a lift, a lift capped at one quantum for a requester
that was not active, a grant to a requester whose deficit is still negative
after one quantum, a grant to a requester at or below zero while another
requester holds the round open, a turn skipped for a deep requester (the
round-robin order over all eligible requesters would pick a deep one and a
requester within the limit is granted), a refill that raises a debt to a limit
other than sixteen quanta, and a round end while a backlogged requester with a
positive deficit is stalled.

Each of the following faults was tried once on a copy of ``wbl_drr_arb.v`` at
commit 42f7467, an earlier form whose debt floor was sixteen quanta at every
instance, with the ``ingress`` and ``crossbar`` tasks of that commit. They were
not tried again on the present form, whose mutant rows 13, 16, 35 to 38 and the
five proof tasks were run on it. A bounded run of the same harness to 30
cycles (``smtbmc`` with Yices) gave the first failing step and the properties
that fail there. Every proof that the fault reaches ended FAIL, or UNKNOWN
where the table says that the induction was undecided, and either fails
``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Fault
     - Result
   * - The round ends whenever no eligible requester is in credit, although an
       ineligible requester holds the round open (mutant row 36).
     - Induction undecided in both tasks. Keep at step 3, and round end with it
       at ``crossbar``.
   * - Stalled requesters hold the round open.
     - Induction undecided in both tasks. Grant order at step 16.
   * - A lift adds one quantum.
     - Lift, at step 2 in both tasks.
   * - A lift is not capped at the largest deficit.
     - Lift, at step 2 in both tasks.
   * - A lift also when no requester is eligible.
     - Refill, at step 2 in both tasks.
   * - No floor of sixteen quanta of debt.
     - Refill at ``ingress`` and lift at ``crossbar``, at step 2.
   * - No deep rule, so a turn in debt goes to the next eligible requester.
     - Grant order, at step 2 in both tasks.
   * - A requester is deep at one quantum of debt instead of sixteen (mutant
       row 38).
     - Grant order, at step 2 in both tasks.
   * - The stall count never advances (mutant row 37).
     - The stall-count helper, at step 2 in both tasks.
   * - The late debit is taken after the refill.
     - Induction undecided at ``crossbar``, refill at step 3. ``ingress`` has
       no late debit and stayed proved.

The bound checker ``wbl_drr_arb_chk`` is bound to every instance of
``wbl_drr_arb`` in the crossbar, slice, smoke and top-level testbenches. It
states the properties of the proof as the concurrent assertions named in the
first table, with its stall counts, debits and round-robin position computed
from the arbiter's ports, and adds ``a_deficit_reset`` (every deficit is zero
in the cycle after a reset cycle). Its values for the next cycle are kept at
module level, because Verilator 5.052 reads ``$past`` of a signal declared in a
generate loop from the loop's first copy. Its cover points ``cp_lift``,
``cp_grant_in_debt``, ``cp_debt_grant_held_open``, ``cp_deep_turn_skipped`` and
``cp_stall_ends_hold`` are the five covers of the cover task.

With the checker bound to the present arbiter, the crossbar list (22 tests) and
the slice list (58) passed, and the smoke list passed apart from its known
failure; the top-level list ran with it in ``make ci``. On copies of the arbiter
of commit 42f7467 with four of the faults above, the crossbar list failed as
follows: a lift of one quantum failed ``a_lift`` in 11 of the 22 tests, no floor
of sixteen quanta failed ``a_lift`` in 3, no deep rule failed
``a_shallow_first`` in 4, and stalled requesters holding the round open failed
7 (``a_lift`` in 4, ``a_refill`` in 2 and ``a_round_robin`` in 1). With the debt
limit or the deep rule removed from the present slice input, the crossbar list
still passes; ``top/share_weight_wide`` fails without the limit (a longest gap
of 4,621 cycles against 1,188, seen on an earlier form with no limit at either
instance).

``python3 scripts/mutants.py run --ids 13,16,35,36,37,38`` killed every mutant
row on ``wbl_drr_arb.v`` of the present file, each with its test.

.. list-table::
   :header-rows: 1
   :widths: 8 42 24 26

   * - Row
     - Fault
     - Test
     - Failed check
   * - 13
     - Deficits and late debits cleared out of reset instead of in it.
     - ``xbar/ingress_drr``
     - ``a_deficit_reset``
   * - 16
     - Deficits reset to -1.
     - ``xbar/drr_first_refill``
     - ``a_deficit_reset``
   * - 35
     - Round-robin pointer set out of reset instead of in it.
     - ``xbar/drr_alternate``
     - ``a_round_robin``
   * - 36
     - The round ends whenever no eligible requester is in credit.
     - ``xbar/drr_first_round``
     - ``a_keep``
   * - 37
     - The stall count never advances, so a stalled requester keeps holding
       the round open.
     - ``xbar/reset_mid``
     - ``a_refill``
   * - 38
     - A requester is deep at one quantum of debt instead of at its debt
       limit, so a requester in debt gives up its turn too early.
     - ``xbar/ingress_drr_charge``
     - ``a_round_robin``

CI time
~~~~~~~

CI must finish well inside 120 minutes on a machine with two cores, and the aim
on eight cores is ten minutes. The last complete ``.ci/run`` before the changes
above took 22 minutes on eight cores (``make check`` 840 s, then ``make
mutants`` 490 s). The measurements below were taken on a machine shared with
other jobs (load 16 to 24 on eight cores), so their CPU times are the useful
figures and their wall times are long.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Part
     - Before
     - After
   * - top-level verilation
     - 295 s (last CI run), 552 s with 320 s in the gate pass (loaded)
     - 98 s wall, 63 s CPU, after 5 to 8 s for the L1 block (loaded)
   * - top-level generated C++
     - 229 MB in 321 files
     - 121 MB in 212 files and 7.4 MB for the L1 block
   * - top-level build CPU
     - 1,426 s (last CI run), 1,542 s (loaded)
     - about 980 s (loaded)
   * - CPU of eight top-level tests (``rand_shared``, ``rand_private``,
       ``msg_pass``, ``fig_l1_hit``, ``fig_hit_bw_1tenant``, ``amo_ops``,
       ``fig_tag_check_cost``, ``inv_mshr_reserved``)
     - 175 s
     - 88 s, with the same figures
   * - all tests CPU
     - 2,122 s, of which the top level 1,920 s (loaded)
     - 1,614 s, of which the top level 1,385 s (loaded)
   * - all builds CPU
     - 2,224 s (loaded)
     - 1,767 s (loaded)
   * - mutant rows
     - 490 s after ``make check``, of which row 25 alone 467 s
     - on the test pool, row 25 starting once the slice is built
   * - lint and elaboration CPU
     - 117 s and 31 s
     - unchanged

Row 25's fault hangs ``slice/random_sync_1`` until the testbench's watchdog
stops it at 2,000,000 cycles, which takes about 460 s of CPU time. That row now
starts as soon as the slice testbench is built and runs while the top-level
testbench builds.

``make ci`` was run once on a clean build folder at ``JOBS=4`` with the load
above: 219 tests passed, the three listed ones failed as known, every figure
matched the ``make check`` of the same sources before the changes, and all 26
mutant rows were killed. It took 3,289 s of wall time and 5,130 s of CPU time
(builds 1,767 s, tests 1,614 s, lint and elaboration 212 s, mutant rows
1,537 s). That run still let one-slot jobs pass a waiting build, so the smaller
builds waited for the mutant rows and finished after the top-level build. The
rule that stops this was added afterwards and was run only on the ``amo`` and
``ctrl`` testbenches.

The CPU time sets the two-core figure: about 2,600 s (43 minutes) for ``make
ci`` at best, against about 3,000 s for the same work before (4,495 s of CPU for
``make check`` of the same sources under the same load, and the mutant rows).
The eight-core time was not measured on an idle machine. The 5,130 s of CPU
spread over eight slots is about 640 s at best, and the top-level tests cannot
start before the top-level build (about 100 s of verilation and 900 s of C++ on
four slots) ends, so the ten-minute aim is probably still missed by a little.
The 32 MB testbench coroutine compiled at ``-O0`` and the eight copies of the
slice's code are the largest parts of the top-level build that remain.

The last ``make ci`` at ``JOBS=8`` before the changes below took 2,696 s in
``scripts/run_tests.py``, with 3,243 s of CPU in builds, 7,243 s in tests,
831 s in lint, elaboration and the proofs, and 3,173 s in mutant rows. Two
chains set that time. Row 25 ran for 1,751 s and could start only once every
build had started, at about 650 s. The top-level build took 944 s, its C++
kept 2.3 of its four slots busy on average, and its testbench object, one
function of 38 MB, finished 788 s after verilation. The random mixes had no
recorded time and started last. The changes against those chains are:

* Every top-level test runs in a fork of its own, so each test is a coroutine
  of its own and the testbench's C++ is spread over 90 files, the largest
  7.1 MB. The top-level build with coverage took 1,807 s of CPU in place of
  2,028 s (``top/smoke_one_sm`` at ``--jobs 4``, two compile jobs on a machine
  at a load of 17).
* The class lists of each verilated makefile are sorted largest file first,
  because make starts the objects in that order. Naming the largest objects as
  goals, as before, left them to the end of the measured two-job build.
* Unit builds take one slot, jobs go by the longest chain of work, and the
  times in ``scripts/test_seconds.json`` are those of the last run.
* The slice testbench's stall watchdog ends row 25 near cycle 112,600.

``--dry-run`` reproduces the last run: the old scheduler with the old order
and that run's times gives 2,711 s against the 2,696 s measured, with every
build ending within 10 s of its logged time. The new scheduler with the same
test times, the unit builds at their CPU times on one slot and row 25 at 340 s
gives 2,050 s with the top-level build at its old 944 s, and 1,873 s with it
at 600 s. Rebuilt from the per-file compile times of the
measured build, the top-level build on four slots comes to about 550 s, so
``make ci`` is expected to take about 31 minutes on eight cores. These are
dry runs; ``make ci`` itself was not run on the new scheduler.

Coverage
--------

Every testbench is built once, with Verilator's line and user coverage on
(``--coverage-line --coverage-user``), and the tests run on that build. Each
test writes its own data file, ``build/test/coverage/<unit>_<test>.dat``. Once
every test has ended, ``scripts/coverage.py`` merges the files of all passed
tests with ``verilator_coverage --write`` into ``merged.dat`` and reports from
that file. ``make coverage`` runs the builds, the tests and the report, and
``make check`` and ``make ci`` run the report as their ``coverage`` step. The
report can be rerun on its own with ``python3 scripts/coverage.py
build/test/coverage/*.dat``.

Only points in files under ``rtl/`` count. The testbenches, the models and the
checkers get no line counters (``dv/common/coverage.vlt``), which keeps the
top-level testbench's large test coroutine from growing, and they keep their
cover properties. Verilator gives two kinds of points with line coverage:
line points (one per block of statements) and branch points (each arm of an
``if``, ``case`` or conditional operator). Both are counted per source position
over every instance and every test, so a point is hit when any instance hit it
in any test. The figures are given per unit (the folder under ``rtl/``) and over
the whole design. Functions in ``rtl/include`` count only towards the design.

The target is 90% of line points and 90% of branch points over the whole
design, and every cover point of the test plan hit at least once. The step fails
when a target is missed, when a passed test left no data file, when a line of a
data file or of the exclusion list cannot be read, or when ``verilator_coverage``
fails. A missed target is printed as ``coverage: target missed`` after one line
per reason.

Exclusions
~~~~~~~~~~

Every point left out of the figures is listed in ``dv/coverage_exclusions.txt``,
one entry a line: a file under ``rtl/``, optionally ``:<line>`` or
``:<first>-<last>``, and the reason. A file in the design's file lists that has
no coverage points at all (a module of continuous assignments, or one that no
testbench builds) must be listed with its reason as well, so that no unmeasured
file drops out of the figures unnoticed. An entry that no longer matches a point
fails the step.

Cost of the coverage build
~~~~~~~~~~~~~~~~~~~~~~~~~~

Building with coverage once, in place of a second set of builds, was measured
on the crossbar testbench with ``python3 scripts/run_tests.py --units xbar``,
with and without ``--coverage``. The machine was shared and its load changed
between the two runs, so CPU times are given.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Part
     - Without coverage
     - With coverage
   * - build CPU time
     - 111 s
     - 118 s
   * - CPU time of the 15 tests
     - 80 s
     - 107 s

The counters cost about a third more simulation time. A second set of builds
would cost the whole build time again, most of it the top-level build.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are ``cover property`` statements named
``cp_<name>`` in the bound checkers. Verilator writes each one into the data
file as a user point with its name and count. The report lists every ``cp_``
point by checker and name with its count summed over instances and tests, and
a point at zero fails the target. Cover statements without the ``cp_`` prefix
are not reported.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Checker
     - Cover points
   * - ``wbl_l1_chk``
     - ``cp_write_stales_live_entry``, ``cp_flash_live_entry``,
       ``cp_fill_stale_entry``, ``cp_merge_new_sectors``, ``cp_entries_full``,
       ``cp_switch_waits_fault``, ``cp_install_holds_request``,
       ``cp_apply_holds_request``
   * - ``wbl_l1_miss_chk``
     - ``cp_fill_and_copy``, ``cp_response_waits_rbuf``
   * - ``wbl_xbar_req_chk``, ``wbl_xbar_req_output_chk``
     - ``cp_blocked_beside_receiver``, ``cp_channel_no_credit``,
       ``cp_store_one_credit_locked``
   * - ``wbl_slice_ingress_chk``
     - ``cp_negative_deficit``, ``cp_walk_charged``, ``cp_skid_full``,
       ``cp_skid_squash``, ``cp_skid_stale``
   * - ``wbl_drr_arb_chk``
     - ``cp_lift``, ``cp_idle_lift_capped``, ``cp_grant_in_debt``,
       ``cp_debt_grant_held_open``, ``cp_deep_turn_skipped``,
       ``cp_debt_floor``, ``cp_stall_ends_hold``
   * - ``wbl_l2_commit_cover_chk``
     - squashes for each wait reason but the walk (``cp_squash_now`` to
       ``cp_squash_writes``), ``cp_squash_and_wake``,
       ``cp_stale_pick_replayed``, ``cp_install_meets_younger_pick``,
       ``cp_targets_full``, ``cp_miss_without_way``, ``cp_set_all_owned``,
       ``cp_stale_mshr_parked``, ``cp_wait_on_stale_mshr``,
       ``cp_tag_only_waits``, ``cp_read_error_parked``,
       ``cp_atomic_behind_load``, ``cp_load_behind_atomic``,
       ``cp_atomic_fill_around``, ``cp_atomic_mismatch_sync``,
       ``cp_atomic_mismatch_async``, ``cp_atomic_mismatch_off``,
       ``cp_cas_mismatch_async``, ``cp_tag_store_meets_acquire``,
       ``cp_hit_meets_tag_cache_miss``, ``cp_sys_acquire_during_walk``,
       ``cp_sys_marker_parks``, ``cp_sys_release_waits_writes``,
       ``cp_probe_fill_pending``, ``cp_probe_dirty_line``
   * - ``wbl_mshr_reserve_chk``
     - ``cp_reserved_under_full``, ``cp_tenant_at_quota``
   * - ``wbl_way_owner_chk``
     - ``cp_way_shrink_dirty``
   * - ``wbl_slice_probe_chk``, ``wbl_slice_maint_chk``
     - ``cp_probe_waits_write``, ``cp_flush_all_pending``,
       ``cp_flush_tenant_pending``, ``cp_flush_range_pending``
   * - ``wbl_tag_cache_chk``, ``wbl_wbb_chk``, ``wbl_axi_issue_chk``,
       ``wbl_axi_mgr_chk``
     - ``cp_dirty_tag_evicted``, ``cp_wbb_full``, ``cp_read_held_by_write``,
       ``cp_tag_read_held_by_write``, ``cp_fill_buffer_full``
   * - ``wbl_fault_unit_chk``
     - ``cp_fault_overflow``

The five corner cases of the requirements are ``cp_tag_store_meets_acquire``
(an acquire load committed within four cycles of a tag store to the same line
and sector), ``cp_hit_meets_tag_cache_miss``, ``cp_way_shrink_dirty`` (a way
leaves a tenant's mask while a dirty line of that tenant is in it, found from
the checker's shadow of the tag RAM writes), ``cp_probe_fill_pending`` and
``cp_cas_mismatch_async``. Note that the wait reasons and the release points
are counted in each slice on its own, so ``cp_sys_release_waits_writes`` shows
a SYS release waiting for writes in one slice, not at every slice at once. A
GPU-scope release is ordered at the slice and never waits for write
responses, so the same checker asserts that no GPU release marker is squashed
for writes (``a_gpu_release_no_write_wait``) instead of covering it. The
test plan's point for a dirty data victim and a dirty tag line evicted by one
miss has no cover statement yet.

Verilator names a checker by its parameters, so each cover point of
``wbl_drr_arb_chk`` is reported once for the ingress setting and once for the
crossbar setting, and each must be hit. One coverage run of the crossbar, slice
and smoke lists (``python3 scripts/run_tests.py --jobs 3 --units
xbar,slice,slice_smoke --coverage``) gave these counts. The crossbar setting is
reached in the crossbar tests only.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Cover point
     - Ingress setting
     - Crossbar setting
   * - ``cp_lift``
     - 2,100
     - 318
   * - ``cp_grant_in_debt``
     - 8,375
     - 3,362
   * - ``cp_debt_grant_held_open``
     - 16,629
     - 6,244
   * - ``cp_deep_turn_skipped``
     - 134
     - 63
   * - ``cp_stall_ends_hold``
     - 184,428
     - 23,626

Formal proofs
-------------

``make formal`` runs every ``dv/formal/*.sby`` with ``dv/formal/run.py``, two
proofs at a time, each in its own folder under ``build/formal``. It prints the
status of each task and the time of each proof. A task that ends FAIL (unless
the script expects it), UNKNOWN, ERROR or TIMEOUT, or a proof whose SymbiYosys
run exits with an error, fails the step, and the last lines of its log are
printed. ``python3 dv/formal/run.py --out <folder> <name>`` runs one proof.

Yosys reads immediate assertions and single-expression clocked assertions only,
so each proof has a harness module in ``dv/formal`` that drives the unit, keeps
the scoreboards and counters and states the properties as immediate
assertions. The same property is also a concurrent assertion in the unit's
bound checker, which every simulation of the unit runs.

.. list-table::
   :header-rows: 1
   :widths: 20 42 38

   * - Proof
     - Property and size
     - Method and result
   * - ``wake_reset``
     - Mutant row 30, described under Equivalence proofs.
     - Unbounded (PDR), about 4 s.
   * - ``wake_reset_tag``
     - Mutant row 33, described under Equivalence proofs.
     - Unbounded (PDR), about 1 s.
   * - ``drr_arb``
     - ``wbl_drr_arb`` alone, described under Deficit arbiter proof.
     - Unbounded (k-induction), about 16 s.
   * - ``slice_ingress_flits``
     - ``wbl_slice_ingress`` with two tenants of four flit positions
       (``wbl_small_tenants.vh``). A credited source sends one- and two-flit
       requests, each flit carrying its arrival number and a written mark,
       and a one-deep pipeline commits or squashes each pick. Every pick of a
       channel must start at the channel's next position, carry the flits that
       arrived there in order and with the right pairing, and never run ahead
       of the arrivals. For each tenant, the source's credits, the flits held
       in the channel and the credits on their way back must add up to the
       four positions.
     - Bounded, 10 cycles from reset (``abc bmc3``), 65 s. A cover shows a squashed two-flit request replayed on the
       second lap of its channel at step 9.
   * - ``slice_egress_flits``
     - ``wbl_slice_egress`` with two tenants and two destinations. The commit
       stage reserves space before it pushes one or two flits, each numbered
       in its destination's push order and marked, and the crossbar grants
       only destinations that are not empty. Each destination must receive its
       flits in push order, each once, two cycles after its grant, and space
       may be freed only for flits pushed and not yet freed.
     - Bounded, 10 cycles from reset (``abc bmc3``), 275 s. A cover shows
       the fourth flit of one destination leaving at step 9.
   * - ``l2_pipe_order``
     - ``wbl_l2_pipe_front`` at full size. A model of the ingress offers each
       tenant's requests from its read position and rewinds to the slot of a
       squash, and the commit stage commits or squashes every pick that
       reaches stage 4 at will. Every other input of the front is free,
       except that the drain sends only installs and answers. A pick that
       reaches stage 4 must be its tenant's oldest uncommitted request, so a
       later request of a line never commits ahead of an earlier one.
     - Bounded, 12 cycles from reset (``abc bmc3``), 187 s, most of it
       reading the design. A cover shows a pick committed after a squash
       and replay at step 8.

The times are those of one ``make formal`` on a machine shared with other jobs
(load about 40 on eight cores). The step took 277 s of wall time and about
130 s of CPU time. A deeper bound was not used because the ingress proof's
solver time grows about threefold with each cycle past the tenth.

The ingress and egress proofs read ``wbl_small_tenants.vh`` first, which
redefines the tenant count, the channel depth, the SM count and the widths of
the tenant and destination fields. The ingress proof replaces ``wbl_drr_arb`` by ``wbl_drr_arb_free.v``, which may
grant any one request while the pick stage has room. Every order that the
weighted round robin can give is among these, and the solver is spared the
deficit arithmetic. The banks start at zero, so a read of a position that was
never written shows as a missing mark. Three faults, each tried once on a copy
of ``wbl_slice_ingress.v``, made the proof fail within its depth: a two-flit
pick advancing the read position by one, every commit returning one credit, and
an arriving flit that finds its bank busy being dropped instead of staged. Two
faults tried the same way on ``wbl_slice_egress.v`` also failed the egress
proof: a grant that leaves its destination's head in place, and a push arriving
behind one pending flit that takes its second flit in place of its first. With
the kill of stage 3 removed from a copy of ``wbl_l2_pipe_front.v``, the pipeline
proof failed at step 6. With the stage 1 kill from the registered squash removed
from a copy, ``slice/random_1`` failed on ``a_squashed_pick_killed``, and with that
assertion also removed, on ``a_commit_in_order``.

The concurrent assertions that go with the proofs are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``a_pick_in_order``, ``a_pick_flit`` (``wbl_slice_ingress_chk``)
     - An accepted pick starts at its channel's next position (the position
       after the last accepted pick, or the slot of the last squash), and its
       header carries the source and request ID of the flit that arrived at
       that position.
   * - ``a_skid_offer``, ``a_skid_head``, ``a_skid_room``, ``a_skid_order``
       (``wbl_slice_ingress_chk``)
     - A model of the pick skid, fed with the arbiter's picks, the squashes and
       the accepted picks, holds at most two picks, and the ingress offers its
       oldest pick that is not being removed, with that pick's fields. Every
       read of a squashed tenant in the skid after the squash cycle, including
       one picked in that cycle, is removed in the next cycle. Two reads of
       one tenant in the skid hold consecutive positions of its channel.
   * - ``a_credit_return`` (``wbl_slice_ingress_chk``)
     - Each commit returns exactly its flits as credits in the next cycle,
       and no credit is returned without a commit.
   * - ``a_flit_in_order`` (``wbl_slice_egress_chk``)
     - Each destination receives the pushed flits in push order, each one
       once and unchanged.
   * - ``a_commit_in_order`` (``wbl_l2_commit_chk``)
     - A request commits only at its channel's oldest uncommitted position,
       so a later request of a line never commits ahead of an earlier one of
       the same channel.
   * - ``a_squashed_pick_killed`` (``wbl_l2_pipe_front_chk``)
     - A pick taken at S0 in or before the cycle in which its tenant is
       squashed reaches S4 as an empty slot, so only a pick made after the
       rollback of the read pointer commits.

The pipeline proof uses the front's own stages and leaves the commit decision
free, so it shows that the front drops every younger pick of a squashed tenant
in stages 0 to 3. Which picks the commit stage commits and which it squashes is
not part of it.
