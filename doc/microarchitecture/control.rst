Control: tenant manager and fault unit
======================================

The control block (``wbl_ctrl``) holds the configuration of the whole memory
system and everything that software reads about it. It contains two units.
The tenant manager (``wbl_tenant_mgr``) is the APB4 slave with the
configuration registers, the event counters and the write-error status. The
fault unit (``wbl_fault_unit``) takes tag-check fault records from the sixteen
L1s and keeps one queue per tenant. Software reads and pops the queues through
the tenant manager's registers. The register map and the behaviour seen by
software are given in the interface specification.

.. code-block:: text

   APB ---> wbl_tenant_mgr --- cfg_* ---------------> L1s, crossbar, slices
             |   ^      ^
             |   |      +--- hit_event, miss_event, error_valid/addr <--- slices
        read/pop |head data
             v   |
   L1 faults -> wbl_fault_unit --- fault_event ---> tenant manager counters
                              --- irq_fault[7:0]

Tenant manager
--------------

APB sequencing
~~~~~~~~~~~~~~

The slave captures the address, direction, write data and strobes in the setup
phase, so that no decode runs from the APB inputs. The transfer then passes
through a small state machine.

==========  ==================================================================
State       Action
==========  ==================================================================
IDLE        Waits for a setup phase and captures it.
ACCESS      First access cycle, ``PREADY`` low. Decodes the captured address,
            performs a write, or registers the read data and ``PSLVERR``.
FQ_READ     Fault-queue head read: holds the read request to the fault unit
            until it is taken.
FQ_DATA     Takes the head record from the fault unit, which answers exactly
            one cycle after taking the request, and selects the field.
FQ_POP      Holds the pop request to the fault unit until it is taken.
DONE        ``PREADY`` high with the registered read data and error.
==========  ==================================================================

Every transfer therefore takes one wait state, a head read at least two more
and a pop at least one more. ``PRDATA`` and ``PSLVERR`` are forced low outside the ``PREADY``
cycle.

A write merges ``PWDATA`` into the current read view of the register under
``PSTRB``, and the merged word is then applied field by field. This keeps the
strobe rule in one place. The field rules (mode value 3 ignored, weight 0
stored as 1, quota clamped to 4..68) act on the merged value. ``ERR_STATUS``
uses the raw write data under the strobes, because it is write-one-to-clear.
A write to ``FQ_OVERFLOW`` becomes a one-cycle clear pulse to the fault unit,
and a write to ``FQ_POP`` a pop request.

Configuration registers
~~~~~~~~~~~~~~~~~~~~~~~

Every configuration field is a flop that drives its ``cfg_*`` bus directly, so
a write reaches the slices and L1s in the cycle after the ACCESS cycle. The
system window is stored as 33-bit line addresses and ``TAG_BASE`` without its
six low bits. The way mask, weight and quota have a shadow flop beside the
active one. APB writes reach only the shadows, with the field rules applied
there, and an apply copies a tenant's three shadows into its active flops.

Shadow apply
~~~~~~~~~~~~

The apply sequencer (``wbl_tenant_apply``) keeps a busy flop and a two-bit
settle count per tenant. A write of 1 to an ``APPLY`` bit sets the busy flop
of an idle sequencer, and the busy flop drives ``cfg_tenant_hold`` directly.
Each L1 gates the start of a new request flit with the hold of its current
tenant (``wbl_l1_out``), never the second flit of a store.

The idle reports (``l1_tenant_idle`` from the sixteen L1s, ``slice_tenant_idle``
from the eight slices) are registered, reduced to one flag per tenant and
registered again. An L1 reports a tenant busy from the cycle a request flit is
loaded into its output register until the last response flit returns. A slice
reports it busy while a flit of the tenant is between its input and commit, or
the tenant owns an MSHR, a buffered write or a write waiting for its response.

Because the reduced flag describes the cycle two cycles earlier, it is used
only once the settle count reaches three, when it describes a cycle in which
every L1 already saw the hold. A held tenant cannot become busy again, so one
idle sample is enough. In the cycle the flag is seen the copy pulse loads the
active flops, clears the busy flop and sets the ``APPLY_DONE`` bit. An apply of
an idle tenant takes five cycles from the ACCESS cycle of the write.

Maintenance registers
~~~~~~~~~~~~~~~~~~~~~

The maintenance block (``wbl_maint_regs``) decodes the words from 0x100 and holds
the command fields, a busy flop and the done flag. A write of 1 to ``MAINT_START``
while idle sets busy and sends a one-cycle start pulse, registered, to the eight
walkers together with the command fields. Each walker answers with a one-cycle done
pulse. The pulses are registered and collected in a per-slice finished mask, and
busy clears and done sets when all eight are in. The fields go to the slices
straight from their registers, and a walker copies them at the start pulse, so a
field write during a command changes nothing in it. The walk weight goes to every
ingress arbiter directly.

Event counters
~~~~~~~~~~~~~~

There are 24 counters of 64 bits (hits, misses and faults for eight tenants).
A wide counter that takes up to eight events per cycle does not fit one cycle
at 575 MHz, so each counter is a short pipeline:

#. The event pulses are registered (64 hit, 64 miss and 8 fault bits).
#. The eight slice pulses of each tenant are summed into a 4-bit increment.
#. The increment is added to the 32-bit low word, and the carry out is
   registered.
#. The registered carry increments the 32-bit high word.

The high word thus lags the low word by one cycle after a wrap. A read of a
``_LO`` register registers the low word in the ACCESS cycle and captures the
high word of the same counter one cycle later, into a shared snapshot
register. A carry out of the low word that was read has reached the high word
by then, and a carry from a later wrap has not, so the pair is consistent.
``_HI`` reads return the snapshot.

Write-error status
~~~~~~~~~~~~~~~~~~

The error inputs of the eight slices are reduced to the lowest erroring slice,
its address and a flag for more than one error, and registered. The next stage
applies a write-one-to-clear from APB first and then the new error, so an
error that coincides with a clear is kept. ``irq_error`` is the VALID flop.

Fault unit
----------

Intake
~~~~~~

A round-robin arbiter (``wbl_rr_arb``) over the sixteen L1 fault ports grants
one valid port per cycle, and its one-hot grant is the port's ready. The
pointer moves past the granted port, so a port that keeps a record valid is
granted within sixteen cycles whatever the other ports do. The unit never
refuses a record for lack of queue space. The granted record is selected with
an AND-OR over the one-hot grant and registered. The ready outputs are held
low during reset and in the first cycle after it.

Queues
~~~~~~

In the cycle after intake, the record goes to the queue of its tenant. When
the queue holds 32 records, the record is dropped and the tenant's 16-bit
overflow count is incremented (saturating). In both cases a one-cycle
``fault_event`` pulse goes to the tenant manager's fault counter.

The eight queues share one ``wbl_ram_sp`` of 256 entries by 64 bits (the
record without its tenant field), addressed by tenant and slot, which is built
from two ``fakeram7_256x32`` macros. Eight queues of 2,048 bits each would fall
below the macro threshold and cost about 16,000 flops. The oldest record of
each queue is kept in a head register beside the RAM, and the RAM holds the
records behind it as a ring with a write pointer, a read pointer and a count.
A record entering an empty queue goes straight to the head register. Any other
record is written to the RAM, and the write always has the RAM port, so the
intake never waits.

When the head register is empty and the RAM part of the queue is not, the
queue requests a refill. A round-robin arbiter over the tenants grants one
refill in each cycle in which no record is written. The RAM is read at the
read pointer, and the record lands in the head register one cycle later. A
tenant's count covers the head, the RAM part and a record in flight between
them. ``FQ_STATUS`` reads the count, and ``irq_fault`` is registered from the
next value of the count, so it matches the count in every cycle.

Head read and pop
~~~~~~~~~~~~~~~~~

The tenant manager reads a head record with a valid/ready request carrying the
tenant. The request is taken when the tenant's head register is valid or its
queue is empty, and the record (zero for an empty queue, with a flag) is
returned exactly one cycle later. A pop is a valid/ready request under the
same condition. It clears the head register, which then asks for a refill,
and has no effect on an empty queue.

A head read or pop waits while a refill is outstanding. Refills only lose the
RAM to record writes, and while a request waits no record is popped, so at
most 256 records can be written before every queue is full and the RAM falls
idle. The bound is therefore about 260 cycles, reached only under a fault
storm. Because a pop needs a valid head, a pop and a refill landing for the
same tenant never meet, and a pop and a write in the same cycle leave the
count unchanged. A record that finds the queue full in the cycle of a pop is
still counted as overflow, which errs on the safe side.

Interface between the units
---------------------------

=====================  ======  ======================================================
Signal                 Width   Meaning
=====================  ======  ======================================================
``fq_read_valid``      1       Head read request (tenant manager to fault unit)
``fq_read_ready``      1       Request taken; data follows in the next cycle
``fq_read_tenant``     3       Tenant whose head is read
``fq_data_valid``      1       Head record valid, one cycle after the request is taken
``fq_data_empty``      1       The queue was empty; the record is zero
``fq_data_rec``        64      Head record, fault record bits 63:0
``fq_pop_valid``       1       Remove the head record of ``fq_pop_tenant``
``fq_pop_ready``       1       Pop taken (head valid or queue empty)
``fq_pop_tenant``      3       Tenant of the pop
``fq_clear``           8       Clear the overflow count of tenant ``t``
``fq_count``           8x6     Records in each queue
``fq_overflow``        8x16    Overflow count of each queue
``fault_event``        8       One pulse per record taken, by tenant
=====================  ======  ======================================================

Timing
------

Every output of ``wbl_ctrl`` comes from a flop, except the fault-port readies,
which are the arbiter's grant over the L1 valids. The longest paths are the
read-data multiplexer of the tenant manager (decode of a registered address and
a selection among about 200 fields), the 32-bit low-word add of each counter,
and the 16-input priority select of the arbiter. The quota clamp compares 7-bit
values only.

Assertions
----------

The bound checkers ``wbl_tenant_mgr_chk`` and ``wbl_fault_unit_chk`` check:

* ``PREADY`` only in an access phase and never in its first cycle,
  ``PSLVERR`` only with ``PREADY``, and every transfer done within 320 cycles.
* The manager side of APB (setup before access, address, direction and select
  stable in every access, write data and strobes stable in a write access).
* Head data exactly one cycle after a head read is taken, and head and pop
  requests held until taken.
* Mode never 3, weight never 0, quota within 4..68, ``irq_error`` equal to the
  status flop.
* Active way mask, weight and quota changing only in the cycle after the
  tenant's copy pulse, a hold falling only there, and a copy only under a
  hold.
* On every fault port: record held stable until taken, and taken within
  sixteen cycles. At most one record taken and one fault event per cycle, and
  ready only with valid.
* Queue count at most 32, equal to the head, the RAM part and a refill in
  flight added up, a refill never landing on a valid head, and ``irq_fault``
  equal to a non-empty queue.

Verification
------------

The unit testbench ``tb_ctrl`` in ``dv/ctrl`` drives ``wbl_ctrl`` through an APB
manager and sixteen fault-record sources, and checks every read against a
register model written from the interface specification. Its tests are:

==========  ==================================================================
Test        Content
==========  ==================================================================
regs        Reset value of every offset, including ``PSLVERR`` on unmapped
            offsets, then random writes with random strobes and read-back,
            with the ``cfg_*`` outputs compared after every write.
counters    Counters preset just below a low-word wrap, random hit and miss
            pulses from all slices, and 64-bit reads compared with the model.
errors      Random write-error pulses from several slices, the recorded slice
            and address, MULTIPLE, write-one-to-clear and ``irq_error``.
faults      Bursts of records into two tenants that overflow their queues,
            then traffic to all tenants with head reads under load, pops
            while records arrive, and full drains comparing every record,
            count, overflow count, fault counter and ``irq_fault``.
apply       Active registers read-only, shadow field rules, applies held by a
            single busy L1 or slice report of the tenant (and not by another
            tenant's), shadows written during the hold, a repeated apply,
            overlapping applies of several tenants, ``APPLY`` strobes and
            reserved bits, ``APPLY_DONE`` write-one-to-clear, and ``PSLVERR``
            on the unmapped words around the new registers. A monitor checks
            that no active value changes except when its hold drops.
maint       Maintenance register fields, reserved ``SELECT`` value, weight
            clamp and strobes, then commands against eight slice models with
            random completion delays. The start pulse carries the fields of
            the start, a second start while busy reaches no slice, and
            ``MAINT_START`` stays set until the last slice reports.
==========  ==================================================================
