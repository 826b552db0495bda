Crossbar
========

The crossbar connects the sixteen L1s to the eight L2 slices in both
directions. It is built from four units. The request crossbar
(``wbl_xbar_req``, 16 x 8) holds the credits of every slice channel and
arbitrates each slice input among tenants by deficit round-robin. The slice
ingress (``wbl_slice_ingress``, one per slice) keeps twelve flits per tenant
channel and picks the channel that feeds the slice pipeline. The slice egress
(``wbl_slice_egress``, one per slice) keeps outgoing response flits in
per-destination queues. The response crossbar (``wbl_xbar_rsp``, 8 x 16)
matches slices to L1 ports every cycle.

.. code-block:: text

   L1 x16 --> wbl_xbar_req --> wbl_slice_ingress --> slice pipeline
                  ^   credits <------ commit ------------+   |
                  |                                          v
   L1 x16 <-- wbl_xbar_rsp <-- wbl_slice_egress <----- reserve, push
                  |  grant ----------> ^

Both crossbars register their inputs and outputs. In the response crossbar a
flit presented in cycle *n* is in the input register in cycle *n+1*, where it
is arbitrated, and in the output register in cycle *n+2*, where the L1 sees it.
The request crossbar takes one cycle more, because its flit multiplexer has a
stage of its own: a request presented in cycle *n* is arbitrated in *n+1*,
selected in *n+2* and in the output register in *n+3*. This holds when the
request's input is already its channel's candidate (see `Output arbitration`_).
Otherwise the candidate is chosen in *n+1*, and every step after it is one cycle
later. The slice ingress registers the flit once more before it is written to
the channel buffer.

Request crossbar
----------------

Inputs
~~~~~~

Each L1 port has a two-entry input buffer. ``s_flit_ready`` is high when the
buffer has a free entry or its head is being popped. Both depend on registered
state only, and ``s_flit_ready`` is low in reset and in the first cycle after
reset. On entry the flit's slice
(``wbl_slice_of`` of its line), its tenant and its flit count are decoded into
one-hot fields. The outputs see only the offer of the input, the request to
each slice, the tenant and the flit count of the oldest entry not yet granted,
held in registers. An entry leaves the offer when it is granted and leaves the buffer
one or two cycles later, when the output's registered pop takes its flit. The
offer of the next cycle is prepared both with and without a grant of the
current one, from the buffer, the push and the pop of this cycle, and the
grant of the outputs (merged over the eight outputs) only selects between the
two. The arbitration therefore starts from flops, the late grant drives the
select of about twenty offer flops, and the entry behind a granted one can be
granted in the next cycle, so one input still sends one flit per cycle. The
offered entry requests an output when it is the first flit of a request. A
two-flit
store requests only when both flits are in the buffer, so the pair can leave
back to back. An L1 that streams two-flit stores alone therefore reaches two
thirds of a flit per cycle on its own port.

Credits
~~~~~~~

Each output keeps one credit counter (``wbl_credit_counter``, 12 after reset)
for each of its eight tenant channels. A grant takes one credit for a one-flit
request and two for a store. The slice returns credits on ``s_credit_*`` when
it commits a request (count 1 or 2), and the counter is updated in that cycle,
so a credit returned in cycle *n* can be spent in cycle *n+1*.

Output arbitration
~~~~~~~~~~~~~~~~~~

Every output arbitrates in three steps.

1. Per channel, a round-robin arbiter over the sixteen inputs picks a
   candidate among the inputs whose offer requests this output and tenant.
   Credits play no part in this choice. The pick is made one cycle ahead and
   held in a register (``candidate_reg``).
2. The channel is eligible when its candidate still requests it and has a
   credit, or two credits for a store.
3. A deficit round-robin over the eligible channels picks the tenant. Its
   candidate is granted. The grant is registered, and in the next cycle the
   granted input is popped and its flit is loaded into the output register.

The candidate of the next cycle is picked from the requests of the current
cycle twice, from the round-robin pointer as it stands and from the position
after the current candidate, and the tenant pick of the current cycle selects
one of the two. The pointer moves past a candidate when it is granted. An offer
stays until its own output grants it, so a candidate that was not granted
still requests in the next cycle. A granted candidate is picked again when no
other input of the channel requested, and its channel is eligible in the next
cycle only if that input's next offer requests it too. An input that streams
requests to one channel therefore keeps its candidate, and a channel of
several inputs moves to the next one at every grant, so both still send one
flit per cycle. A request that reaches a channel whose candidate is another
input, or none, waits one cycle for the pick.

When the candidate of a channel is a store that lacks its second credit, the
channel locks on that input. While locked, the channel keeps its candidate, so
credits that come back are kept for the store until it has two and no one-flit
request of the same channel can overtake it. Other tenants' channels at the
same output continue. A granted store holds the output in the next cycle, when
its second flit is taken from the same input without arbitration.

The deficit round-robin is charged per flit, so a store costs twice a load.
Tenants therefore share a congested output by weight, however many L1s each
tenant uses. The charge of a grant is applied to the deficit one cycle after
the grant, to keep the cost, the subtraction and the saturation out of the
arbitration path. A pick therefore sees a deficit that lacks the grant of the
previous cycle, so a tenant can overdraw by one grant. The debt is kept, and
the long-run share does not change.

Deficit round-robin
-------------------

The request crossbar outputs and the slice ingress use the same arbiter
(``wbl_drr_arb``). Each requester has a signed deficit, which is zero after
reset, and a quantum derived from its weight. A requester is eligible when it
can be granted in this cycle, and backlogged when it has a request waiting,
eligible or not.

.. list-table:: Arbiter instances
   :header-rows: 1

   * -
     - request crossbar output
     - slice ingress
   * - requesters
     - eight tenant channels
     - eight tenant channels and the maintenance walker
   * - eligible
     - the channel's candidate requests and has its credits
     - the channel is eligible for a pick or offers a walk step, or the
       walker requests
   * - backlogged
     - an input requests this output for the tenant
     - the channel holds a flit not yet picked, or its tenant's walk requests a
       step, or the walker requests
   * - enabled
     - every cycle except the one after a store's grant
     - while an entry of the pick skid is free at the start of the cycle
   * - cost
     - 8 per flit
     - 8 per pick
   * - deficit
     - 11 bits, floor -1024
     - 12 bits, floor -2048

In an enabled cycle in which a requester is eligible, the grant goes, in this
order of priority:

#. round-robin to an eligible requester in credit (deficit above zero),
#. when no requester holds the round open, the round ends, every deficit is
   refilled in the same cycle, and the grant goes round-robin to an eligible
   requester that is in credit after the refill,
#. otherwise round-robin to an eligible requester out of credit, which takes
   the cost as debt. At the slice ingress such a turn goes to a requester that
   stays within the debt limit below after the cost (a deficit of at least 24
   minus the limit before it) when one is eligible, and to any eligible
   requester only when none is.

The round-robin pointer moves past each granted requester. The arbiter
therefore grants in every enabled cycle in which a requester is eligible, at
any weight.

A requester holds the round open while it is backlogged and in credit,
whether it is eligible in that cycle or not. It stops holding the round once
it has been backlogged without being eligible for 15 cycles in a row. Each
requester counts these cycles in a 4-bit saturating counter, which is cleared
when the requester is eligible or not backlogged. A short loss of eligibility
(a cycle without a channel credit, or a bank taken by the staged flit at the
ingress) therefore does not end a round, and a long wait (a channel asleep
after a squash, or a tenant blocked toward a full slice) does not hold up the
rounds of the other requesters.

When a round ends in a cycle with an eligible requester and one quantum brings
none of the eligible requesters into credit, sixteen quanta are added at once.
These are rounds that a deficit round-robin would run before its next grant,
and every backlogged requester receives the same number of them, so the shares
stay those of the weights. A requester that is not backlogged keeps at most one
quantum of them. A refill also takes place in every enabled cycle in which no
requester holds the round, with or without a request, so an idle requester
repays its debt and then keeps at most one quantum.

.. list-table:: Deficit rules
   :header-rows: 1

   * - event
     - deficit change
   * - grant
     - minus the cost
   * - ``s_charge`` (ingress)
     - minus 8
   * - refill, deficit at or below zero after the debits already due
     - plus the quantum, or sixteen quanta when one brings no eligible
       requester into credit
   * - the same at the slice ingress, deficit below the debt limit
     - first raised to the debt limit
   * - refill, deficit above the quantum
     - set to the quantum
   * - refill, deficit above zero and at most the quantum
     - none
   * - result above the range
     - held at the largest value
   * - result below the floor
     - held at the floor

A refill classifies each deficit after the debits already due (the late grant
debit in the crossbar and ``s_charge`` at the ingress), so a requester whose
last grant has not yet been charged is refilled as the debtor it is. Only a
requester that is not backlogged, or has stopped holding the round, can be in
credit at a refill, so the credit it loses is credit it could not use.

A tenant that is granted in debt while a heavier tenant is briefly not
eligible repays that grant in later rounds. In the request crossbar every debt
is kept, so the flits that reach a slice follow the weights whatever the size
of the requests and however the channel credits come and go. At the slice
ingress a debt passes a refill only down to a limit of 2048 divided by the
largest quantum of the backlogged requesters, rounded down to a power of two
(16 to 128 quanta), registered with the quanta. Repaying the limit therefore
takes about the same number of cycles at any weights, which bounds the wait of
a light tenant granted in debt beside a heavy one (a weight-1 tenant beside a
weight-255 tenant waits at most seventeen rounds). A turn in debt goes to a
requester within the limit first, so the turns among requesters in debt follow
the weights. Over time every backlogged tenant receives its weight over the sum
of the backlogged tenants' weights, whatever the size of its requests (one or
two flits, a pick alone or a pick and a charge) and however its eligibility
comes and goes.

The quantum of a backlogged requester that has not stalled is its weight
shifted left by one amount common to all such requesters, the smallest (0 to 4)
that brings the largest of their quanta to at least 16 (two picks). With any of
their weights at 16 or more the quanta are the plain weights, and with every
weight at 1 they are 16. The quantum of any other requester is its plain
weight, so no quantum exceeds 255. The common factor keeps every share
proportional to the weights, and a stalled heavy requester does not shrink the
quanta of the others. The quanta are computed from ``cfg_weight``, the backlog
and the stall counts and registered, so a refill starts from flops. A new
weight, or a change of the backlogged set, takes effect one cycle later.

Costs are eight times the flit count, so deficits are kept in eighths of a
flit, and a round gives a tenant one eighth of its quantum in flits. The
deficits after a refill, after sixteen refills and without one are computed
from the registers and the charge with the debits already due subtracted, and
the decisions only select among them. The four round-robin picks (among
eligible requesters in credit, among those in credit after a refill, among
those clear of the debt limit, and among all eligible requesters) are made at
once from the same pointer, and whether any requester of each set is eligible
only selects one of them. In the crossbar the third set holds every requester.
The arbiter reports which requesters are in credit on ``credit``, which the
slice ingress uses for whole-line stores.

Slice ingress
-------------

Buffer
~~~~~~

Each tenant channel has twelve flit positions (``WBL_CHANNEL_FLITS``). A
position is kept as an index 0 to 11 with a lap bit above it, which is the 5-bit
slot carried on ``m_pick_slot`` and ``s_squash_slot``. Even positions are in
bank 0 and odd positions in bank 1, so the two flits of a store are always in
different banks and are read together. Each bank is a ``wbl_ram_sp`` of 48
words by 651 bits (six rows per channel), 62,496 bits per slice in all.

A flit that arrives on ``s_flit`` is first held for one cycle in an input
register, and everything below refers to the flit in that register. A 10-bit flag set per
channel records which positions start a two-flit request, so the pick knows
the request length without reading the RAM.

.. list-table:: Per-channel pointers
   :header-rows: 1

   * - register
     - meaning
   * - ``alloc_reg``
     - position of the next arriving flit
   * - ``visible_reg``
     - first position not yet written to the RAM
   * - ``read_reg``
     - next position to pick
   * - ``commit_reg``
     - oldest position not yet committed
   * - ``asleep_reg``
     - channel squashed and not yet woken

Writes and bank conflicts
~~~~~~~~~~~~~~~~~~~~~~~~~

A pick read has the first claim on the banks. An arriving flit is written to
its bank in the cycle it arrives when the bank is free. Otherwise it is placed
in a one-flit staging register and written later. The staged flit is written
in the next cycle unless a pick needs its bank, and it can be held back in
this way for one cycle only. A pick may hold it back only when the flit
arriving in the same cycle belongs to another channel and finds its own bank
free, so an arriving flit always has a place. In the cycle after a hold-back
the staged flit is written first and picks that need its bank wait. A flit
becomes readable when it is written, and a channel's flits are written in
arrival order.

Pick
~~~~

A channel is eligible for a pick when it is awake, has a readable request (two
readable flits for a store) and its bank is not taken by the staged flit. A
whole-line store reads both banks, so it waits until no flit is staged. Reads of
single flits in every cycle would keep the stage occupied for good, so while a
tenant in credit has a readable store at the head of its channel, the other
channels are not eligible and the stage drains, normally in one or two cycles.
That choice is registered, so it applies from the cycle after the store is
found, less a channel picked in that cycle, and keeps the deficits off the
arbiter's requests. The store's tenant then takes its pick in turn with any
other tenant in the same state. The deficit round-robin chooses among eligible
channels whenever one of the two entries of the pick skid is free at the start
of the cycle, and each pick is charged to its tenant. Each channel's two bank
addresses and the banks it would read are formed from its registers ahead of the
grant, which then only selects them. The RAM read is issued in the same cycle
and the pick is offered on ``m_pick_*`` from the next cycle. Both bank outputs
are copied into the entry in that cycle, because a later write to the bank would
disturb the RAM output, and the entry offers its copy while it waits. The skid
offers its entries in pick order, and ``m_pick_ready`` changes only the skid
control. Charges on ``s_charge`` are registered and reach the deficits one cycle
after their slot.

Eligibility needs no subtraction of positions. Each channel keeps its read
position and, in a second register, the position one flit ahead of it. The channel
has a readable flit when its visible position differs from the read position, and a
readable pair when it also differs from the position ahead. Both registers are
loaded together at a pick and at a squash, and ``wbl_slice_ingress_chk`` asserts at
every pick that they are one flit apart.

.. list-table:: Pick payload
   :header-rows: 1

   * - field
     - content
   * - ``m_pick_hdr``
     - bits 650:576 of the first flit
   * - ``m_pick_be``
     - two-flit store: both halves. One flit: its enables at the half given by
       its ``half`` bit, zeros in the other half
   * - ``m_pick_data[511:0]``
     - data of the first flit (an atomic's operands stay here)
   * - ``m_pick_data[1023:512]``
     - data of the second flit, or of the only flit again
   * - ``m_pick_slot``
     - position of the first flit
   * - ``m_pick_flits``
     - 1 or 2

Commit, squash and wake
~~~~~~~~~~~~~~~~~~~~~~~

A commit frees its flits and returns the credits to the crossbar on
``m_credit_*`` one cycle later. A squash sets the channel's read pointer to
``s_squash_slot`` and puts the channel to sleep, unless ``s_wake`` of the same
tenant is high in the same cycle. The skid and the arbiter see the squash one
cycle late, from ``squash_valid_reg``. A pick of the squashed tenant offered in
the squash cycle stays offered and can be taken, and the slice kills it one cycle
later. Every read of the squashed tenant still in the skid in the next cycle,
including one picked in the squash cycle from the old read position, is removed
then without a handshake (``m_pick_valid`` falls). Walk steps and maintenance
picks are never removed. Removed picks stay charged to their tenant. A sleeping
channel is woken by ``s_wake``. Sleep and squash affect only their own channel.

Slice egress
------------

Buffer and queues
~~~~~~~~~~~~~~~~~

The egress keeps 32 response flits in two banks of ``wbl_ram_sp`` (16 words by
554 bits each). An entry is named by its row and bank. Each of the sixteen
destinations has a linked-list queue (head, tail and count registers, and one
link register per entry), and each bank has a free-row bit map. Sixteen lines
cover the hit loop of one tenant (about ten flits from reserve to release at
one flit per cycle) with room for allocator waits.

Space
~~~~~

Space is counted in flits per tenant. Each tenant owns a minimum of two flits
and the other sixteen are shared. A tenant's use of the shared pool is limited
by its cap (see below), so one tenant can hold at most two flits plus its cap.
``space_ok[t]`` is registered and is high when tenant *t* can reserve two more
flits from its own minimum and from the shared pool within its cap, and the
pending write queue (below) holds at most three flits. The second condition
bounds the queue, and it can hold a reservation back for a few cycles while
writes catch up. A reserve is counted at once. A flit is released when it is
read out, and ``m_space_freed[t]`` pulses in the next cycle for each released
flit of tenant *t*.

The reservation comes late in the cycle from the commit decision of the slice.
The next value of every flag is therefore formed from registers for each case
(no reserve, a reserve of one or two flits by the tenant itself, a reserve by
another tenant that takes zero, one or two shared flits), and the reservation
only selects among them.

The cap keeps a tenant whose responses cannot leave from starving the others.
While one tenant holds everything it may, every other tenant *j* must keep the
flits that its weight share needs over a release loop of 16 cycles, which is
``ceil(16 * w_j / W)`` flits with ``w_j`` its weight and ``W`` the sum of the
eight weights. Two of those are its own minimum. The cap of tenant *t* is
therefore the sixteen shared flits less the sum over the other tenants of
``max(0, ceil(16 * w_j / W) - 2)``, and zero if that sum exceeds sixteen.
It is computed without a divide, by counting the multiples ``n * W``
(``n`` = 2 to 15) below ``16 * w_j``, in three register stages from
``cfg_weight``. The weights change only at an apply, so the three cycles of
delay are not visible. With the reset weights (sixteen for every tenant) every
need is two flits and the cap is the whole pool. A cap lowered while a tenant
holds more than it allows only stops that tenant's new reservations.

Writes
~~~~~~

Pushed flits are written in arrival order, oldest first, to whichever bank the
read of this cycle leaves free, at the lowest free row. When no read is
made both flits of a line can be written in one cycle. Flits that find no bank
wait in an eight-flit pending queue and are written in later cycles ahead of
newer pushes. Two registered masks keep reads off a bank that pending writes
need: a bank is masked when the queue holds five or more flits and the bank has
a free row, or when the queue is not empty and only that bank has a free row.
A destination whose head entry is in a masked bank shows as empty on
``m_nonempty``. The queue bound rests on the slice pushing a response within a
few cycles of its reserve. It is checked by assertion, and the queue never held
more than seven flits in the response tests.

Reads
~~~~~

A grant in cycle *n* pops the head of the destination queue at once, so
``m_nonempty`` in cycle *n+1* accounts for it. The entry is read in cycle
*n+1*, its row and space are released at the end of that cycle, and the flit
is on ``m_flit`` in cycle *n+2*, straight from the bank output.

Beside ``m_nonempty`` the egress drives ``m_multiple``, which is set for a
destination whose queue holds two or more flits. Both flags come from the
queue counts, and neither looks at the grant of the current cycle.

The response crossbar registers its grant, so a grant in cycle *n* was decided
from the flags of cycle *n-1*. The queue may have been popped by the grant of
cycle *n-1* in between, so the crossbar grants the same queue in two cycles in
a row only when ``m_multiple`` was set for it in cycle *n-1*. The bank mask may
also have changed. A read from a bank that was masked in the meantime is made
anyway and only delays the pending writes by one cycle, because the mask is set
again before the next decision.

Response crossbar
-----------------

The allocator is one iteration of iSLIP with a spare match. In the iteration
every destination offers itself to one requesting slice by round-robin, and
every slice accepts one offer by round-robin. A pointer moves past its choice
only when the offer is accepted, which keeps the arbiters desynchronized. Beside
it, and from the same requests, a spare match is made with fixed priority from
the highest slice and destination index. A spare pair is used when the
iteration left both its slice and its destination unmatched. The spare adds
matches without a second iteration in series. Slices with few queued
destinations collide on them, and with one iteration alone a slice that
offered a full line every other cycle delivered 0.851 flit per cycle. The
spare raises this to 0.884. Two full iterations reached 0.980, at about twice
the logic depth of one, and were not kept.

The match is made from ``s_egress_nonempty`` and registered, and the registers
drive ``m_egress_grant_valid`` and ``m_egress_grant_dst`` in the next cycle. A
slice is matched in the iteration exactly when some destination offers to it,
so its match valid is taken from the offers and does not wait for the accept.
Only the spare pair waits for the accepts of every slice, to see whether its
destination is still free. A queue matched in one cycle may hold its last flit,
and that flit is already on its way when the next match is made. The pair
therefore requests again in the next cycle only when the egress flags a second
flit in the queue (``s_egress_multiple``), and it then takes part in the
iteration like any other request. A slice with a backlog for one destination
alone sends it one flit per cycle, and the pointers still move past a pair
after every accepted match, so a pair keeps its destination only while no other
slice asks for it. Each slice keeps the destination of its grant for two
cycles. The flit that arrives then is registered with that destination,
switched to the destination's output register in the next cycle and presented
to the L1 with ``m_flit_valid``. No
two slices are granted the same destination in a cycle, so the switch never
has a collision, and a busy destination never holds up a flit to another one.

Timing
------

The units were synthesized for 575 MHz with the ASAP7 WC libraries and timed
before placement (``make -C syn synth DESIGN=<unit> NUM_CORES=2``). Port paths
carry an input and an output delay of 30 percent of the period each, which is
pessimistic for the inputs of these units, because every one of them is driven
by a flop of the neighbouring unit.

Three cuts were made after the first synthesis. The head fields of every input
buffer are registered. The deficit charge of the request crossbar is applied
one cycle after the grant. Both arbiters refill from registered quanta.

.. list-table:: Worst slack at WC before placement (ps)
   :header-rows: 1

   * - unit
     - group
     - before
     - after
     - worst path after
   * - ``wbl_slice_ingress``
     - ``in2reg``
     - -124.3
     - -59.9
     - ``s_flit`` tenant through the staging hold-back, the pick and the
       address multiplexer to the RAM address, depth 27
   * - ``wbl_slice_ingress``
     - ``reg2reg``
     - +308
     - +349.2
     - deficit weight register to the RAM address, depth 26
   * - ``wbl_xbar_req_output``
     - ``in2out``
     - -607.6
     - -573.5
     - ``s_request`` to ``m_pop``, depth 25
   * - ``wbl_xbar_req_output``
     - ``in2reg``
     - -219
     - -193.0
     - ``s_request`` to the output flit register, depth 27
   * - ``wbl_xbar_req_output``
     - ``reg2out``
     - not reported
     - -150.7
     - lock register to ``m_pop``, depth 26
   * - ``wbl_xbar_req_output``
     - ``reg2reg``
     - not reported
     - +229.8
     - lock register to the output flit register, depth 28
   * - ``wbl_xbar_req``
     - ``reg2reg``
     - -578
     - -310.3
     - head request of an input through the channel round-robin, the credit
       check, the tenant pick, the buffered pop and the merge of the eight
       outputs' pops into the input's next head, depth 42
   * - ``wbl_xbar_req``
     - ``in2reg``
     - -345
     - +739.7
     - ``s_credit_tenant`` to a credit counter, depth 11

The remaining ingress path starts at the tenant field of the arriving flit. It
decides whether a pick may hold back the staged flit, which must be known
before the pick. Leaving the tenant out of that decision, so that a pick holds
back the staged flit only when no flit arrives, moved the worst path to
``s_squash_valid`` at -97.6 ps and broke the 48:16 share of ``xbar_drr_3to1``
(0.500), so it was not kept. The stand-alone ``wbl_xbar_req_output`` paths are the arbitration itself, from the
head requests through the channel round-robin, the credit check and the tenant
pick, with 522 ps of input delay in front of them. Inside ``wbl_xbar_req``
they start from the input head registers instead. There the pick is ready
after about 1.2 ns, and the rest of the path is the pop, whose buffer tree is
shared with the select lines of the 651-bit flit selection, and the merge of
the eight outputs' pops.

Two more stages were then added. The request crossbar registers its grant and
selects the 651-bit flit in the next cycle, and its inputs take the registered
pop, so no output port depends combinationally on an input port. The slice
ingress registers the arriving flit. Each stage adds one cycle to the credit
loop of a channel, which ``req_rate`` now measures at twelve cycles, so the
channel buffers and the credits were raised from ten to twelve flits
(``WBL_CHANNEL_FLITS``) to keep one flit per cycle per channel.

With the arriving flit registered, the worst ingress path started at
``s_squash_valid`` (-146.3 ps), which the commit stage of the slice drives from
its squash decision. The squash now reaches the eligibility and the arbiter
through a register (see `Commit, squash and wake`_), and the unit has +157.0 ps
of slack, from ``m_pick_ready`` to the enable of a buffer RAM.

The response allocator ran from the egress count registers through two
round-robin selections and the spare merge to the egress queue pointers, the
read entry register and ``m_nonempty`` of the next cycle, which is a path from
``s_egress_nonempty`` to ``m_egress_grant_dst`` inside the crossbar. The match
is now registered there (see `Response crossbar`_), which adds one cycle to
every response.

With the registered offer of the inputs, the worst request crossbar path ran
from the offer of one input through an output's channel round-robin, credit
check and tenant pick, the merge of the outputs' grants and the case select of
another input's offer. Two cuts shorten it without a new stage. Each input
registers its request per slice, so an output reads its requests without the
slice compare. The deficit arbiter makes its three picks at once (see
`Deficit round-robin`_), and the decision of the round only selects one. Its
pointer is kept inside ``wbl_drr_arb`` in place of a ``wbl_rr_arb`` instance. After
these changes ``wbl_xbar_rsp`` meets the clock with +157.2 ps and
``wbl_xbar_req`` fails by 55.8 ps (Implementation, Registered offer and
response match).

The channel candidate is now picked a cycle ahead and registered (see `Output
arbitration`_). The arbitration then starts from the candidate register and
the offer of that one input, and the channel round-robin, the store lock and
the pointer run beside it from registers. The unit was synthesized alone before
and after this change on the same tree (``make -C syn synth
DESIGN=wbl_xbar_req NUM_CORES=2``).

.. list-table:: ``wbl_xbar_req`` with the registered candidate
   :header-rows: 1

   * - run
     - cells
     - worst slack (ps)
     - worst register path
   * - before
     - 220,464
     - -42.2 (20 endpoints)
     - ``lock_reg`` of an output through the channel round-robin, the credit
       check, the tenant pick and the merge of the eight outputs' grants to the
       request register of an input, depth 36
   * - registered candidate
     - 224,041
     - +175.3
     - +250.2 from the request register of one input through the candidate
       check, the tenant pick (to 894 ps) and the merge of the grants (to
       1,251 ps) to the request register of another input, depth 31

The worst path of the unit after the change is the port path from the
registered pop to ``s_flit_ready`` (+175.3 ps), which the change did not touch.
``xbar/req_rate`` still measures one flit per cycle over a twelve-cycle credit
loop, and ``xbar/store_lock`` a longest wait of 22 cycles. At the top level the
cycle of the pick shows. Against a build of the tree before the change,
``top/fig_l2_hit`` gives 30 cycles (29 before) and ``top/fig_hit_bw_1tenant``
93.5 percent (94.2 before), both within their targets.

Verification
------------

The unit testbench (``dv/xbar/tb_xbar.sv``) instantiates the request crossbar
with eight ingress units and the response crossbar with eight egress units.
Sixteen L1 models send requests with a serial number in their data, slice
models take picks, commit them after a set delay, squash and wake channels and
charge cycles, and egress models reserve, push and count deliveries. The
scoreboard checks every pick against the flits sent (header, line-positioned
byte enables and data), every pick against the arrival order of its channel
including replays after a squash, every commit against the send order of its
source, slice and tenant, and every response flit against the send order of
its slice and destination. At the end it checks that every request was
committed once, every response delivered, and every credit counter is back at
twelve. Bound checkers assert credit bounds, flit conservation through the request
crossbar, store pairs, bank port use, staging and pending queue limits, pick
handshakes, reserve and push accounting and the two-cycle egress timing.

.. list-table:: Tests (``dv/xbar/tests.txt``)
   :header-rows: 1

   * - test
     - what it does
     - pass rule
   * - ``req_random``
     - random mixed requests to all slices, random ready, squashes, wakes and
       commit delays, random response traffic
     - scoreboard clean
   * - ``req_rate``
     - one tenant on all sixteen L1s, loads to one slice, commit five cycles
       after the pick (twelve-cycle credit loop)
     - at least 0.99 flit per cycle
   * - ``req_blocked``
     - two tenants to one slice, tenant 0 never commits
     - tenant 1 at least 0.99 flit per cycle
   * - ``xbar_drr_equal``, ``xbar_drr_3to1``
     - tenant 0 on twelve L1s, tenant 1 on four, weights 16:16 and 48:16
     - output share within 5 percent (relative) of the weight share
   * - ``ingress_drr``
     - four tenants, weights 8:16:24:16, pipeline ready 60 percent
     - pick share within 5 percent
   * - ``ingress_drr_charge``
     - as above, ready except for charges of tenant 2 in 20 percent of cycles
     - share of picks and charges within 5 percent, tenant 2 below zero
   * - ``store_starve``
     - one L1 sends two-flit stores, fifteen send loads on the same channel,
       one pick every other cycle
     - at least 20 stores, none waits more than 150 cycles
   * - ``store_lock``
     - a store reaches its channel without two credits, then fourteen L1s
       above the pointer offer one load each while a credit returns every 12
       cycles
     - the store waits at most four credit returns (48 cycles)
   * - ``rsp_rate``
     - every slice offers a full line every other cycle (one flit per cycle)
       to random destinations and tenants, retried until space is free
     - at least 0.85 flit per cycle per slice
   * - ``rsp_saturate``
     - every slice reserves one or two flits whenever its random tenant has
       space
     - at least 0.85 flit per cycle per slice
   * - ``rsp_pair``
     - every slice offers a full line every other cycle, all to one L1 of its
       own (slice *s* to L1 2\ *s*)
     - every slice at least 0.98 flit per cycle
   * - ``egress_share``
     - directed reserves on one slice
     - 18 flits for one tenant, minimum shares kept, space restored
   * - ``reset_mid``
     - reset under random traffic, a flit presented in the first cycle after
     - flit committed, credits at ten, scoreboard clean
   * - ``drr_first_refill``
     - the maintenance walker of one ingress, weight 1, requests alone from
       the first cycle after reset
     - granted in that cycle and in every later one, 64 grants in 64 cycles
   * - ``drr_alternate``
     - tenants 0 and 1 of weight 16 keep loads queued for slice 0 for 2,000
       cycles
     - at most 37.5% of the picks repeat the tenant before them (0.250 with
       the round-robin, 0.499 with quanta taken in turn)

.. list-table:: Measured (seed 1)
   :header-rows: 1

   * - figure
     - value
   * - one channel through crossbar and ingress, twelve-cycle credit loop
     - 1.000 flit per cycle
   * - tenant beside a blocked tenant
     - 1.000 flit per cycle
   * - output share of tenant 0, weights 16:16 / 48:16
     - 0.500 / 0.750
   * - ingress share, weights 8:16:24:16
     - 0.125, 0.250, 0.374, 0.250
   * - ingress share with charges, weights 8:16:24:16
     - 0.125, 0.250, 0.375, 0.250 (tenant 2 down to -56, seven picks of debt)
   * - two-flit store among fifteen loaders
     - 125 stores in 4000 cycles, longest wait 32 cycles
   * - starved store behind fourteen loads, a credit every 12 cycles
     - longest wait 22 cycles
   * - response side, a line every other cycle per slice, all sixteen
       destinations busy
     - 0.890 flit per cycle per slice
   * - response side, saturated
     - 0.898 flit per cycle per slice
   * - response side, a line every other cycle from each slice to one L1
     - 1.000 flit per cycle for every slice
   * - largest pending write queue in the egress
     - 7 of 8 flits

Limitations
-----------

The lock of a starved store is not exercised by ``store_starve``. There the
channel arbiter already stays on the store, because its pointer moves only on
a grant and no new requester appears ahead of it. ``store_lock`` exercises it,
and with the lock removed on a copy of the RTL its store waited 190 cycles. The bound on the egress pending queue is shown by assertion
and test, not proven. The timing figures are taken before placement, and the
ingress and the stand-alone request output still fail at the port paths given
under `Timing`_.
