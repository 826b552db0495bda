Overview
========

Warbler-L2 is the memory hierarchy of sixteen streaming multiprocessors (SMs).
Each SM owns one L1 data cache, which also holds the SM's scope engine. The L1s
reach eight L2 slices through a request crossbar and come back through a
response crossbar. Each slice owns one HBM pseudo-channel through its own AXI4
manager port and contains the slice pipeline, the miss-status holding registers
(MSHRs), the allocation-tag cache, the write-back buffer and the AXI manager.
The tenant manager holds the configuration on APB, and the fault unit collects
tag-check faults from the L1s.

.. code-block:: text

   SM 0..15 --> wbl_l1 x16 --> wbl_xbar_req 16x8 --> wbl_slice x8 --> AXI4 x8
            <------------------ wbl_xbar_rsp 8x16 <------'
   APB ------> wbl_tenant_mgr --> configuration to every L1 and slice
   L1 faults -> wbl_fault_unit --> irq_fault[7:0]
   slices ---> write errors ----> irq_error

Everything runs on one clock (``clk``, 575 MHz) with one synchronous active-low
reset (``rst_n``).

Parameters
----------

============================  ==========================================
Parameter                     Value
============================  ==========================================
SMs, slices, tenants          16, 8, 8
Warps per SM                  48
Byte address                  40 bits, line address ``L = addr[39:7]``
Line, sector, tag granule     128 B, 32 B, 32 B
Allocation tag                4 bits per sector, 16 bits per line
L1                            128 sets x 4 ways, 32 miss entries
L2 slice                      256 sets x 16 ways, 96 MSHRs
Tag cache                     16 sets x 8 ways of 64 B tag lines
AXI4 data                     512 bits, channel-local 37-bit address
============================  ==========================================

Address map
-----------

A line belongs to slice ``L[2:0] ^ L[5:3] ^ L[8:6] ^ L[11:9] ^ L[14:12]``. The
slice keeps the local line ``LL = L[32:3]`` and rebuilds ``L[2:0]`` from its own
index, because the hash is invertible once the upper bits are known. The data
of a local line is at channel-local address ``{LL, 7'b0}``. Allocation tags live
in a carve-out of each channel that starts at the ``TAG_BASE`` register. The tag
line of local line ``LL`` is at ``TAG_BASE + (LL >> 5) * 64`` and holds the 16
tag bits of 32 consecutive local lines, those of ``LL`` at bit
``LL[4:0] * 16``. A tag line therefore belongs to exactly one slice.

The L1 uses set ``L[6:0]`` and address tag ``L[32:7]``. An L2 slice uses set
``LL[7:0]`` and address tag ``LL[29:8]``, and its tag cache uses set
``LL[8:5]``.

Memory model
------------

The L1 is the point of coherence for CTA scope and the slice for GPU scope.
The L1 is write-through without write-allocate. Every write that passes through
it (store, atomic or tag store) invalidates the L1 sectors it touches and marks
stale any live miss entry that asked for one of them, so a later load never
merges into a read that the slice orders before the write. Requests of one
tenant from one L1 to one slice travel in order on one virtual channel, and a
slice keeps the order of requests to one line.

A GPU-scope acquire load bypasses the L1, is checked against the slice's
allocation tags and, when the check passes, flash-invalidates the L1 before it
responds. The flash invalidate clears every L1 valid bit in one cycle and marks
every pending miss entry stale. A stale entry answers the loads already merged
into it, but its fill is never installed. Releases, fences and system scope
are handled by the scope engine, which is specified in the interface
specification and is not built yet.

Allocation tags are coherent in the same way as data, because a tag store is a
write in every respect above. An ordinary load is checked against the L1's copy
of the tags, and an acquire load, a store and an atomic against the slice's.

Tenants
-------

An SM serves one tenant at a time. A request of another tenant waits until the
L1 has drained, and the L1 then flash-invalidates and takes the new tenant. In
the crossbar and the slice every tenant has its own virtual channel, its own
reserved resources and a weighted share of every pipeline cycle, so one
tenant's traffic cannot stall or evict another tenant's work beyond its
programmed share.

Reset
-----

Reset is synchronous and applies to the whole block. While ``rst_n`` is low,
and afterwards until every slice has cleared its tag RAM with a 256-cycle walk,
every ready and valid output is low. A request is accepted in the first cycle
after the walk ends. RAM contents are never assumed: every valid bit is either
a reset flop or cleared by the walk.

Unit documents
--------------

.. toctree::

   l1
   crossbar
   slice
   memory_side
   control
