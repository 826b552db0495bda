Interface specification
=======================

Warbler-L2 (``wbl_top``) is the memory hierarchy of sixteen streaming
multiprocessors. Each SM has a request port and a response port. Behind them
are sixteen L1 caches, a request and a response crossbar, and eight L2 slices,
each with its own AXI4 manager port to one HBM pseudo-channel. An APB4 slave
holds the configuration, counters, fault queues and error status, and two
interrupt outputs report faults and write errors. A host probe port carries
line invalidations from the host.

This document specifies what is seen at these ports and registers. Behaviour
that is specified here but not yet built is listed in `Features not built`_.

Clock and reset
---------------

The block has one clock, ``clk`` (575 MHz), and one synchronous active-low
reset, ``rst_n``. Every input is sampled and every output changes on the rising
edge of ``clk``.

While ``rst_n`` is low, every ready and valid output of the block is low
(``s_sm_req_ready``, ``m_sm_rsp_valid``, the AXI valids and readies,
``s_probe_req_ready``, ``m_probe_rsp_valid``, ``s_apb_pready``) and both
interrupt outputs are low. After ``rst_n`` rises, each slice clears its tag RAM
with a walk of 256 cycles. Until every walk has finished, ``s_sm_req_ready`` and
``s_probe_req_ready`` stay low and no AXI transaction is issued. A request
presented on an SM port is accepted at the earliest in the first cycle after
the walk ends. The APB slave is an exception: it serves accesses from the first
cycle after ``rst_n`` rises, so that the configuration can be programmed
before traffic starts.

Reset returns every register to the value in its table, clears the counters,
fault queues and error status, and discards every request in flight. The
contents of memory behind the AXI ports are not changed by reset, but no line
or allocation tag is assumed to be cached afterwards.

Ports
-----

Widths below are for the whole bus. A per-SM bus carries SM ``i`` at bits
``[i*W +: W]`` and a per-slice bus carries slice ``s`` at ``[s*W +: W]``, where
``W`` is the per-port width given in the last column.

SM request
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Signal
     - Dir
     - W
     - Description
   * - ``s_sm_req_valid``
     - in
     - 1
     - Request valid.
   * - ``s_sm_req_ready``
     - out
     - 1
     - Request accepted in a cycle where valid and ready are both high.
   * - ``s_sm_req_id``
     - in
     - 8
     - Request identifier, returned unchanged in the response.
   * - ``s_sm_req_warp``
     - in
     - 6
     - Warp (0 to 47), returned in the response.
   * - ``s_sm_req_tenant``
     - in
     - 3
     - Tenant of the request.
   * - ``s_sm_req_op``
     - in
     - 3
     - Operation, see `Encodings`_.
   * - ``s_sm_req_sem``
     - in
     - 2
     - Semantics: relaxed, acquire, release, acq_rel.
   * - ``s_sm_req_scope``
     - in
     - 2
     - Scope: CTA, GPU, SYS.
   * - ``s_sm_req_amo_op``
     - in
     - 4
     - Atomic operation (ATOMIC only).
   * - ``s_sm_req_amo_wide``
     - in
     - 1
     - Atomic element is 64 bits (ATOMIC only).
   * - ``s_sm_req_line``
     - in
     - 33
     - Line address, byte address bits 39:7.
   * - ``s_sm_req_sectors``
     - in
     - 4
     - Sector mask, bit ``s`` for bytes ``32*s`` to ``32*s+31`` of the line.
   * - ``s_sm_req_be``
     - in
     - 128
     - Byte enables, bit ``i`` for byte ``i`` of the line.
   * - ``s_sm_req_data``
     - in
     - 1024
     - Write data or atomic operands, byte ``i`` at ``data[8*i+7:8*i]``.
   * - ``s_sm_req_ptag``
     - in
     - 4
     - Pointer tag of the access.

A request is held stable, with ``valid`` high, until it is accepted. The ready
output may depend on the valid input and on the request fields.

SM response
~~~~~~~~~~~

The response port has no ready. The SM accepts a response in every cycle in
which ``m_sm_rsp_valid`` is high, and at most one response per cycle is given
on each SM port.

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Signal
     - Dir
     - W
     - Description
   * - ``m_sm_rsp_valid``
     - out
     - 1
     - Response valid, for one cycle.
   * - ``m_sm_rsp_id``
     - out
     - 8
     - ``id`` of the request.
   * - ``m_sm_rsp_warp``
     - out
     - 6
     - ``warp`` of the request.
   * - ``m_sm_rsp_status``
     - out
     - 2
     - OKAY, TAG_FAULT, BUS_ERROR or REQ_ERROR.
   * - ``m_sm_rsp_sectors``
     - out
     - 4
     - Sectors whose data and tags are returned.
   * - ``m_sm_rsp_data``
     - out
     - 1024
     - Load data at its line position, or an atomic's old value.
   * - ``m_sm_rsp_atags``
     - out
     - 16
     - Allocation tags, sector ``s`` at ``[4*s+3:4*s]``.
   * - ``m_sm_rsp_fault_addr``
     - out
     - 40
     - Byte address of the first faulting sector (TAG_FAULT).
   * - ``m_sm_rsp_fault_scope``
     - out
     - 2
     - Scope of the faulting request (TAG_FAULT).
   * - ``m_sm_rsp_fault_ptag``
     - out
     - 4
     - Pointer tag of the faulting request (TAG_FAULT).
   * - ``m_sm_rsp_fault_atag``
     - out
     - 4
     - Allocation tag of the first faulting sector (TAG_FAULT).

AXI4 manager, one per slice
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every slice has a full AXI4 manager port with 512-bit data and 37-bit
channel-local addresses. The usual AXI4 names are used with the prefix
``m_axi_``. Only the signals below exist. There are no user, QoS, region or
lock signals, and ``AxLOCK`` is taken as normal access.

======================  ===  ===  ==========================================
Signal                  Dir  W    Value or use
======================  ===  ===  ==========================================
``m_axi_awvalid``       out  1
``m_axi_awready``       in   1
``m_axi_awid``          out  8    see `Address map and AXI usage`_
``m_axi_awaddr``        out  37   channel-local byte address, 64 B aligned
``m_axi_awlen``         out  8    0 or 1 (one or two beats)
``m_axi_awsize``        out  3    6 (64 B)
``m_axi_awburst``       out  2    1 (INCR)
``m_axi_awcache``       out  4    ``4'b0011``
``m_axi_awprot``        out  3    ``3'b000``
``m_axi_wvalid``        out  1
``m_axi_wready``        in   1
``m_axi_wdata``         out  512  byte ``i`` of the beat at ``[8*i+7:8*i]``
``m_axi_wstrb``         out  64
``m_axi_wlast``         out  1
``m_axi_bvalid``        in   1
``m_axi_bready``        out  1
``m_axi_bid``           in   8
``m_axi_bresp``         in   2    OKAY, EXOKAY accepted; SLVERR, DECERR are errors
``m_axi_arvalid``       out  1
``m_axi_arready``       in   1
``m_axi_arid``          out  8    see `Address map and AXI usage`_
``m_axi_araddr``        out  37
``m_axi_arlen``         out  8    0 or 1
``m_axi_arsize``        out  3    6 (64 B)
``m_axi_arburst``       out  2    1 (INCR)
``m_axi_arcache``       out  4    ``4'b0011``
``m_axi_arprot``        out  3    ``3'b000``
``m_axi_rvalid``        in   1
``m_axi_rready``        out  1
``m_axi_rid``           in   8
``m_axi_rdata``         in   512
``m_axi_rresp``         in   2    SLVERR, DECERR are errors
``m_axi_rlast``         in   1
======================  ===  ===  ==========================================

Host probe
~~~~~~~~~~

=========================  ===  ===  =============================================
Signal                     Dir  W    Description
=========================  ===  ===  =============================================
``s_probe_req_valid``      in   1    Probe request valid
``s_probe_req_ready``      out  1    Probe request accepted when valid and ready
``s_probe_req_id``         in   8    Probe identifier, returned in the response
``s_probe_req_line``       in   33   Line address to invalidate
``m_probe_rsp_valid``      out  1    Probe response valid
``m_probe_rsp_ready``      in   1    Probe response taken when valid and ready
``m_probe_rsp_id``         out  8    ``id`` of the probe
``m_probe_rsp_status``     out  2    OKAY or BUS_ERROR
=========================  ===  ===  =============================================

APB and interrupts
~~~~~~~~~~~~~~~~~~

=====================  ===  ===  ================================================
Signal                 Dir  W    Description
=====================  ===  ===  ================================================
``s_apb_psel``         in   1    APB4 select
``s_apb_penable``      in   1    Access phase
``s_apb_pwrite``       in   1    Write
``s_apb_paddr``        in   12   Byte address, bits 1:0 ignored
``s_apb_pwdata``       in   32   Write data
``s_apb_pstrb``        in   4    Write byte strobes
``s_apb_pprot``        in   3    Accepted and not checked
``s_apb_pready``       out  1    Transfer complete
``s_apb_prdata``       out  32   Read data, valid with ``pready`` on a read
``s_apb_pslverr``      out  1    Error, valid with ``pready``
``irq_fault``          out  8    Level, bit ``t`` while tenant ``t`` has a queued fault
``irq_error``          out  1    Level, while a write error is recorded
=====================  ===  ===  ================================================

Encodings
---------

================  =====  ==========================================
Field             Value  Meaning
================  =====  ==========================================
``op``            0      LOAD
``op``            1      STORE
``op``            2      ATOMIC
``op``            3      TAG_STORE
``op``            4      FENCE
``op``            5-7    reserved (malformed)
``sem``           0      RELAXED
``sem``           1      ACQUIRE
``sem``           2      RELEASE
``sem``           3      ACQ_REL
``scope``         0      CTA
``scope``         1      GPU
``scope``         2      SYS
``scope``         3      reserved (malformed)
``status``        0      OKAY
``status``        1      TAG_FAULT
``status``        2      BUS_ERROR
``status``        3      REQ_ERROR
================  =====  ==========================================

=====  ========  ==================================================
Value  amo_op    Result written
=====  ========  ==================================================
0      ADD       old + operand
1      SMIN      signed minimum
2      SMAX      signed maximum
3      UMIN      unsigned minimum
4      UMAX      unsigned maximum
5      AND       old & operand
6      OR        old | operand
7      XOR       old ^ operand
8      XCHG      operand
9      CAS       operand if old equals compare value, else old
10     FADD      IEEE 754 binary32 add, round to nearest even (32-bit only)
11-15  reserved  malformed
=====  ========  ==================================================

FADD computes subnormal inputs and results exactly and never flushes them to
zero. Any NaN input, and the sum of two infinities of opposite sign, give the
default NaN ``0x7FC00000``, whatever the sign and payload of an input NaN. An
exact zero sum is +0, except that (-0) + (-0) is -0. No exception flags are
kept.

Requests
--------

Every request gets exactly one response on its own SM's response port.
Responses of one SM can return in any order; the SM matches them by ``id``,
which the block neither interprets nor requires to be unique. A warp that has
issued a request with acquire or release semantics, or a fence, must issue
nothing more until that request's response has arrived.

LOAD
  Reads the sectors in ``sectors``. ``be`` is ignored apart from the malformed
  check. Semantics RELAXED or ACQUIRE. A relaxed load, and an acquire load at
  CTA scope, is served by the L1. An acquire load at GPU or SYS scope bypasses
  the L1 and is served by the slice (see `Memory model`_).

STORE
  Writes the bytes whose ``be`` bit is set, taken from ``data``. Bytes without
  an enable are not changed. Semantics RELAXED or RELEASE. The L1 is
  write-through without write-allocate, so every store is performed by the slice
  and invalidates the L1's copy of the sectors it touches.

ATOMIC
  Performs ``amo_op`` on one naturally aligned element, 4 bytes, or 8 bytes when
  ``amo_wide`` is set. ``be`` marks exactly the element's bytes and ``sectors``
  is the element's sector. The operand is the element-wide value in
  ``data[31:0]`` or ``data[63:0]``, and the compare value of CAS is in
  ``data[95:64]`` or ``data[127:64]``; these positions do not depend on the
  element's place in the line. The old value is returned in
  ``m_sm_rsp_data[31:0]`` or ``[63:0]``, with the rest of ``data`` zero, and
  ``sectors`` of the response is the element's sector. Any semantics are
  allowed. The atomic is performed at the slice and invalidates the L1 copy of
  its sector.

TAG_STORE
  Sets the allocation tag of every sector in ``sectors`` to ``ptag``. ``be`` and
  ``data`` are ignored. Semantics RELAXED or RELEASE. A tag store is a write in
  every respect of ordering and visibility. It invalidates the L1's copy of the
  sectors it touches.

FENCE
  Semantics ACQUIRE, RELEASE or ACQ_REL at a scope. ``line``, ``sectors``,
  ``be``, ``data`` and ``ptag`` are ignored.

Malformed requests
~~~~~~~~~~~~~~~~~~

A malformed request is answered REQ_ERROR by the L1 and has no other effect.
A malformed request with release semantics sends no release marker, does not
wait for the earlier writes of its warp and is not counted as a write of the
warp. A request is malformed when any of these holds:

* ``op`` is 5, 6 or 7, or ``scope`` is 3.
* LOAD with an empty sector mask, or with semantics RELEASE or ACQ_REL.
* Any ``be`` bit set outside the sectors in ``sectors`` (every op except
  TAG_STORE and FENCE).
* STORE with no ``be`` bit set, or with semantics ACQUIRE or ACQ_REL.
* TAG_STORE with an empty sector mask, or with semantics ACQUIRE or ACQ_REL.
* ATOMIC whose ``be`` is not exactly one aligned 4-byte element (8-byte when
  ``amo_wide``), or whose ``sectors`` is not that element's sector.
* ATOMIC with ``amo_op`` above 10, or FADD with ``amo_wide`` set.
* FENCE with semantics RELAXED.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Request
     - Status
     - Response fields
   * - LOAD
     - OKAY
     - ``sectors`` equals the request's. ``data`` holds every requested sector
       at its line position and zero elsewhere. ``atags`` holds the requested
       sectors' allocation tags and zero elsewhere.
   * - STORE, TAG_STORE
     - OKAY
     - The write is performed. ``sectors``, ``data`` and ``atags`` are zero.
   * - ATOMIC
     - OKAY
     - The update is performed. ``sectors`` is the element's sector, the old
       value is in ``data[63:0]`` (upper half zero for 32 bits), ``atags``
       holds that sector's tag.
   * - FENCE
     - OKAY
     - The fence is complete. ``sectors``, ``data`` and ``atags`` are zero.
   * - any
     - TAG_FAULT
     - See `Tag checks`_. ``fault_addr`` is ``{line, s, 5'b0}`` for the lowest
       faulting sector ``s``. ``fault_scope`` and ``fault_ptag`` are the
       request's, ``fault_atag`` is sector ``s``'s allocation tag. ``sectors``,
       ``data`` and ``atags`` are zero.
   * - any
     - BUS_ERROR
     - A memory read needed by the request returned SLVERR or DECERR. A write
       answered BUS_ERROR is not performed, except an acquire atomic whose
       system-acquire markers were answered with an error, which has been
       performed. ``sectors``, ``data`` and ``atags``
       are zero.
   * - any
     - REQ_ERROR
     - Malformed request, or a request of a kind that is not built (see
       `Features not built`_). Nothing is performed. Every other response
       field is zero.

The fault fields are zero in every response other than TAG_FAULT.

A write (store, tag store or atomic) is answered once it is performed, which
means the slice has applied it to the line or, for a write that goes around the
L2, handed it to the write-back buffer in order with every later access to that
line. A write error reported later by memory does not change a response already
given; it is recorded in ``ERR_STATUS`` instead.

An unloaded load that hits in the L1 is answered six cycles after its
handshake. An unloaded GPU-scope load that misses the L1 and hits the L2 is
answered within 36 cycles.

Response share
~~~~~~~~~~~~~~

Each slice holds up to 32 response flits that wait for the response crossbar.
Every tenant owns two of them, and the other sixteen are shared. A tenant whose
responses are not taken can fill the shared pool, and every other tenant then
keeps only its own two flits. A slice answers such a tenant at about 0.15 flit
per cycle, which is below the weight share of any tenant whose weight is more
than about a seventh of the sum of the eight weights.

The shared use of each tenant is therefore capped. With ``w`` the weight of a
tenant and ``W`` the sum of the eight weights, a tenant needs
``ceil(16 * w / W)`` flits to be answered at its weight share of one flit per
cycle, and the cap of tenant ``t`` is sixteen less the sum, over the other
tenants, of ``max(0, ceil(16 * w / W) - 2)``, but not below zero. While one
tenant holds all it may, every other tenant keeps at least its own need and is
answered at its weight share or more. With equal weights every need is two
flits, and the cap is the whole pool. The cap follows a weight change within
three cycles of the apply.

Tag checks
----------

Every 32-byte sector has a 4-bit allocation tag, held in memory in the tag
carve-out and cached beside the data. An access is checked by comparing its
``ptag`` with the allocation tag of every sector in its ``sectors`` mask. Tag
stores are never checked. Each tenant has a check mode in its ``CHECK_MODE``
register.

============  =====================================================================
Mode          Behaviour
============  =====================================================================
OFF           No access is checked and TAG_FAULT is never returned.
SYNC          A faulting access is not performed and is answered TAG_FAULT.
ASYNC         A faulting relaxed load, or a faulting store, is performed and
              answered OKAY. Acquire loads at every scope and atomics behave as
              in SYNC.
============  =====================================================================

An ordinary load (relaxed, or acquire at CTA scope) is checked against the L1's
copy of the tags, which arrives with every fill. An acquire load at GPU or SYS
scope, a store and an atomic are checked against the slice's tags. A faulting
atomic makes no update. A faulting GPU or SYS acquire load does not complete as
an acquire: no marker is sent and the L1 is not invalidated.

Every fault, in SYNC or ASYNC mode, is reported to the tenant's fault queue
with the SM, warp, byte address of the first faulting sector, scope, both tags,
the operation and whether it was performed in ASYNC mode (see `Fault queue`_).
In ASYNC mode the queue head is the first fault recorded since software last
emptied the queue. A faulting atomic is not performed in either mode, so its
record has ASYNC clear and it is never latched as the tenant's first
asynchronous fault, which is the oldest record with ASYNC set. The atomic's
record still enters the queue in order with the others and can be its head.

Memory model
------------

The L1 is the point of coherence for CTA scope and the L2 slice for GPU scope.
Lines in a tenant's system window (see ``SYS_BASE`` and ``SYS_LIMIT``) have the
system attribute. They are cached in the L2 but written through to memory, so
memory holds every write to them that a slice has performed.

Release
  A RELEASE or ACQ_REL store, atomic or fence at GPU or SYS scope first waits
  until every earlier write of the same warp has been answered. A release
  marker is then sent to each of the eight slices on the tenant's channel, and
  the release waits for all eight acknowledgments. A slice acknowledges a
  GPU-scope marker once every earlier request of that channel has been
  ordered, and a SYS-scope marker once, in addition, every system-attribute
  write of that tenant accepted before the marker has its AXI write response.
  Only then is the release's own store or atomic issued, or the fence answered.
  The result of an atomic on a system-attribute line counts as such a write
  from the moment the slice accepts the atomic, whether it hits or waits for
  its line. While an atomic of the tenant waits for its line and has a result
  for memory, the slice also holds back the tenant's SYS-scope markers. A
  waiting marker holds back every later request of its channel, so such an
  atomic was always accepted before the marker, and writes accepted after the
  marker never delay it. Once every earlier request of the channel has been
  ordered and every system-attribute write of the tenant accepted before the
  marker has its write response, a slice that serves no other tenant
  acknowledges the marker within 64 cycles, provided its answer has egress
  room.
  When a slice answers a marker with a status other than OKAY, the release is
  answered with the highest status among the eight answers and its own store
  or atomic is not issued. At CTA scope a release needs no action, but may wait in the L1 behind a GPU- or
  SYS-scope release of another warp.

Acquire
  A GPU-scope ACQUIRE or ACQ_REL load or atomic is performed at the slice and,
  when it succeeds, flash-invalidates its L1 before it responds, so later loads
  of the SM read the slice. At SYS scope the L1 also sends a system-acquire
  marker to every slice before the invalidation and waits for all eight
  acknowledgments. Each slice then treats every system-attribute line of that
  tenant as invalid, so later accesses read memory, with the exception given in
  `Lines shared by tenants`_. The slice then clears those
  lines in 256 steps of one set each, every step taking a pipeline slot from
  the tenant's own share, and acknowledges a further system-acquire marker of
  the tenant only after the last step and a new flip. Such a marker leaves the
  tenant's channel while it waits, so it holds back no later request of the
  tenant. One flip after the walk covers every marker of the tenant that
  arrived during it. The walk's length follows the tenant's weight share of the
  slice cycles and has no other bound. A step that finds its set changed by a
  tag write is repeated. After four repeats of one set in a row, the requests
  of every tenant to that set are replayed without effect until the step
  reads the set unchanged. A SYS-scope acquire load of a
  system-attribute line always reads its data from memory. Its allocation
  tags, both those it is checked against and those it returns, are the
  slice's, as for every GPU- or SYS-scope acquire load. The slice keeps them
  in its tag cache, which holds every tag store it has performed and reads a
  tag line from the carve-out only when it holds no copy, so tag stores are
  not written through to memory by a system release, and tags that the host
  writes into the carve-out are seen only once the slice has no copy of that
  tag line. An ACQUIRE fence performs the
  invalidation, with the markers at SYS scope, and responds. When a slice
  answers a system-acquire marker with a status other than OKAY, the acquire
  is answered with the highest status among the eight answers, with zero data,
  and the L1 is not invalidated. An acquire load or atomic has still been
  performed. At CTA scope an acquire needs no action.

  An L1 runs one round of system-acquire markers at a time. While a SYS-scope
  acquire load or atomic of one warp waits for its acknowledgments, the other
  warps of the SM are answered as usual, and only a SYS-scope acquire of
  another warp waits for the round to end. A SYS-scope acquire fence holds the
  SM's request port, for every warp, until it is answered. A load of another warp that misses
  in the L1 and hits in a slice that is not saturated is answered within 150
  cycles of being offered, whatever the state of the waiting acquire.

A write is visible to other SMs only through this mechanism. A write of SM
``A`` released at GPU scope is seen by any GPU- or SYS-scope acquire of SM
``B`` that observes the release, and by every load of ``B`` after that
acquire. Allocation tags follow the same rules as data.

Lines shared by tenants
~~~~~~~~~~~~~~~~~~~~~~~

Tenants address one physical memory, so two tenants can access the same line,
and a line in one tenant's system window can lie outside another's. Whether a
line has the system attribute is decided by the window of the tenant that
makes the access. A write of a tenant whose window does not hold the line is
not written through and can leave the line dirty in the L2.

A system-scope acquire never discards such data. After tenant ``t``'s acquire,
and for a SYS-scope acquire load of ``t``, the sectors of a line in ``t``'s
window that another tenant has written and that memory does not yet hold are
read from the L2, and the line's other sectors are read from memory. A load of
``t`` after its acquire is never answered from a memory read that another
tenant issued before that acquire.

Ordering
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - Same SM, same tenant, same line (any ops)
     - Performed in acceptance order. A load sees every earlier write of its
       own SM to the bytes it reads, and never a later one. Responses can still
       return in any order. A load of another warp accepted while a GPU- or
       SYS-scope acquire of the SM is in flight may return the L1's older copy.
   * - Same SM, different lines
     - No order between their effects, except as given by release and acquire.
   * - Different SMs, same line
     - Ordered only by the slice, which performs them one at a time in an
       order it chooses. Each request is applied whole: a store of two 64 B
       halves, an atomic and a tag store are each seen entirely or not at all
       by any other request.
   * - Different SMs, ordinary load hitting an L1
     - May return data that another SM has since overwritten, until the
       loading SM performs a GPU- or SYS-scope acquire.
   * - Atomics to one element
     - Every atomic is applied exactly once, in the slice's order, and each
       returns the value left by the previous one.
   * - Tag store and load or store of the same sector
     - As for two writes, or a write and a read, of the same line.
   * - Two tenants, same line
     - As for different SMs. A tenant's requests and faults never delay
       another tenant's beyond its programmed share.
   * - Host probe and requests to the same line
     - The probe is ordered after every request that reached the slice before
       it, including every load, store and atomic that arrived while the line's
       fill was pending, and before every request that reaches the slice after
       it.
   * - Maintenance command and requests to a selected line
     - The requests are served in their usual order. A request that fills or
       writes the line before the walk reaches its set is flushed or
       invalidated with it, and one that follows the walk is not. See
       `Maintenance commands`_.
   * - Register write and requests
     - A changed ``CHECK_MODE`` or system window applies to requests that
       reach the slice after the write completes. Requests already in flight
       may see either value, and a request's check, effect, response and fault
       record all follow the same check mode. A way mask, weight or quota
       applied with ``APPLY`` applies to every request of the tenant that
       reaches an L1's crossbar port after the apply starts, and to none
       before.

A way mask that shrinks does not evict anything. Lines of the tenant already
held in removed ways stay valid, and dirty lines there are written back when
they are evicted. Only fills are restricted to the ways in the mask.

A tenant switch on an SM waits until every request of the SM has been
answered, then flash-invalidates the L1, so no tenant ever hits another
tenant's lines in an L1.

Address map and AXI usage
-------------------------

Byte address ``A`` (40 bits) lies in line ``L = A[39:7]``. The line belongs to
slice

.. code-block:: text

   slice(L) = L[2:0] ^ L[5:3] ^ L[8:6] ^ L[11:9] ^ L[14:12]

and its local line in that slice is ``LL = L[32:3]``. The hash is inverted
from ``LL`` and the slice number ``s``:

.. code-block:: text

   L[2:0] = s ^ LL[2:0] ^ LL[5:3] ^ LL[8:6] ^ LL[11:9]

The L2 set of local line ``LL`` is ``LL[7:0]``.

Each slice owns one HBM pseudo-channel, and its AXI port carries channel-local
addresses. The data of local line ``LL`` is at ``{LL, 7'b0}``, its 64 B half
``h`` at ``{LL, h, 6'b0}``. Allocation tags are held in a carve-out of each
channel that starts at ``TAG_BASE``. The tag line of local line ``LL`` is the
64 B block at

.. code-block:: text

   TAG_BASE + (LL >> 5) * 64

and the tag of sector ``s`` of ``LL`` is the nibble at bit
``LL[4:0] * 16 + 4 * s`` of that block (byte ``i`` of the block at bits
``8*i+7:8*i``). Software places the carve-out in the top 1/64 of each channel
and keeps data out of it.

=============================  ======  ==========================================================
Transfer                       Beats   Address
=============================  ======  ==========================================================
Line read                      1 or 2  ``{LL, h, 6'b0}`` for half ``h``, ``{LL, 7'b0}`` for both
Line write                     1 or 2  as for reads, with ``WSTRB`` marking the bytes written
Tag line read or write-back    1       ``TAG_BASE + (LL >> 5) * 64``
=============================  ======  ==========================================================

Line writes carry write-backs of dirty lines, stores written around the L2 and
system write-throughs.

Every burst is INCR with size 6 (64 B beats) and never crosses a 128 B
boundary. AXI IDs are used as follows.

=========================  ==================================  =======================
Transfer                   ID                                  Order relied on
=========================  ==================================  =======================
Data read                  ``{1'b0, MSHR index}``              none
Tag line read              ``{1'b1, tag-cache line index}``    none
System write-through       ``{1'b1, 4'b0000, tenant}``         B in issue order per ID
Other writes               ``{1'b0, write tracking index}``    none
=========================  ==================================  =======================

The block never has two writes to one 64 B address outstanding at once, and a
read of a line is issued only when no write of that line is outstanding. It
therefore relies on no ordering between different IDs. Read data of different
IDs may interleave. Read data and write responses are never held back by the
SM side. A read answered SLVERR or DECERR answers every request waiting for
that line with BUS_ERROR, and the line is not installed. A write answered
SLVERR or DECERR is recorded in ``ERR_STATUS``.

Dirty tag lines are written back through a pool of their own, so a miss needs at most
one write-back entry of its own tenant's space. Each tenant has one buffer and one
tracking entry of the pool for its dirty tag-cache victims (its slot), and two buffer
and four tracking entries are shared by the other tag-line write-backs. A tag line
written back ahead of need or by a flush is queued only when the four tracking entries
have room for it and for every write-back queued ahead of it that uses them. A tag-line read waits only for queued write-backs of the tag line it reads or of the
tag-cache way it fills. Tag lookups are refused while queued tag stores and
write-backs leave no room for the requests in flight. Room is then claimed in rounds
in which every refused tenant is let in once, so a tenant waits for room behind at most
seven others.

A tag line that has just been read is kept in the tag cache until a request uses it,
or for at most 1,024 cycles, so an allocation waits while every way of its set is
being fetched or has just been read. A tag-line allocation takes a dirty way of its
tag-cache set only when the set has no invalid or clean way, and a set with fewer than two clean ways that no fetch holds has
one of its dirty ways written back ahead of need. While other tenants' tag stores
dirty the set, a miss therefore usually finds a clean way. When the set offers nothing
clean, the dirty victim is copied out through the slot of the allocating tenant at the
allocation. The copy enters the write-back buffer within 128 cycles, not counting
cycles in which the buffer takes a line write from the pipeline, and the slot stays
held until the write's response. While its
slot is held, a tenant is offered no dirty way (``alloc_ok`` stays low in a set without
a clean way), and it is woken when the slot is free. The wait for room is therefore at
most one tag-line round trip (the tenant's previous victim write, from issue to
response), whatever other tenants write. The tag-line read is then started within 128
cycles in which the memory side accepts tag reads and its tenant has a place among the
tag-line reads in flight, and the miss waits for that read's round trip. A slice has
16 places for tag-line reads in flight, one for each tenant and eight shared. A tenant
takes a place while it has no tag-line read in flight or while fewer than eight shared
places are in use, so one tenant has at most nine tag-line reads in flight, and a
tenant's first tag-line read never waits for the reads of other tenants. A miss whose tag line
is refused never stops its tenant's channel. It takes its MSHR, issues no line read,
and retries the tag line in a pipeline slot of its own tenant after a tag-line
completion or the refusal of its own retry.

Host probe
----------

A probe invalidates one line in its owning slice. A dirty line is written back
first. The probe is ordered with the line's requests as given in `Ordering`_,
and its response is given once the line is invalid in the L2 and every write of
the line performed before the probe (a write-back, a write-around or a system
write-through) has its AXI write response. The status is OKAY, or BUS_ERROR when
one of those writes failed (the line is then invalid and the error is also
recorded in ``ERR_STATUS``). A probe of a line that is absent from the L2 with
no write pending is answered without a memory access. Dirty tag lines are
not written back. A probe does not act on L1 copies, which follow the acquire
rules, so host data reaches an SM through a system-scope acquire.

Several probes may be outstanding, their IDs should be distinct, and responses
can return in any order. Each slice holds four probes, and the router holds up
to four more for each slice, so eight probes can be outstanding to one slice.
A host that keeps at most eight probes outstanding to each slice is never held
at the port by the probes of another slice. A ninth probe to a slice with eight
outstanding is taken into the port's register, and the port then takes nothing
else until that slice accepts a probe. A reset discards every probe in flight without a
response.

Registers
---------

The APB4 slave has 32-bit registers at word-aligned offsets in a 4 KB window.
Every transfer has at least one wait state, because ``PREADY`` is low in the
first cycle of the access phase. Register reads and writes complete in the
second access cycle. A read of a fault-queue head register, or a write to
``FQ_POP``, waits while the oldest record of that queue is being moved out of
the queue RAM. While fault records arrive at full rate this can take up to 300
cycles.

An access to an offset not listed in the tables below completes with
``PSLVERR`` high. Such a read returns zero and such a write has no effect.
Writes to read-only registers and fields are ignored without error. Reserved
fields read as zero. ``PSTRB`` applies to every writable field.
``FQ_POP`` and ``FQ_OVERFLOW`` act on any write, whatever ``PSTRB``. A
configuration write reaches the ``cfg`` outputs in the last cycle of its
transfer.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 20 10 48

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ID
     - RO
     - Block identifier, 0x5742_4C32
   * - 0x004
     - VERSION
     - RO
     - Version, 0x0001_0000
   * - 0x008
     - PARAMS
     - RO
     - Sizes of the block
   * - 0x010
     - TAG_BASE_LO
     - RW
     - ``TAG_BASE[31:6]``
   * - 0x014
     - TAG_BASE_HI
     - RW
     - ``TAG_BASE[36:32]``
   * - 0x020
     - ERR_STATUS
     - RW1C
     - Write-error status
   * - 0x024
     - ERR_ADDR_LO
     - RO
     - Address of the recorded write error, bits 31:0
   * - 0x028
     - ERR_ADDR_HI
     - RO
     - Address of the recorded write error, bits 36:32
   * - 0x030
     - FAULT_PENDING
     - RO
     - Fault queues that are not empty
   * - 0x040
     - APPLY
     - RW
     - Start a shadow apply, bit ``t`` for tenant ``t``
   * - 0x044
     - APPLY_DONE
     - RW1C
     - Shadow apply completed, bit ``t`` for tenant ``t``
   * - 0x048 to 0x0FC
     - reserved
     -
     -
   * - 0x100
     - MAINT_CMD
     - RW
     - Operation, selection, tenant and weight of the next maintenance
       command
   * - 0x104
     - MAINT_BASE_LO
     - RW
     - First line of the selected range, byte address bits 31:7
   * - 0x108
     - MAINT_BASE_HI
     - RW
     - First line of the selected range, byte address bits 39:32
   * - 0x10C
     - MAINT_LIMIT_LO
     - RW
     - Last line of the selected range, byte address bits 31:7
   * - 0x110
     - MAINT_LIMIT_HI
     - RW
     - Last line of the selected range, byte address bits 39:32
   * - 0x114
     - MAINT_START
     - RW
     - Start a maintenance command
   * - 0x118
     - MAINT_DONE
     - RW1C
     - Maintenance command completed
   * - 0x11C to 0x3FC
     - reserved
     -
     -
   * - 0x400 + 0x80 * t
     - tenant block
     -
     - Registers of tenant ``t`` (0 to 7)
   * - 0x800 to 0xFFC
     - reserved
     -
     -

Per-tenant registers, at ``0x400 + 0x80 * t`` plus the offset below:

======  ===============  ======  ==============================================
Offset  Name             Access  Description
======  ===============  ======  ==============================================
0x00    CHECK_MODE       RW      Tag check mode
0x08    SYS_BASE_LO      RW      System window base, byte address bits 31:7
0x0C    SYS_BASE_HI      RW      System window base, byte address bits 39:32
0x10    SYS_LIMIT_LO     RW      System window limit, byte address bits 31:7
0x14    SYS_LIMIT_HI     RW      System window limit, byte address bits 39:32
0x20    WAY_MASK         RO      L2 ways the tenant may fill (active value)
0x24    WEIGHT           RO      Deficit round-robin weight (active value)
0x28    QUOTA            RO      Maximum MSHRs (active value)
0x30    HIT_LO           RO      L2 load hits, bits 31:0
0x34    HIT_HI           RO      L2 load hits, bits 63:32
0x38    MISS_LO          RO      L2 load misses, bits 31:0
0x3C    MISS_HI          RO      L2 load misses, bits 63:32
0x40    FAULT_LO         RO      Tag-check faults, bits 31:0
0x44    FAULT_HI         RO      Tag-check faults, bits 63:32
0x50    FQ_STATUS        RO      Fault queue fill level
0x54    FQ_OVERFLOW      RW      Fault queue overflow count, any write clears
0x58    FQ_HEAD_ADDR_LO  RO      Head record, fault address bits 31:0
0x5C    FQ_HEAD_ADDR_HI  RO      Head record, fault address bits 39:32
0x60    FQ_HEAD_INFO     RO      Head record, other fields
0x64    FQ_POP           WO      Any write removes the head record
0x70    SHADOW_WAY_MASK  RW      Way mask taken by the next apply
0x74    SHADOW_WEIGHT    RW      Weight taken by the next apply
0x78    SHADOW_QUOTA     RW      Quota taken by the next apply
======  ===============  ======  ==============================================

Offsets of the tenant block not listed (0x04, 0x18, 0x1C, 0x2C, 0x48, 0x4C,
0x68, 0x6C, 0x7C) are unmapped. ``FQ_POP`` reads as zero.

Global registers
~~~~~~~~~~~~~~~~

.. list-table:: PARAMS
   :header-rows: 1
   :widths: 12 20 10 58

   * - Bits
     - Field
     - Reset
     - Description
   * - 7:0
     - SMS
     - 16
     - Number of SMs
   * - 15:8
     - SLICES
     - 8
     - Number of L2 slices
   * - 23:16
     - TENANTS
     - 8
     - Number of tenants
   * - 31:24
     - FQ_DEPTH
     - 32
     - Entries per fault queue

.. list-table:: TAG_BASE_LO and TAG_BASE_HI
   :header-rows: 1
   :widths: 12 20 10 58

   * - Bits
     - Field
     - Reset
     - Description
   * - LO 31:6
     - TAG_BASE[31:6]
     - 0
     - Channel-local byte address of the tag carve-out, the same in every
       channel. Bits 5:0 of ``TAG_BASE`` are zero, so tag lines are 64 B
       aligned. LO bits 5:0 read as zero.
   * - HI 4:0
     - TAG_BASE[36:32]
     - 0
     - Upper address bits.

``TAG_BASE`` must be written while no request is in flight, because tag lines
already cached keep the addresses they were fetched from.

.. list-table:: ERR_STATUS
   :header-rows: 1
   :widths: 12 20 10 58

   * - Bits
     - Field
     - Reset
     - Description
   * - 0
     - VALID
     - 0
     - A write error has been recorded. Write 1 to clear. Drives ``irq_error``.
   * - 1
     - MULTIPLE
     - 0
     - Another write error arrived while VALID was set, or in the same cycle
       as the recorded one. Write 1 to clear.
   * - 6:4
     - SLICE
     - 0
     - Slice whose AXI port reported the recorded error.

When VALID is clear, the next write error is recorded: its slice in SLICE and
its AXI write address (channel-local, ``AWADDR`` of the failing burst) in
``ERR_ADDR_LO`` and ``ERR_ADDR_HI``. When several slices report an error in the
same cycle, the lowest slice number is recorded and MULTIPLE is set. A clear
never loses an error: one that coincides with the clearing write is recorded
after the clear. SLICE and ERR_ADDR keep the last recorded error until the next
one is recorded.
``ERR_ADDR_HI`` bits 4:0 hold address bits 36:32.

``FAULT_PENDING`` bit ``t`` (bits 7:0) is set while the fault queue of tenant
``t`` is not empty. It equals ``irq_fault``.

.. list-table:: APPLY and APPLY_DONE
   :header-rows: 1
   :widths: 18 12 10 60

   * - Register
     - Bits
     - Reset
     - Description
   * - APPLY
     - 7:0
     - 0
     - A write of 1 to bit ``t`` starts an apply of tenant ``t``. Bit ``t``
       reads as 1 while that apply is in progress. Writes of 0 have no effect.
   * - APPLY_DONE
     - 7:0
     - 0
     - Bit ``t`` is set when an apply of tenant ``t`` completes. It is cleared
       by a write of 1 and by the start of the next apply of that tenant.

Maintenance registers
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 12 12 58

   * - Register
     - Bits
     - Reset
     - Description
   * - MAINT_CMD
     - 0
     - 0
     - OP. 0 flush, 1 invalidate.
   * - MAINT_CMD
     - 5:4
     - 0
     - SELECT. 0 every line, 1 the lines of one tenant, 2 an address range.
       A write of 3 leaves the field unchanged.
   * - MAINT_CMD
     - 10:8
     - 0
     - TENANT, the tenant selected when SELECT is 1.
   * - MAINT_CMD
     - 23:16
     - 16
     - WEIGHT, the weight of the walk in the deficit round-robin at every
       slice input. A write of 0 is stored as 1.
   * - MAINT_BASE_LO, MAINT_BASE_HI
     - LO 31:7, HI 7:0
     - all ones
     - First line of the range (byte address bits 39:7). LO bits 6:0 read as
       zero.
   * - MAINT_LIMIT_LO, MAINT_LIMIT_HI
     - LO 31:7, HI 7:0
     - 0
     - Last line of the range (inclusive). The range is empty when the limit
       is below the base, which is the reset state.
   * - MAINT_START
     - 0
     - 0
     - A write of 1 starts a command with the values of ``MAINT_CMD``,
       ``MAINT_BASE`` and ``MAINT_LIMIT`` at that moment. The bit reads as 1
       while the command is in progress. A write while a command is in
       progress, and a write of 0, have no effect.
   * - MAINT_DONE
     - 0
     - 0
     - Set when a command completes. Cleared by a write of 1 and by the start
       of the next command.

The command fields may be rewritten while a command is in progress. The new
values are used by the next command only, except ``WEIGHT``, which takes
effect at once.

Per-tenant registers
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 10 14 58

   * - Register
     - Bits
     - Reset
     - Description
   * - CHECK_MODE
     - 1:0
     - 0 (OFF)
     - 0 OFF, 1 SYNC, 2 ASYNC. A write of 3 leaves the mode unchanged.
   * - SYS_BASE_LO
     - 31:7
     - all ones
     - Base line of the system window, byte address bits 31:7. Bits 6:0 read
       as zero.
   * - SYS_BASE_HI
     - 7:0
     - 0xFF
     - Byte address bits 39:32 of the base.
   * - SYS_LIMIT_LO
     - 31:7
     - 0
     - Last line of the system window (inclusive), byte address bits 31:7.
   * - SYS_LIMIT_HI
     - 7:0
     - 0
     - Byte address bits 39:32 of the limit.
   * - WAY_MASK, SHADOW_WAY_MASK
     - 15:0
     - 0xFFFF
     - Bit ``w`` allows fills of this tenant into L2 way ``w``. A tenant with
       an empty mask allocates no L2 line, and its misses are served from
       memory without installing the line.
   * - WEIGHT, SHADOW_WEIGHT
     - 7:0
     - 16
     - Weight of the tenant in the deficit round-robin at every slice input.
       Tenants with requests waiting at an input share it in proportion to
       their weights, whatever the size of their requests and however their
       eligibility comes and goes. The input takes a request in every cycle
       in which one is eligible, at any weight. A write of 0 is stored as 1.
   * - QUOTA, SHADOW_QUOTA
     - 6:0
     - 68
     - Maximum number of MSHRs, and of write-tracking entries, that the tenant
       holds in one slice, including its four reserved ones. A write below 4
       is stored as 4 and a write above 68 as 68.

The write rules apply to the shadow registers. ``WAY_MASK``, ``WEIGHT`` and
``QUOTA`` show the active values, which only an apply changes.

Shadow apply
~~~~~~~~~~~~

An apply of tenant ``t`` moves the tenant's shadow way mask, weight and quota
to the active set without a request of the tenant seeing a mix of old and new
values. It runs as follows:

#. A write of 1 to ``APPLY`` bit ``t`` sets that bit and clears
   ``APPLY_DONE`` bit ``t``. From the last cycle of the write, no L1 whose
   current tenant is ``t`` sends a new request of ``t`` into the crossbar.
   Requests of ``t`` already accepted at an SM port wait in their L1, and the
   second flit of a store already started is still sent.
#. The block waits until tenant ``t`` is idle: no request of ``t`` is in the
   crossbar or a slice or without its response, and no slice holds an MSHR,
   parked request, buffered write or outstanding write of ``t``.
#. In one cycle the shadow values are copied to the active set, which every
   slice and the crossbar use from the next cycle. ``APPLY`` bit ``t`` clears,
   ``APPLY_DONE`` bit ``t`` sets, and the L1s resume.

The apply of an idle tenant completes within eight cycles of the write. Applies
of different tenants run independently and may overlap. A write of 1 to the
bit of a tenant whose apply is in progress has no effect. The copy takes the
shadow values of its own cycle, so a shadow write that completes while the
apply is in progress is part of it. Software that needs a known set of values
writes the shadows first and waits for ``APPLY_DONE``. An apply does not
finish while the tenant's memory writes cannot complete, for example while
the AXI port withholds their write responses.

A line address ``L`` is in the system window of tenant ``t`` when
``SYS_BASE <= L <= SYS_LIMIT``, comparing 33-bit line addresses. The window is
empty when the limit is below the base, which is the reset state.

Maintenance commands
~~~~~~~~~~~~~~~~~~~~

A maintenance command acts on the L2 slices. A flush writes every dirty
selected line back to memory and invalidates it. It also writes back every dirty
tag line of the tag cache that holds a tag of a selected line, and the tag line
stays cached and clean. For SELECT 2 these are the tag lines numbered
``MAINT_BASE >> 8`` to ``MAINT_LIMIT >> 8`` (a tag line covers the line
addresses that agree above bit 7), and for SELECT 0 and 1 every dirty tag line,
because tag lines have no owner. An invalidate discards every
selected line, dirty or clean, so data written to it and not yet in memory is
lost. An invalidate leaves the tag cache unchanged. A line is selected when it is valid or has a fill in progress and:

* SELECT is 0 (every line of every tenant), or
* SELECT is 1 and the line was filled by tenant ``TENANT``, or
* SELECT is 2 and its line address ``L`` satisfies
  ``MAINT_BASE <= L <= MAINT_LIMIT`` (33-bit line addresses).

A line with a fill in progress is handled after the fill has completed and
every request waiting for it has been answered. The command completes, and
``MAINT_START`` clears and ``MAINT_DONE`` sets, when every slice has walked
all its sets, a flush's tag-line write-backs have been queued, and every
memory write that was outstanding at that point has its AXI write response.
This includes the write-backs of the command, its tag-line write-backs and
every earlier write to a selected line, such as a write-around that was
already acknowledged to its SM. A write answered SLVERR or DECERR is
recorded in ``ERR_STATUS`` and the command still completes.

Requests are served normally while a command runs, including requests of the
selected tenant or range, in the order given in `Ordering`_. Each slice walks
its 256 sets in order, one set per pick of the walk, which is one more
requester in the deficit round-robin of the slice input. While the walk has a
set to offer, it shares the slice's picks with the tenants that have requests
waiting, in proportion to ``WEIGHT`` and their weights, however their
eligibility comes and goes. The walk's length follows that share and has no
other bound. While a slice works on a set, a request of that set to a selected
line allocates no way and is served as a miss without
installing the line, so no new fill of a selected line holds the walk. A slice
leaves a set after the fills pending at its arrival have completed and at most
one walk slot per way, plus one slot for each retry when the line changed under
the slot or the owner had no write-back space. Writes to other lines of the set
leave the slot alone, but a request of any tenant can change the line the slot
works on (a tag store changes it every time). When four slots in a row find
their line changed, the requests of every tenant to that set are replayed
without effect until a slot reads the set unchanged, so a stream of tag stores
to the line cannot hold the walk there. A line that a request fills or
writes while the command runs may or may not be flushed or invalidated, depending on whether
the walk has passed its set. Software that needs a line to be written back, or
its contents dropped, stops writing it before the start. Loads of a flushed
line continue to return its data, read again from memory. L1 copies are not
affected by a command and follow the acquire rules.

A command does not finish while the memory writes it waits for cannot complete,
for example while the AXI port withholds their write responses. A reset ends a
command in progress and, like any reset, discards the cached lines.

Counters
~~~~~~~~

``HIT`` counts the loads of the tenant that hit in an L2 slice and ``MISS``
those that missed, each at the slice's commit. ``FAULT`` counts every fault
record of the tenant that reaches the fault unit, including records counted as
queue overflow. The counters are 64 bits, count up from zero after reset and
wrap. An event is counted within four cycles.

A counter is read low word first. A read of a ``_LO`` register also captures
the upper word of the same counter at that moment, and the next read of any
``_HI`` register returns that captured word, so the two reads form one
consistent 64-bit value. A ``_HI`` read without a preceding ``_LO`` read
returns the word captured last.

Fault queue
~~~~~~~~~~~

Each tenant has a queue of 32 fault records. A record that arrives when the
queue is full is dropped and counted in ``FQ_OVERFLOW`` (16 bits, saturating
at 0xFFFF). Records from the sixteen L1s are taken one per cycle in
round-robin order, and a record offered by an L1 is taken within sixteen
cycles, so one tenant's faults never hold back another tenant's. An L1 offers
the fault record no later than the faulting answer.

``FQ_STATUS`` bits 5:0 give the number of records in the queue (0 to 32).
The head record is read through three registers. Reading them does not
remove the record. A write to ``FQ_POP`` removes it and has no effect on an
empty queue. When the queue is empty, the head registers read as zero.

===============  ======  ==============================================
Register         Bits    Field
===============  ======  ==============================================
FQ_HEAD_ADDR_LO  31:0    Byte address of the faulting sector, bits 31:0
FQ_HEAD_ADDR_HI  7:0     Byte address, bits 39:32
FQ_HEAD_INFO     3:0     SM
FQ_HEAD_INFO     7       VALID, set when the queue is not empty
FQ_HEAD_INFO     13:8    Warp
FQ_HEAD_INFO     17:16   Scope of the access
FQ_HEAD_INFO     23:20   Pointer tag
FQ_HEAD_INFO     27:24   Allocation tag
FQ_HEAD_INFO     30:28   Operation (``op`` encoding)
FQ_HEAD_INFO     31      ASYNC, the access was performed in ASYNC mode
===============  ======  ==============================================

Interrupts
----------

Both interrupts are level outputs driven from flops.

``irq_fault[t]`` is high while the fault queue of tenant ``t`` holds a record.
It rises within three cycles after the L1 hands over the first record, and
falls in the last cycle of the ``FQ_POP`` write that empties the queue.

``irq_error`` is high while ``ERR_STATUS.VALID`` is set. It rises within eight
cycles of the handshake of the failing write response, and falls in the last cycle of the
clearing write.

Features not built
------------------

Every behaviour specified above is present in the RTL.
