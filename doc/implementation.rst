Implementation
==============

Warbler-L2 is implemented on ASAP7 with the OpenROAD flow scripts, one unit at a
time. The whole block is far beyond the size that the flow can place and route
in one run, so every unit is taken through the same flow from one configuration
(``syn/config.mk``) and one constraint file (``syn/constraints.sdc``). The unit
is chosen by its module name. Synthesis and timing before placement take from
one to 25 minutes per unit and give the figures that the RTL is checked
against. Placement and routing are run outside the regression.

Running the flow
----------------

The flow expects the OpenROAD flow scripts in ``$FLOW_HOME`` (``/opt/orfs/flow``
when the variable is not set). Every output is written below ``build/syn/``.

.. code-block:: sh

   make -C syn synth DESIGN=wbl_xbar_rsp
   make -C syn pnr   DESIGN=wbl_slice_ingress NUM_CORES=3

===================  ===========================================================
Target               Action
===================  ===========================================================
``synth``            Array list, Yosys synthesis of ``DESIGN``, timing report
``synth-arrays``     The list of register arrays over 4,096 bits alone
``synth-timing``     The timing report alone, on an existing netlist
``synth-abstract``   Abstract LEF view of ``DESIGN`` (see `Whole design`_)
``whole``            Every block of ``wbl_top``, then the top over their
                     abstracts, then the table of the whole design
``pnr``              The stock flow through detailed route and the final
                     report (``finish`` target), see `Layout`_
``clean-design``     Removes the build folders of ``DESIGN``
===================  ===========================================================

``make synth`` at the top of the repository runs ``whole`` when ``DESIGN`` is
not given, and ``synth`` of ``DESIGN`` otherwise.

``DESIGN`` (or ``DESIGN_NAME``) is any module of the RTL. ``NUM_CORES`` defaults
to 3 and ``BUILD_DIR`` to ``build/syn``. The flow folders follow the usual
layout, for example ``build/syn/reports/asap7/wbl_xbar_rsp/base/``.

After synthesis, ``syn/timing.tcl`` loads the netlist into OpenROAD with both
corners and writes two files to the reports folder:

* ``wbl_timing_summary.txt`` gives the cell count, the number of macros, the
  worst negative slack, total negative slack and failing endpoints for setup at
  WC, and the worst path of each group (``reg2reg``, ``in2reg``, ``reg2out``,
  ``in2out``) with its start point, end point and logic depth.
* ``wbl_timing.rpt`` lists the ten worst endpoints of each group, the full worst
  path of each group at WC and the hold endpoints at BC.

Logic depth is the number of cells between the launching flop (or input port)
and the capturing pin, buffers included. The timing is taken before placement,
with ideal clocks and no wire load, so it is optimistic by the wire delay and
the buffering that placement adds, and a unit needs a margin here to close
after placement.

Whole design
------------

The whole design is synthesized and timed hierarchically by ``make synth``
without ``DESIGN``. Each distinct module that ``wbl_top`` instantiates
(``wbl_slice``, ``wbl_l1``, ``wbl_xbar_req``, ``wbl_xbar_rsp``, ``wbl_ctrl`` and
``wbl_probe_router``, listed once as ``WBL_BLOCKS`` in ``syn/config.mk``) is run
once through the stock flow synthesis with the project's one configuration and
constraint file, exactly as ``make -C syn synth DESIGN=<module>`` runs it, and
gets its own timing report with the 30 percent port budgets. ``syn/abstract.tcl``
then writes an abstract LEF view of the module, whose only use is to give
OpenROAD a master with the module's pins. Its size is the module's cell area at
50 percent utilization, and its pins are not placed for routing. ``wbl_top`` is
synthesized last with those modules as black boxes (``SYNTH_BLACKBOXES``), and
its timing report covers the top's own logic and ports. The blocks have no
timing model at the top, so a path between two blocks is timed only as the
output budget of one and the input budget of the other. Timing models from
``write_timing_model`` were tried and dropped, because the one of ``wbl_slice``
had not finished after 15 minutes.

``syn/whole.tcl`` writes ``wbl_whole.txt`` to the reports folder of
``wbl_top``. It has one row per module with its instance count under the top,
its cells (macros included), macros, worst setup slack at WC and failing
endpoints, and a total row. The totals are each module's figure times its
instance count, and the total slack is the worst of all rows. The blocks run
one after another, because ``wbl_slice`` alone needs about 10 GB.

Each block is timed once for all of its instances. The sixteen L1s and the
eight slices take their index from a constant port, which the block run does
not propagate, so the figures are those of the generic block.

``make synth`` was last run whole and uninterrupted on a copy of main at
commit 4bf5ff5, with ``NUM_CORES=3`` on a shared machine. It took 8,788 s
(2 h 26 min), of which ``wbl_slice`` took about 80 minutes. Its table:

.. list-table::
   :header-rows: 1
   :widths: 22 10 10 8 12 12

   * - Module
     - Instances
     - Cells
     - Macros
     - Slack (ps)
     - Failing endpoints
   * - ``wbl_slice``
     - 8
     - 561,926
     - 168
     - -745.8
     - 10,025
   * - ``wbl_l1``
     - 16
     - 165,194
     - 42
     - +41.8
     - 0
   * - ``wbl_xbar_req``
     - 1
     - 221,151
     - 0
     - -55.8
     - 113
   * - ``wbl_xbar_rsp``
     - 1
     - 96,435
     - 0
     - +157.2
     - 0
   * - ``wbl_ctrl``
     - 1
     - 26,690
     - 2
     - +202.3
     - 0
   * - ``wbl_probe_router``
     - 1
     - 7,239
     - 0
     - +171.8
     - 0

The top itself has 4 cells, no register and no constrained path. The whole
design totals 7,490,031 cells and 2,018 macros, and its worst setup slack is
that of ``wbl_slice``, from the MSHR fill buffer number (``fb_id_reg``) through
the drain offer into the deficit state of the ingress. The 520-pin fill buffer
enable of the run before (commit b6d62be, -16,325.9 ps on that one net) is gone
since the register file wrapper ties the mask high where a column lies inside
one write group, so the enable drives one pin per macro (see `MSHR fill
buffers`_). The L1 lost 56,504 cells with its request queue in a register file.

The first run of ``wbl_top`` failed when the flow loaded its netlist, because Yosys writes the black-box instances with their parameters
and the Verilog reader of OpenROAD refuses them (STA-0171), so
``syn/strip_params.py`` removes those parameter lists.

In the run at 4bf5ff5 the slice failed on 10,025 endpoints. The worst path
(-745.8 ps, 52 levels) starts at the MSHR fill buffer number and ends in the
deficit state of the ingress arbiter. The fetch hold registers of the tag cache
fail by 705.9 ps from ``u_front/s1_hdr``, and ``miss_event`` by 103.5 ps from
``u_front/s4_mid``. The crossbar grant into the egress now meets timing
(+9.1 ps). These figures are from ``wbl_timing.rpt`` and
``wbl_timing_summary.txt`` of that run.

The failing endpoints of ``wbl_slice`` in the run at b6d62be, apart from the
fill buffer pins, fall into the groups below, read from every failing path of the block
(``find_timing_paths`` with one path per endpoint, 12,482 paths). The slack is
the worst of the group.

.. list-table::
   :header-rows: 1
   :widths: 34 34 12 20

   * - From
     - To
     - Slack (ps)
     - Endpoints
   * - ``u_pipeline.u_mshr/valid_reg``, through the drain offer
       (``d_valid``) into the pick ready of the pipeline front
     - ``u_ingress``: DRR state, RAM address and data, stage and pick
       registers
     - -1,126.7
     - about 2,300
   * - ``u_pipeline.u_front/s1_hdr``, through the tag-cache lookup
     - ``u_mem.u_tag_cache``: fetch hold registers, op queue
     - -700.5
     - about 1,000
   * - ``s_egress_grant_dst`` (input, 70 percent budget on the crossbar side)
     - ``u_egress``: link, head and queued counts
     - -686.5
     - 336
   * - ``u_mem.u_axi_mgr/out0_slot_reg``, through the MSHR
     - ``u_mem.u_axi_mgr/offer_req_reg`` and its flags
     - -572.9
     - about 80
   * - ``u_pipeline.u_mshr`` state
     - ``u_sys`` walk, ``u_probe`` counts, ``u_commit`` wake, ``u_maint``
     - -472.4
     - about 200
   * - ``u_pipeline.u_front/s4_mid``
     - ``miss_event`` (output)
     - -71.5
     - 8

These were not fixed in the same run. Since then the response crossbar drives
its grant from registers (so the egress gets its grant early in the cycle),
the MSHR drain offer's data flag comes from its own encoder, and the fill buffer
mask is tied, but the slice has not been
synthesized whole again, so these figures stand as the last measured ones.

Configuration
-------------

The settings in ``syn/config.mk`` and their reasons:

==========================  =====================================================
Setting                     Value and reason
==========================  =====================================================
``DESIGN_NAME``             ``$(DESIGN)``, default ``wbl_xbar_req``
``VERILOG_FILES``           Expanded from the area file lists (``rtl/lib/lib.f``
                            plus the unit's own list, or ``rtl/wbl.f`` for the
                            slice and the top), so that a unit is read
                            without the RTL of other areas
``VERILOG_INCLUDE_DIRS``    ``rtl/include`` and the ``+incdir+`` entries of the
                            lists
``VERILOG_DEFINES``         ``-D WBL_ASAP7_MACROS``, so that ``wbl_ram_sp``
                            instantiates the fakeram macros
``SYNTH_HDL_FRONTEND``      ``slang``
``SYNTH_SLANG_ARGS``        ``--no-implicit-memories``
``SYNTH_ARGS``              ``-noabc``
``SYNTH_HIERARCHICAL``      1 for ``wbl_xbar_req``, ``wbl_l1`` and
                            ``wbl_slice``, 0 otherwise
``SYNTH_BLACKBOXES``        ``WBL_BLOCKS`` for ``wbl_top``, empty otherwise
``ADDER_MAP_FILE``          Empty
``ADDITIONAL_LEFS``         The unit's ``fakeram7_*`` views from the platform,
                            or for ``wbl_top`` the abstract views of its blocks
``ADDITIONAL_LIBS``         The matching Liberty files from the platform, none
                            for ``wbl_top``
``CORNER``, ``CORNERS``     ``WC``, and ``WC BC``
``WC_LIB_FILES``            Platform WC cells and ``ADDITIONAL_LIBS``
``BC_LIB_FILES``            Platform BC cells and ``ADDITIONAL_LIBS``
``MACRO_PLACE_HALO``        ``2 2``, or ``WBL_HALO_<unit>`` (``6 6`` for
                            ``wbl_l1_out``)
``GDS_ALLOW_EMPTY``         ``fake.*``
``CORE_UTILIZATION``        40 percent, overridable on the command line. A
                            unit whose pins do not fit around a core of that
                            size has its own value in ``WBL_UTILIZATION_<unit>``
                            (10 percent for ``wbl_probe_router``, 25 for
                            ``wbl_l1_out``, 11 for ``wbl_l1_pipe``)
``PRE_CTS_TCL``             ``syn/pre_cts.tcl`` (see `Reset`_)
``POST_FINAL_REPORT_TCL``   ``syn/signoff.tcl``, which writes the routed nets
                            and the worst and total negative setup and hold
                            slack of each corner after extraction (see
                            `Layout`_)
==========================  =====================================================

The macro views are used where they lie in ``$FLOW_HOME/platforms/asap7``. The
flow reads every cell of ``ADDITIONAL_LIBS`` as a black box, so the simulation
models in ``rtl/lib/asap7`` are never synthesized. The macros of a unit are
listed in ``WBL_MACROS_<unit>``:

======================  ===================================================
Unit                    Macros
======================  ===================================================
``wbl_slice_ingress``   ``fakeram7_64x256``
``wbl_l1``              ``fakeram7_256x256``, ``fakeram7_256x32``,
                        ``fakeram7_64x256``, ``fakeregfile_64x64``
``wbl_l1_data``         ``fakeram7_256x256``
``wbl_l1_tags``         ``fakeram7_256x32``
``wbl_l1_miss``         ``fakeram7_64x256``
``wbl_l1_out``          ``fakeregfile_64x64``
``wbl_l1_queue``        ``fakeregfile_64x64``
``wbl_l2_mshr``         ``fakeregfile_64x64``, ``fakeregfile_128x64``
``wbl_ctrl``            ``fakeram7_256x32``
``wbl_fault_unit``      ``fakeram7_256x32``
Other listed units      None
Units not listed        All four macros that ``wbl_ram_sp`` can choose
======================  ===================================================

Without ``--no-implicit-memories`` the slang front end turns every unpacked
array into a memory, and the flow refuses any memory over 4,096 bits, including
pipeline arrays such as the flit registers of ``wbl_xbar_rsp``. Every RAM of the
design goes through ``wbl_ram_sp``, so every other array is meant to be
registers, and the option makes it so.

``-noabc`` skips the generic ABC pass inside Yosys ``synth``, and the empty
``ADDER_MAP_FILE`` keeps adders off the platform's full-adder cells, so that the
flow's own ABC pass maps all the logic for delay against the WC Liberty files
and the clock period. The largest units are synthesized hierarchically, because
ABC on the flat netlists of ``wbl_xbar_req`` and ``wbl_l1`` ran past 25
minutes. Each module instance above the flow's size threshold is then mapped on
its own, and the netlist is flattened when OpenROAD links it.

Constraints
-----------

``syn/constraints.sdc`` serves every unit, because every unit has ``clk`` and
``rst_n`` and times its ports in the same way. Only the maximum port delays
differ between units, and they are listed by module name in the file.

======================  ==============================================  ==================
Constraint              Value                                           Ports
======================  ==============================================  ==================
Clock ``clk``           1739 ps (575 MHz)                               ``clk``
Input delay, max        522 ps (30 percent), or 1217 ps (70 percent)    all but ``clk``
                        on a registered end
Input delay, min        20 ps                                           all but ``clk``
Output delay, max       522 ps, or 1217 ps on a registered end          all outputs
Output delay, min       -20 ps                                          all outputs
Delay reference         clock pin of the unit's first register          all but ``clk``
                        (by name), macros excepted
Driving cell            ``BUFx2_ASAP7_75t_R``                           all but ``clk``
Load                    2 fF                                            all outputs
False path              from ``rst_n``, until CTS                       ``rst_n``
======================  ==============================================  ==================

Insertion delay
~~~~~~~~~~~~~~~

Every port delay is given with ``-reference_pin`` at the clock pin of a
register inside the unit, so it is counted from the edge as that register sees
it. Before CTS the clock is ideal and the reference adds nothing. After CTS
the propagated insertion delay of that pin is added to every port delay, in
each corner with that corner's own value, so an input launched by a
neighbouring register arrives with the neighbour's insertion delay, as it
will in the assembled design, and an output is required by the time the
neighbour's delayed clock edge captures it. The minimum delays are then a
real hold budget: a sending register holds its output for at least its
clock-to-output delay (33 ps for ``DFFHQNx1`` at BC), so every output must stay
stable for 20 ps after its own unit's delayed edge, and every input may change
20 ps after it. The two minimum delays of a boundary add up to zero.

The first layout attempt, with a 20 ps minimum input delay counted from the
clock source, stopped in CTS with 2,379 input paths failing hold by up to
331 ps at BC, because the capturing registers saw the insertion delay of the
new tree and the ports did not.

The reference is a single register, so a unit's ports see its insertion delay
and not the skew between its registers. This assumes that the top-level clock
tree gives the leaves of neighbouring blocks the same insertion delay to
within the 20 ps hold budget.

Port budgets
~~~~~~~~~~~~

The two ends of a path between blocks share one period, so the output delay
of the sending block and the input delay of the receiving block add up to
1739 ps. The end that is registered (its port is driven by a register, or is
captured by one, through at most a few gates) keeps 30 percent of the period
and leaves 70 percent to the other end. Where both ends are registered, the
sending block keeps 30 percent. A port that is not listed in the SDC keeps
70 percent on its own side, because it faces a registered end.

The boundaries between the blocks of ``wbl_top`` are as follows. The last two
columns give the share that each end keeps of the period.

.. list-table::
   :header-rows: 1
   :widths: 24 22 22 14 9 9

   * - Signals
     - Sending end
     - Receiving end
     - Registered
     - Sender
     - Receiver
   * - ``m_xreq_valid``, ``m_xreq_flit``, L1 to request crossbar
     - Output registers of ``wbl_l1_out`` (the flit header, and the read
       register of the payload register file behind a half select)
     - Input FIFO write of ``wbl_xbar_req_input``
     - both
     - 30
     - 70
   * - ``s_flit_ready``, request crossbar to L1 (``m_xreq_ready``)
     - ``active_reg`` and ``valid_reg`` of the input FIFO and the registered
       pops of the outputs
     - Load enable of the flit header register and read enable of the payload
       register file in ``wbl_l1_out``
     - sender
     - 30
     - 70
   * - ``m_flit_valid``, ``m_flit``, request crossbar to slice
     - ``flit_reg`` of ``wbl_xbar_req_output``
     - Arrival register of ``wbl_slice_ingress``
     - both
     - 30
     - 70
   * - ``m_req_credit_*``, slice to request crossbar
     - Credit registers of ``wbl_slice_ingress``
     - Credit counters of ``wbl_xbar_req_output``
     - sender
     - 30
     - 70
   * - ``m_egress_nonempty``, ``m_egress_multiple``, slice to response
       crossbar
     - Queue count compare of ``wbl_slice_egress``
     - Match and match registers of ``wbl_xbar_rsp``
     - neither
     - 30
     - 70
   * - ``m_egress_grant_valid``, ``m_egress_grant_dst``, response crossbar
       to slice
     - Match registers of ``wbl_xbar_rsp``
     - Queue head update of ``wbl_slice_egress``
     - sender
     - 30
     - 70
   * - ``m_egress_flit_valid``, ``m_egress_flit``, slice to response crossbar
     - Read data of the egress buffer RAM
     - ``in_flit_reg`` of ``wbl_xbar_rsp``
     - receiver
     - 70
     - 30
   * - ``m_flit_valid``, ``m_flit``, response crossbar to L1
     - ``out_flit_reg`` of ``wbl_xbar_rsp``
     - Fill, scope and response logic of the L1
     - sender
     - 30
     - 70
   * - ``cfg_*``, ``cfg_tenant_hold``, control to L1, slice and request
       crossbar
     - Configuration registers and ``busy_reg`` of ``wbl_ctrl``
     - Weight registers of ``wbl_drr_arb``, logic elsewhere
     - sender
     - 30
     - 70
   * - ``m_maint_*``, ``cfg_maint_weight``, control to slice
     - Registers of ``wbl_maint_regs``
     - ``wbl_slice_maint`` and ``wbl_slice_ingress``
     - sender
     - 30
     - 70
   * - ``tenant_idle``, L1 and slice to control
     - Compare of the tenant and outstanding counts
     - Idle registers of ``wbl_tenant_apply``
     - receiver
     - 70
     - 30
   * - ``hit_event``, ``miss_event``, slice to control
     - Event registers of ``wbl_l2_commit``
     - Event registers of ``wbl_tenant_counters``
     - both
     - 70
     - 30
   * - ``m_maint_done``, slice to control
     - ``done_reg`` of ``wbl_slice_maint``
     - ``slice_done_reg`` of ``wbl_maint_regs``
     - both
     - 30
     - 70
   * - ``m_error_valid``, ``m_error_addr``, slice to control
     - Error registers of ``wbl_wbb_track``
     - Error pick of ``wbl_tenant_mgr``
     - sender
     - 30
     - 70
   * - ``m_fault_valid``, ``m_fault_rec``, L1 to control
     - Fault record register of ``wbl_l1_rsp``
     - Round-robin arbiter of ``wbl_fault_unit``
     - sender
     - 30
     - 70
   * - ``s_fault_ready``, control to L1 (``m_fault_ready``)
     - Arbiter grant of ``wbl_fault_unit``
     - Clear of ``m_fault_valid`` in ``wbl_l1_rsp``
     - receiver
     - 70
     - 30
   * - ``m_slice_*``, probe router to slice
     - Placement registers of ``wbl_probe_router``
     - Probe accept of ``wbl_slice_probe``
     - sender
     - 30
     - 70
   * - ``s_probe_ready``, slice to probe router (``s_slice_ready``)
     - Or of the idle probe slots of ``wbl_slice_probe``
     - Placement logic of ``wbl_probe_router``
     - sender
     - 30
     - 70
   * - ``m_probe_done_*``, slice to probe router (``s_done_*``)
     - ``out_valid_reg`` and the slot select of ``wbl_slice_probe``
     - Response arbitration of ``wbl_probe_router``
     - sender
     - 30
     - 70
   * - ``m_done_ready``, probe router to slice
     - Response arbitration of ``wbl_probe_router``
     - ``out_take`` of ``wbl_slice_probe``
     - receiver
     - 70
     - 30

Two paths run through a block from an input to an output, and their budget is
what the two ends leave: the fault request and ready through
``wbl_fault_unit``, and the probe completion and its ready through
``wbl_probe_router``. Each end in the neighbouring block keeps 30 percent, so
the block in the middle gets 40 percent of the period (696 ps) from input to
output.

The egress request and grant ran through ``wbl_xbar_rsp`` in the same way
until the crossbar registered its match. The crossbar now drives the grant from
a flop, so it keeps 30 percent of the grant boundary and the slice's head update
gets 70 percent, and its match from ``s_egress_nonempty`` and
``s_egress_multiple`` ends at that flop within the 70 percent that the slice's
count compares leave it.

The ports of ``wbl_top`` itself (the SM ports of the L1s, the AXI ports of the
slices, the APB and interrupt ports of the control block and the probe ports)
follow the same rule, with the environment taken as a registered end. Their
registered outputs (the APB read data and ready, the interrupts and the probe
response) keep 30 percent.

Inside a block, the ports of a unit face sibling units. The SDC lists the
registered ports of the units that have been laid out (``wbl_slice_ingress``
and ``wbl_xbar_req_output``), and their other ports keep 70 percent, which
assumes a registered sibling. The sibling ends inside the blocks have not been
traced.

Before these budgets, every port had 30 percent on both sides, so the two ends
of a boundary added up to 140 percent of the period. No port now has a
smaller external delay than that 522 ps, so no unit's budget was relaxed.

Reset
~~~~~

``rst_n`` is a synchronous reset and reaches the data logic of every flop as one
net. Before placement that net has one driver and thousands of loads, and its
delay means nothing until placement has buffered it. The SDC therefore declares
every path from ``rst_n`` false. At the start of CTS, ``syn/pre_cts.tcl`` removes
the exception, and from then on ``rst_n`` is timed like any other input with
the port budget above.

Layout
------

Units are placed and routed one at a time by ``make pnr DESIGN=<unit>``, which
runs the stock flow from synthesis to its final report (``finish``) with the
configuration and constraints above. The blocks over 40,000 cells
(``wbl_slice``, ``wbl_l1``, ``wbl_xbar_req`` and ``wbl_xbar_rsp``) are not laid
out whole. Their units are laid out instead, starting with the units that meet
timing in synthesis. Each run holds one of the machine's two layout slots and
uses ``NUM_CORES=2``.

A unit signs off when every signal net is routed, the detailed router reports
no DRC violation, and the worst setup and hold slack after extraction are not
negative at WC and at BC. ``syn/signoff.tcl`` runs at the end of the final
report, after the parasitics of the routed design have been extracted with the
platform's RC rules. It writes ``wbl_signoff.txt`` to the reports folder with
the signal nets of two or more pins, how many of them have wires, and the worst
and the total negative setup and hold slack of each corner.
``syn/pnr_table.py`` collects the nets and the worst slacks, the cell count,
macro count, cell area and die area of the final report and the DRC count of
the detailed router (``5_2_route.json``) into the table below. It fails when a
report or one of its figures is missing.

.. code-block:: sh

   make pnr DESIGN=wbl_l1_scope NUM_CORES=2
   python3 syn/pnr_table.py wbl_probe_router wbl_l1_scope

Routed units
~~~~~~~~~~~~

Every unit in the table signs off, and its total negative slack is zero for
setup and for hold in both corners. The cell count is that of the final
report, which includes the tap cells and the buffers added by placement and
CTS but not the fill cells. The units were laid out from the RTL of commit
4bf5ff5. The FIFO pointers of ``wbl_fifo`` have since moved into
``wbl_fifo_ctrl``, so the probe router's netlist holds the earlier FIFO, and the
figures of ``wbl_l1_scope`` are not affected by that change.

.. pnr table start

.. list-table::
   :header-rows: 1
   :widths: 16 7 5 7 7 11 5 7 7 7 7 26

   * - Unit
     - Cells
     - Macros
     - Cell area (um2)
     - Die area (um2)
     - Nets / routed
     - DRC
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Measured by
   * - ``wbl_probe_router``
     - 8,727
     - 0
     - 1,083
     - 10,697
     - 7,510 / 7,510
     - 0
     - +65.3
     - +35.8
     - +296.2
     - +22.8
     - ``make pnr DESIGN=wbl_probe_router NUM_CORES=2``
   * - ``wbl_l1_scope``
     - 5,943
     - 0
     - 777
     - 2,248
     - 5,566 / 5,566
     - 0
     - +409.2
     - +51.3
     - +560.4
     - +33.6
     - ``make pnr DESIGN=wbl_l1_scope NUM_CORES=2``

.. pnr table end

The runs shared the machine with a whole-design synthesis and other builds, at
a load average of 10 to 16 on eight cores. Their wall-clock times are taken
from the step timer that the flow prints at the end of a run:

======================  ==========  ==============  ===========
Unit                    Whole run   Detailed route  Peak memory
======================  ==========  ==============  ===========
``wbl_probe_router``    106 min     84 min          5.5 GB
``wbl_l1_scope``        28 min      19 min          2.6 GB
======================  ==========  ==============  ===========

The probe router is placed at 10 percent utilization (see `Configuration`_),
so its detailed router works over a die of 103 um square with few cells. Its
first pass left 1,221 violations, most of them end-of-line spacing on M2, and
the sixth repair pass cleared the last three. Pin access took 12 minutes of
its global routing step, and the detailed router repeats it before routing.

Units not routed
~~~~~~~~~~~~~~~~

* ``wbl_ctrl`` was stopped in global routing after 85 minutes, because it
  could not have reached the end in the time set for these runs. Its pin
  access (30,087 instances, 95,556 cell pins) had covered 10,000 of 18,593
  instance groups after 38 minutes, and the detailed router repeats that step.
  After CTS, which added 242 hold buffers, it had +19.5 ps of setup and +0.1 ps
  of hold slack with placement parasitics (``4_1_cts.json``). An earlier run
  with the same instance count reached +22.2 ps and +6.3 ps after global
  routing and was stopped halfway through the first pass of the detailed
  router. At the pace of both runs on a die of 109 um square, a layout of this
  unit needs a slot of more than three hours on a loaded machine.
* ``wbl_l1_rsp`` now contains the acknowledgment engine and synthesizes to
  30,061 cells with +66.5 ps, worst from ``tgt_ptag`` to ``acquire_taken``
  (``make -C syn synth-timing DESIGN=wbl_l1_rsp`` on the netlist of the
  layout run). Its layout was stopped in floorplan once that size was known.
* ``wbl_l1_tags`` (21,158 cells, +69.8 ps in synthesis; 22,045 instances after
  global routing) was stopped in its second detailed routing pass with 6,487
  violations open, after about two hours. Global routing had estimated -39.2 ps
  of setup and +25.2 ps of hold slack at WC, so it would not have signed off
  without a change.
* ``wbl_slice_ingress`` failed three times. The first run (RTL of commit
  af179eb, 25,806 cells after placement) failed setup from floorplan on at its
  output ``m_pick_valid`` (-412.6 ps on 2,050 endpoints after CTS) and was stopped
  in CTS repair, because the path was the pick handshake between the pipeline
  front and the ingress, which the RTL then took from registers (see `Slice
  pipeline paths`_). The second run (commit dfc98ae) failed setup after CTS by
  325.9 ps on 2,063 endpoints, every one a data pin of the bank RAMs: the
  arbiter's grant chose between the staged and the arriving flit for the write
  data of both banks. Repair reached -153.2 ps, and the run was stopped. The
  write data and address were then steered from registers alone (commit
  676de64), and the third run (36,889 cells, a die of 189 um square) ended
  global routing with -7.3 ps of setup slack at WC (-47.9 ps in total) and no
  hold violation. Its worst path runs from the input ``s_walk_again`` through the
  arbiter to the load enable of ``stage_flit_reg``. The first detailed routing
  pass left 10,621 violations, and the run was stopped in the first repair
  iteration, because its detailed routing could not have ended within the time
  of this run. The staging register's load enable must also come from registers
  before the unit can sign off.
* ``wbl_xbar_req_output`` (RTL of commit ffce7d3, 15,170 cells) first stopped
  in pin placement, because its 11,332 pins need a die perimeter of about
  1,090 um and a core at 40 percent utilization gave 300 um. At 2.5 percent
  (a die of about 288 um square) it was placed, and after CTS, with placement
  parasitics, 365 endpoints failed setup with a worst slack of -791.9 ps at the
  output ``m_grant``. Repair reached -595.9 ps on 285 endpoints and inserted
  4,393 hold buffers, and the run was stopped after 115 minutes. The cells sit
  in the middle of a die sized for the pins, so the paths to the ports cross
  over 100 um of wire. The unit is a poor candidate for layout on its own; its
  crossbar needs to be laid out with its inputs at a reduced size. The unit has
  since been changed by the registered channel candidate.
* ``wbl_l1_out`` (4,518 cells and 18 ``fakeregfile_64x64`` macros, +731.8 ps in
  synthesis) failed twice. The first run, with a 2 um macro halo at 40 percent,
  was stopped at the start of the detailed router's repair passes: its first
  pass took 36 minutes and left 2,510 violations, mostly shorts and spacing on
  M2 to M7 between the macros, and global routing had estimated +404.9 ps of
  setup and -7.0 ps of hold slack. The second run (commit dfc98ae, a 6 um halo
  at 25 percent, a die of 142 um square) had no setup violation after CTS but
  failed hold on 972 endpoints by up to 68.5 ps, every one a write data pin of
  the register-file macros. Their hold time is 50 ps, while the write data come
  from the unit's inputs with the 20 ps minimum input delay of the port budget.
  The hold repair inserted 2,628 buffers, reached -26.0 ps and stopped at the
  resizer's buffer limit (``RSZ-0060``), which ended the run in CTS. The unit
  needs its write data from its own registers before it can sign off alone.
* ``wbl_l1_pipe`` (18,872 cells, +219.9 ps in synthesis) has 6,791 pins and is
  placed at 11 percent on a die of about 163 um square (commit dfc98ae). After
  CTS 48 endpoints failed setup, and after global routing the worst slack was
  -148.9 ps at WC (-2,481 ps in total) with +3.3 ps of hold slack. The worst
  paths run from the input ``ent_open`` through the push decision to the output
  ``push_valid`` in one cycle, so they get only the time between the two 30
  percent port budgets, across a die sized for the pins. The run was stopped in
  detailed routing, where it had reached 13 GB, because routing cannot recover
  that slack. A registered ``push_valid`` would remove the path.
* ``wbl_l1_data`` (6,639 cells and eight ``fakeram7_256x256`` macros, +987.2 ps
  in synthesis) was stopped in global placement. Its 2,065 pins and macros give
  a die of 245 um square, over twice the side of the probe router's, so its
  detailed routing could not have finished in the time left.

Gate-level checks
~~~~~~~~~~~~~~~~~

Three targets simulate a unit's netlist with the platform's RVT cell models and
the simulation models of the RAM macros. The netlist is the synthesized one
(``1_2_yosys.v``) unless ``NETLIST`` names another, for example the routed
``6_final.v``.

===============  ==============================================================
Target           Check
===============  ==============================================================
``gates``        Icarus Verilog, reset from unknown state. Every control
                 output must be known after reset.
``gates-unit``   Verilator, the testbench that exercises the unit, with the
                 netlist in place of the unit's RTL. Every test of its list
                 must pass.
``gates-top``    Verilator, one or two tests of the top-level testbench, with
                 the netlist of this one unit in place of its RTL.
===============  ==============================================================

``dv/gates/reset_tb.py`` writes the testbench of ``make gates`` from the
netlist's port list. It starts every register at an unknown value, holds
``rst_n`` low for 64 cycles with every input at zero, and then checks for 32
cycles that every control output (valid, ready, grant, credit, done, idle,
event and interrupt ports) is known. A field that extends the name of such an
event (``inst_done_entry`` beside ``inst_done``, ``m_credit_count`` beside
``m_credit_valid``) is payload and is checked only while its event is not
zero. The check was run once on a copy of the
probe router's testbench that never asserts ``rst_n``, and it failed with
``m_slice_valid`` unknown in every cycle.

``dv/gates/unit_test.py`` builds the testbench with every RTL file but the
unit's own, without the checkers bound to the unit, and with copies of the
testbench files whose lines read signals inside the unit. A flat netlist has
none of those signals, so the copies drop the checks that use them:

======================  ============  =================================================
Unit                    Testbench     Left out on the netlist
======================  ============  =================================================
``wbl_ctrl``            ``tb_ctrl``   The ``counters`` test, which preloads the event
                                      counters by force. ``maint`` waits its full
                                      limit and then reads the busy flag over APB.
``wbl_slice_ingress``   ``tb_xbar``   The lowest deficit of ``ingress_drr_charge``
                                      and the ingress checker.
``wbl_l1_scope``        ``tb_l1``     The write count of ``malformed_release``. The
                                      L1 checker takes every marker as waiting, so it
                                      still checks the slot bit of a marker
                                      acknowledgment but not its wait register.
``wbl_l1_out``          ``tb_l1``     The queue checker, and the L1 checker's push
                                      check against the queue's ready.
``wbl_probe_router``    ``tb_top``    Its checker. The probe tests of the top list
                                      are its unit tests.
======================  ============  =================================================

The library flops and the RAM models are used in Verilator as they are. A copy
of the synthesized ``wbl_ctrl`` netlist whose cell driving ``s_apb_prdata[0]``
was changed from an AND to an OR gate failed the ``regs`` test with the first
register read, so the unit test does run on the netlist.

The results below were measured by ``make gates``, ``make gates-unit`` and
``make gates-top`` with ``DESIGN=<unit>``, with the default netlist where the
table says synthesized and with ``NETLIST`` set to the unit's ``6_final.v``
where it says routed.

.. list-table::
   :header-rows: 1
   :widths: 18 14 20 26 22

   * - Unit
     - Netlist
     - ``make gates``
     - ``make gates-unit``
     - ``make gates-top``
   * - ``wbl_probe_router``
     - routed
     - 4 control outputs known
     - ``host_probe``, ``probe_errors``, ``probe_outstanding``,
       ``probe_reset`` and ``probe_busy_slice`` of ``tb_top`` pass
     - not run
   * - ``wbl_l1_scope``
     - routed
     - 3 control outputs known
     - all 36 tests of ``tb_l1`` pass
     - not set up
   * - ``wbl_ctrl``
     - synthesized
     - 7 control outputs known
     - ``regs``, ``errors``, ``faults``, ``apply`` and ``maint`` pass,
       ``counters`` not run
     - ``apb_regs`` and ``maint_flush_all`` pass
   * - ``wbl_slice_ingress``
     - synthesized, commit 676de64
     - 5 control outputs known (2 of them fields of ``m_credit_valid``)
     - all 17 tests of ``tb_xbar`` pass
     - not set up
   * - ``wbl_l1_pipe``
     - synthesized, commit dfc98ae
     - 15 control outputs known (2 of them fields of ``inst_done``)
     - not run
     - not set up

The unit test of ``wbl_l1_scope`` first tied the marker wait registers in its
copy of the L1 checker to zero. On the routed netlist that made the marker
check fail at the first marker acknowledgment in 16 of the 36 tests, so every
marker is now taken as waiting instead (see the table of left-out checks
above). The probe router's tests ran with the RTL of commit 4bf5ff5 around its
netlist, and those of ``wbl_l1_scope`` with the RTL of this branch.

``make gates-top`` places one unit's netlist inside the RTL of ``wbl_top`` and
runs that unit's top-level tests (``apb_regs`` and ``maint_flush_all`` for
``wbl_ctrl``, ``probe_busy_slice`` for ``wbl_probe_router``). It never
simulates the netlist of the whole design. It has run once, with the
synthesized netlist of ``wbl_ctrl``, because no routed netlist of that unit
exists (see `Units not routed`_).

Results
-------

Synthesis and timing at the WC corner (0.63 V, 100 C, RVT cells) and 575 MHz,
before placement. The slack is the worst setup slack over every path group, in
picoseconds, and a negative value fails. The runs used ``NUM_CORES=3`` on a
shared machine unless the table gives another value. The rows of
``wbl_xbar_req_output`` and ``wbl_slice_ingress`` are from after the changes
in `Crossbar stages`_, the row of ``wbl_xbar_req`` is from after `Registered
offer and response match`_, the row of ``wbl_xbar_rsp`` is from after
`Back-to-back response grants`_, and the other rows are from before them.

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 10 50

   * - Unit
     - Cells
     - Macros
     - Slack (ps)
     - Measured by
   * - ``wbl_xbar_req_output``
     - 15,170
     - 0
     - +185.8
     - ``make -C syn synth DESIGN=wbl_xbar_req_output NUM_CORES=2``
   * - ``wbl_slice_ingress``
     - 23,732
     - 6
     - +91.6
     - ``make -C syn synth DESIGN=wbl_slice_ingress NUM_CORES=2``
   * - ``wbl_xbar_rsp``
     - 97,383
     - 0
     - +109.2
     - ``make -C syn synth DESIGN=wbl_xbar_rsp NUM_CORES=2``
   * - ``wbl_ctrl``
     - 22,715
     - 2
     - +194.9
     - ``make -C syn synth DESIGN=wbl_ctrl``
   * - ``wbl_xbar_req``
     - 221,151
     - 0
     - -55.8
     - ``make -C syn synth DESIGN=wbl_xbar_req NUM_CORES=2``
   * - ``wbl_l1_pipe``
     - 18,872
     - 0
     - +219.9
     - ``make -C syn synth DESIGN=wbl_l1_pipe``
   * - ``wbl_l1_tags``
     - 21,158
     - 8
     - +69.8
     - ``make -C syn synth DESIGN=wbl_l1_tags NUM_CORES=2``
   * - ``wbl_l1_ack``
     - 12,718
     - 0
     - +558.8
     - ``make -C syn synth DESIGN=wbl_l1_ack``
   * - ``wbl_l1_rsp``
     - 30,061
     - 0
     - +66.5
     - ``make -C syn synth-timing DESIGN=wbl_l1_rsp`` after the synthesis of
       ``make pnr DESIGN=wbl_l1_rsp NUM_CORES=2``
   * - ``wbl_l1_scope``
     - 5,652
     - 0
     - +458.9
     - ``make -C syn synth DESIGN=wbl_l1_scope NUM_CORES=2``
   * - ``wbl_l1_data``
     - 6,639
     - 8
     - +987.2
     - ``make -C syn synth DESIGN=wbl_l1_data``
   * - ``wbl_l1_out``
     - 4,518
     - 18
     - +731.8
     - ``make -C syn synth DESIGN=wbl_l1_out NUM_CORES=2``
   * - ``wbl_l1_queue``
     - 2,758
     - 18
     - +604.4
     - ``make -C syn synth DESIGN=wbl_l1_queue NUM_CORES=2``
   * - ``wbl_l1_tgt``
     - 111,821
     - 0
     - +317.8
     - ``make -C syn synth DESIGN=wbl_l1_tgt``
   * - ``wbl_l1_miss``
     - 304,489
     - 0
     - +195.2
     - ``make -C syn synth DESIGN=wbl_l1_miss``
   * - ``wbl_l1``
     - 221,737
     - 24
     - +47.2
     - ``make -C syn synth DESIGN=wbl_l1 NUM_CORES=2``

The first synthesis of ``wbl_xbar_req`` took 24 minutes and was stopped by the
25-minute limit after the netlist and database had been written, so its timing
report was taken with ``synth-timing``. The run after the crossbar stages took
about 23 minutes to the netlist and about 11 more for the timing report.

The rows of ``wbl_l1_miss`` and ``wbl_l1_tgt`` were measured before their line
buffers and slot logic were changed (see `L1 line buffers`_) and have not been
run again. The rows of ``wbl_l1_out``, ``wbl_l1_queue`` and ``wbl_l1_tags`` are
from after the changes in `L1 request queue`_, and the row of ``wbl_l1`` is
from before them. The rows of ``wbl_l1_scope`` and ``wbl_l1_rsp`` are from the
RTL of commit 4bf5ff5, and ``wbl_l1_out``, ``wbl_l1_tags`` and ``wbl_l1_data``
gave the same figures again on that RTL. Earlier runs of the whole ``wbl_l1`` were stopped (flat in ABC after
25 minutes, hierarchically while mapping, and once after 76 minutes on a shared
machine), while the miss buffer was still 32 entries of 1024 bits in registers.
With the line buffers in RAM and the SM number on an input port, the whole L1
synthesizes in about twelve minutes with ``NUM_CORES=2``. An earlier run failed
by 209.6 ps on 2,763 endpoints, on paths from the target table's offer slot
(``u_tgt/offer_slot_reg``) through the response arbiter into the valid bits of
the tag array. The flash of an answered acquire is now applied one cycle after
the answer, the offered target's fields are held in registers instead of being
selected from the 64 slots, the commit stage's valid row is read in P2, and the
entry target counts take the answer as a late select. The run of the final L1
met the clock with 221,737 cells and 24 macros. Its worst path (+47.2 ps) runs
from an install slot's entry through the install's set compare into
``s_req_ready``, and the worst register path (+104.0 ps) from the same
register into the scope engine's request counts. These figures are from
synthesis without wires.

An earlier synthesis of ``wbl_slice`` was stopped during ABC mapping of its
127th module (``wbl_wbb``). With the slice split into its pipeline and memory
side and its index on an input port, ``make -C syn synth DESIGN=wbl_slice
NUM_CORES=2`` finished hierarchically in about 45 minutes under a 10 GB memory
limit: 587,152 cells and 152 macros. It fails by 1,598.7 ps on 26,170
endpoints. The worst path runs from the MSHR index of stage S4
(``u_front/s4_mid``) through the commit decision, 73 levels deep, into
``m_space_ok`` of the write-back buffer, and the worst input path from
``cfg_quota`` into the same register (-1,415.3 ps). Further failing paths start
at the AXI manager's read ID register and the atomics ALU's write output. Its
array list is given under `Register arrays`_.

Since that run the write-back reservation is counted one cycle late in
``wbl_wbb_space``, and the space flags are selected from registered cases by the
registered reservation (see the memory-side description). The shared use is kept
as a running count instead of a sum over the tenants, and the quota comparisons
are registered with the flags. On its own ``wbl_wbb_space`` went from -409.6 ps
(input ``s_track_free_pool`` through the shared sums, depth 34, with 84.8 ps
register-to-register slack) to +553.3 ps, with 702.7 ps on the flag outputs
(depth 11). The whole slice has not been synthesized again with this change.
The same structure, a reservation at commit that reaches a registered space flag
through a sum over the tenants, was present in the egress buffer
(``wbl_slice_egress``) and has been changed in the same way (see `Slice pipeline
paths`_). The MSHR query from ``u_front/s4_mid`` still ends in the commit decision
in the same cycle.

The same target on a later main, run as the first step of ``make synth``, gave
589,664 cells and 152 macros, failing by 1,266.7 ps on 24,065 endpoints with the
same worst path (depth 65, into ``u_wbb/u_space/m_space_ok``). Its netlist was
then queried for the paths from the other two failing start points:

* From ``u_axi_mgr/r_id_reg`` the worst path fails by 1,001.6 ps. It runs from
  the tag bit of the ID through the fill flag into the bank mask of every slot,
  the priority classes of the offer, the 76-way round-robin (about 625 ps), and
  then a chain of 19 ``AO21`` cells (about 600 ps) that the priority encoder of
  the grant became, to the read address of a fill buffer macro and to
  ``slot_queued_reg``.
* From the write flag of the atomics ALU (``u_alu/m_write``) the worst path
  fails by 737.6 ps into the address pins of the data RAMs. Of its 2,427 ps,
  184 ps are in ``wbl_l2_amo`` and 2,093 ps are one ``AO221x1`` of the RAM port
  multiplexer in ``wbl_l2_resp`` driving the address pins of all 64 data macros
  (about 5 fF each). Synthesis does not buffer macro pins, because ABC sees them
  as outputs with a fixed load, so this is mostly missing buffering that
  placement adds. The same net starts every path into those address pins.

The AXI manager now registers the fill flag and the bank it writes with the R
beat, turns the slot number of the read and offer grants into an or of the
granted numbers, and takes the offer half and the slot updates from the one-hot
grant. The ALU path is described under `Slice pipeline paths`_. Neither has been
synthesized again as part of the whole slice.

The first ``pnr`` run on ``wbl_slice_ingress`` (``NUM_CORES=3``, before the
budgets of `Port budgets`_) reached detailed placement in 14 minutes. There the
worst register path had 4 ps of slack (308 ps before placement), and the worst
port path, from ``s_flit[637]`` to the ``wd_in`` pins of a channel buffer
macro, had -500 ps. It stopped in CTS on hold repair (see `Insertion delay`_).

``syn/pre_cts.tcl`` ran at the start of that CTS step. Its effect was also
checked on the ``wbl_ctrl`` netlist: no path from ``rst_n`` is reported before
it, and the paths from ``rst_n`` are timed after it.

Worst paths
~~~~~~~~~~~

Logic depth counts the cells between the launching flop or port and the
capturing pin.

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 8 52

   * - Unit
     - Group
     - Slack (ps)
     - Depth
     - Path
   * - ``wbl_xbar_req``
     - reg2reg
     - -577.7
     - 45
     - ``g_input[0].u_input/rd_ptr_reg`` to the deficit register of ``g_output[7].u_output/u_drr``. Input FIFO head, request decode, channel round-robin and credit check in ``wbl_xbar_req_output``, tenant pick in ``wbl_drr_arb``, pick cost, deficit charge and clamp.
   * - ``wbl_xbar_req``
     - in2reg
     - -344.5
     - 34
     - ``cfg_weight[4]`` to the deficit register of ``g_output[0].u_output/u_drr``. Refill add and compare, pick, charge.
   * - ``wbl_xbar_req_output``
     - in2out
     - -607.6
     - 26
     - ``s_request[6]`` to ``m_pop[15]``. Channel round-robin, credit check, tenant pick, input select.
   * - ``wbl_xbar_req_output``
     - in2reg
     - -218.7
     - 28
     - ``s_request[6]`` to ``flit_reg[465]`` (``m_flit``). As above, then the 16-to-1 flit multiplexer.
   * - ``wbl_slice_ingress``
     - in2reg
     - -124.3
     - 25
     - ``cfg_weight[24]`` to ``addr_in[0]`` of the channel buffer macro of bank 1. Refill add and compare in ``wbl_drr_arb``, pick, read position, RAM address.
   * - ``wbl_slice_ingress``
     - reg2reg
     - +308.1
     - 26
     - ``visible_reg[36]`` to the same macro address.
   * - ``wbl_xbar_rsp``
     - in2out
     - -198.2
     - 19
     - ``s_egress_nonempty[49]`` to ``m_egress_grant_valid[2]``. Offers and accepts of the iSLIP iteration, merge of the accepted destinations, spare check, or of the accept bits.
   * - ``wbl_ctrl``
     - in2out
     - +194.9
     - 11
     - ``s_fault_valid[4]`` to ``s_fault_ready[10]`` in ``wbl_fault_unit``.
   * - ``wbl_l1_tags``
     - in2out
     - +34.6
     - 15
     - ``row_set[0]`` to ``row_victim[1]``.

Every failing path of ``wbl_slice_ingress`` starts at ``cfg_weight``, which is a
register output of ``wbl_tenant_mgr``. It fails only against the 30 percent
input budget, and the unit's own register paths have 308 ps to spare.

After the first timing changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The deficit arbiter was then given its own registered copy of ``cfg_weight`` and,
at the request crossbar outputs, a deficit charge applied one cycle after the
grant, and the request crossbar inputs now register their head fields. The units
were synthesized again with the same flow.

.. list-table::
   :header-rows: 1
   :widths: 26 12 14 14 34

   * - Unit
     - Group
     - Before (ps)
     - After (ps)
     - Measured by
   * - ``wbl_slice_ingress``
     - in2reg
     - -124.3
     - -59.9
     - ``make -C syn synth DESIGN=wbl_slice_ingress``
   * - ``wbl_xbar_req_output``
     - in2out
     - -607.6
     - -573.5
     - ``make -C syn synth DESIGN=wbl_xbar_req_output``
   * - ``wbl_xbar_req``
     - reg2reg
     - -577.7
     - -310.3
     - ``make -C syn synth DESIGN=wbl_xbar_req``
   * - ``wbl_xbar_req``
     - in2reg
     - -344.5
     - +739.7
     - ``make -C syn synth DESIGN=wbl_xbar_req``

The remaining ingress path runs from the arriving flit's tenant through the
decision to hold back a staged flit, the pick and the buffer RAM address. The
remaining request crossbar path is the pop of an input, whose buffer tree is
shared with the select lines of the 651-bit flit multiplexer. Moving the flit
multiplexer into its own stage would add a cycle to the ten-cycle credit loop and
cap a channel below one flit per cycle, so it was not done.

L1 line buffers
~~~~~~~~~~~~~~~

The 32 miss line buffers of ``wbl_l1_miss`` were 32,768 bits of flops, about
304,000 cells per L1. They are now eight ``wbl_ram_sp`` instances of 32 x 256
bits, two for each sector, so the unit has eight ``fakeram7_64x256`` macros
(half of each is used). Because writes pick the free bank of a pair, fills and
partial-hit copies never wait, and the readers (the response register and two
install slots) keep what they read in 1024-bit registers (see the line buffer
section of ``doc/microarchitecture/l1.rst``). The target table of
``wbl_l1_tgt`` lost its per-slot multiplexers of entry state: each slot now
follows the fills and copies of its own entry. Its 2,048 bits of slot fields
stay in registers, because they are below the RAM limit and the table is
written by the pipeline and read by the response arbiter in the same cycle.

MSHR fill buffers
~~~~~~~~~~~~~~~~~

The eight fill buffers of ``wbl_l2_mshr`` were 8,192 bits of flops, written by
half lines while another line is read. They are now one ``wbl_rf_1r1w``
register file of 8 x 1,024 bits with a write enable per half, which maps to
sixteen ``fakeregfile_64x64`` macros (one read and one write port, eight of
their 64 rows used). ``make -C syn synth-arrays DESIGN=wbl_l2_mshr`` then lists
only ``tgt_reg``. The read port follows the line of the offered drain slot, so
a slot with fill data is offered one cycle after its line is chosen (L2 slice,
Miss handling). With this change
``slice/perf_miss_bw`` gave 26.31 GB/s. The read address has since moved into a
register (see `MSHR target slots`_).

MSHR target slots
~~~~~~~~~~~~~~~~~

The 384 target slots of ``wbl_l2_mshr`` (``tgt_reg``, 28 bits each, 10,752
bits) were flops, because the drain reads the head of every list in every cycle.
The drain only needs the tenant, atomic and write-back flags of each head, so
these 5 bits per entry stay in flops. The slots are now a ``wbl_rf_1r1w`` of 96
rows of 128 bits (four slots side by side, 16 bits unused), which maps to two
``fakeregfile_128x64`` macros. The row of the entry queried next is read a cycle
early, and it holds both the head and the target behind it, so the query needs
neither a second bank nor a second read port (L2 slice, Miss handling). A park
rewrites the whole row of the queried entry. In the first run each slot had its
own write enable, and the gate of that enable drove the 28 mask pins of its slot
alone (904 ps), which failed by 356.5 ps from ``c_park_id``.

Three more changes were made with it:

#. The fill buffer read address comes from a register (``u_fill.rd_line_reg``).
   An offer with data is made valid only once its line has been read, and
   between such offers the register moves to a line that has just become full,
   so a new line is read before its entry can first be offered. This removes the
   path from the offered entry through the next drain choice to the read
   address pins of the sixteen buffer macros (-7.8 ps alone, -87.1 ps in the
   whole slice).
#. The frees of answers and installs take the count and install flag of the
   queried entry from the registered query, in place of a 96-way selection by
   ``c_pop_id``, which failed by 7.9 ps into ``free_now`` in the first run. The
   owned counts and the fill buffer line take the free a cycle late. The other
   users still take it in its own cycle, for the reasons given in L2 slice, Miss
   handling.
#. The line-read offer (``wbl_l2_mshr_reads``) and the counts and tag wake of each
   tenant (``wbl_l2_mshr_tenants``) are modules of their own, and the early free
   hint is formed in the drain. ``wbl_l2_mshr`` has 592 lines of logic (647
   before).

Each row was measured by ``make -C syn synth DESIGN=wbl_l2_mshr NUM_CORES=2``.
Before is commit dfc98ae.

.. list-table::
   :header-rows: 1
   :widths: 26 12 10 8 10 10

   * - Version
     - Cells
     - Flops
     - Macros
     - Slack (ps)
     - Failing endpoints
   * - before
     - 174,172
     - 22,447
     - 16
     - -7.8
     - 16
   * - first run, a write enable per slot
     - 106,618
     - 12,193
     - 18
     - -356.5
     - 59
   * - after
     - 107,583
     - 12,202
     - 18
     - -1.8
     - 1

After the change one endpoint fails, from ``s_fill_id`` through the allocation
flag of the beat's entry to ``s_fill_ready`` (-1.8 ps, depth 16), an
input-to-output path that those changes did not touch. Before, that path was not
among the failing ones. The register paths have +458.1 ps, the fill buffer write
address +97.6 ps and ``free_now`` +477.3 ps (+51.1 ps before). The head target
leaves the register file's read register through the forwarding multiplexers, and
every output from a register has at least +370.5 ps.
``make -C syn synth-arrays DESIGN=wbl_l2_mshr`` lists no array. The whole slice
has not been synthesized with this change.

On this version ``slice/*`` and ``slice_smoke/*`` pass (68 tests) with the same
hit latency (14 cycles) and hit throughput (0.998), and the ``mshr_line`` and
``mshr_reserve`` proofs pass. ``slice/perf_miss_bw`` gave 25.93 GB/s, against
26.06 GB/s with the register file alone. On a scratch copy whose owned counts
took the free at once it gave 25.93 GB/s as well, so the difference comes from
the fill buffer read, where an offer with data that directly follows another one
waits a cycle for its line. At the top level ``top/fig_l2_hit``
(30 cycles), ``top/fig_miss_bw`` (26.20 GB/s), ``top/fig_hit_bw_8tenant``
(95.0 percent), ``top/dr9_duplicate_miss`` (99.8 percent, p99 42 cycles) and
``top/rand_full_mix_c`` pass. No other top-level test was run.

The bound checker of ``wbl_l2_mshr`` gained five assertions: the head fields of
every entry against its row (``a_head_fields``), the line of an offer with data
against the buffer (``a_drain_data``), one slot write per cycle, answers that name
the queried entry, and answers and installs only for entries in flight. Each of the
first two was tried once on a scratch copy. Without the readiness check of the
offer, ``slice/perf_miss_bw`` stopped on ``a_drain_data``. Without the atomic flag
taken from the target behind the head after an answer,
``slice/pm_atomic_park_order`` stopped on ``a_head_fields``.

L1 request queue
~~~~~~~~~~~~~~~~

The outgoing queue of the L1 held eight descriptors of 1,220 bits in a
``wbl_fifo`` of flops, 9,760 bits with an 8-way read multiplexer on each. It is
now ``wbl_l1_queue``, which keeps the 68 bits of the descriptor that the
serializer decodes in flops and the 1,152 bits of byte enables and data in a
``wbl_rf_1r1w`` of 8 rows, which maps to eighteen ``fakeregfile_64x64``
macros (one read and one write port, 8 of their 64 rows used). The row of the
head is read when the serializer loads the flit header, so the macro's read
register takes the place of the payload half of the old flit register, and a
flit still leaves two cycles after its push (L1 data cache, Outgoing queue).

The first version was synthesized when ``wbl_rf_1r1w`` still drove the bit
mask of every column from the write enable. The push then reached the mask
pins of all 1,152 bits on one net, which has no buffers before placement, and
``wbl_l1_out`` failed by 11,190 ps and ``wbl_l1_queue`` by 22,175 ps on it.
The wrapper now drives a write group that fills whole columns through the
macro's write enable alone, so the push reaches eighteen pins.

The valid bits of ``wbl_l1_tags`` were cleared by a write through
``valid_reg[inv_set]``, which synthesis maps as a 128-way read of the set's 16
bits and a write back. Each set now clears its own bits, with no change of
behaviour.

Each row was measured by ``make -C syn synth DESIGN=<module> NUM_CORES=2``, the
figures before on the main of that day and after on the branch. Flops are
counted in the unit's ``synth_stat.txt``, and the area is the cell area with
the macros.

.. list-table::
   :header-rows: 1
   :widths: 24 10 8 8 10 10 30

   * - Module
     - Cells
     - Flops
     - Macros
     - Area (um2)
     - Slack (ps)
     - Worst path
   * - ``wbl_l1_out``, before
     - 51,852
     - 10,432
     - 0
     - 7,448
     - +845.5
     - ``push_valid`` to the queue rows (depth 8)
   * - ``wbl_l1_out``, after
     - 4,518
     - 640
     - 18
     - 4,695
     - +731.8
     - ``push_valid`` to the queued fields (depth 7)
   * - ``wbl_l1_queue``, after
     - 2,758
     - 554
     - 18
     - 4,535
     - +604.4
     - ``s_valid`` to the queued fields (depth 6)
   * - ``wbl_l1_tags``, before
     - 26,179
     - 2,304
     - 8
     - 5,821
     - +60.5
     - ``look_set`` to ``look_victim`` (depth 15)
   * - ``wbl_l1_tags``, after
     - 21,158
     - 2,304
     - 8
     - 5,332
     - +69.8
     - ``look_set`` to ``look_victim`` (depth 15)

The macros account for 4,130 um2 of the area of ``wbl_l1_out``, so its area
falls by a third while its cells fall by 91 percent. The payload half of
``m_xreq_flit`` now comes from the macro's read register through the half
select, with 906.3 ps of slack against the output budget. In the whole L1 the
queue adds eighteen macros to the 24 of the arrays.

The other large modules of the L1 were read for storage or logic out of
proportion and left as they are:

* ``wbl_l1_miss`` keeps 32 entries of about 110 bits in flops, because the
  line compare of P2, the target slots and the response port read every entry
  in the same cycle.
* ``wbl_l1_ack`` keeps 32 slots of 138 bits, in arrays of at most 2,048 bits.
  A slot is written when its write is committed (ID, line, operation) and when
  its acknowledgment arrives (status, old value), in one cycle for two
  different slots, which one write port cannot serve.
* ``wbl_l1_lbuf`` holds one line (1,024 bits) for each of its three readers,
  because a reader gathers its sectors over several cycles of bank
  arbitration, the response register keeps an entry's line for its next
  target, and an install slot must have its line ready in P3.
* ``wbl_l1_tags`` keeps its 2,048 valid bits in flops for the one-cycle flash
  and its two reads of a set, in P1 and P2, as before.

Crossbar stages
~~~~~~~~~~~~~~~

Three paths still failed after the first timing changes: the pop of a request
crossbar input through the select tree of the 651-bit flit multiplexer (-310.3
ps in ``wbl_xbar_req``), the port-to-port path of ``wbl_xbar_req_output``
(-573.5 ps) and the arriving tenant of ``wbl_slice_ingress`` through the pick
to the buffer RAM address (-59.9 ps). They were cut as follows:

* The output registers its grant (``pop_reg``) and drives ``m_pop`` and the
  select lines of the flit multiplexer from it in the next cycle. The input
  takes that pop from flops and, in the cycle it is popped, shows the outputs
  the entry behind its head, so one input still sends one flit per cycle.
  ``wbl_xbar_req_output`` then has no path from an input port to an output
  port.
* The ingress registers the arriving flit before any decision is made on it.

Each stage lengthens the credit loop of a channel by one cycle, from ten to
twelve. The channel buffers of the ingress and the credits of the request
crossbar were raised from ten to twelve flits (``WBL_CHANNEL_FLITS``), which
keeps ``xbar/req_rate`` at 1.000 flit per cycle with a measured loop of 12.00
cycles. A request now reaches the slice pipeline two cycles later than before.

The changed units were then synthesized again, one at a time on a copy of the
sources with ``NUM_CORES=2``. ``wbl_xbar_req_output`` meets timing, and its worst
path now runs from ``s_request`` to a credit counter. The ingress still failed,
from ``s_squash_valid`` through the channel eligibility, the pick and the enable
of a buffer RAM, on 1,824 endpoints. The squash comes from the commit decision
of the slice. Registering the squash before the pick, and dropping in the next
cycle a pick of the squashed tenant made in the squash cycle, met timing with
+157.0 ps (worst path from ``m_pick_ready`` to the same RAM enable) and passed
the crossbar, slice and slice smoke tests. After the maintenance walk and walk
steps were merged into the ingress, the same change made
``slice/random_sync_1`` return wrong data for a while. The cause was in the
slice, not in the ingress: an MSHR install refused by the tag cache was re-armed
to wait for a tag fetch that was not pending, and its wake was lost. With that
fixed the registered squash is in place again. With the walk and maintenance
picks the unit has +91.6 ps, worst from ``s_walk_request`` through the pick to
the address of a buffer RAM.

.. list-table::
   :header-rows: 1
   :widths: 30 10 8 10 42

   * - Unit
     - Cells
     - Macros
     - Slack (ps)
     - Measured by
   * - ``wbl_xbar_req_output``
     - 15,170
     - 0
     - +185.8
     - ``make -C syn synth DESIGN=wbl_xbar_req_output NUM_CORES=2``
   * - ``wbl_slice_ingress``, arriving flit registered
     - 23,291
     - 6
     - -146.3
     - ``make -C syn synth DESIGN=wbl_slice_ingress NUM_CORES=2``
   * - ``wbl_slice_ingress``, squash registered
     - 23,305
     - 6
     - +157.0
     - ``make -C syn synth DESIGN=wbl_slice_ingress NUM_CORES=2``
   * - ``wbl_xbar_req``
     - 220,654
     - 0
     - -214.4
     - ``make -C syn synth DESIGN=wbl_xbar_req NUM_CORES=2``

``wbl_xbar_req`` still fails on 381 endpoints, all in the outputs. The worst
path (depth 40) starts at the registered pop of one output, merges the pops of
the eight outputs at an input, selects the request that the input shows next,
and runs through the channel round-robin, the credit check and the tenant pick
of another output to its deferred deficit charge (``u_drr/late_debit``). The
merge and the select take about 450 ps, the arbitration the rest. This is the
third figure for this path (-577.7, -310.3 and -214.4 ps), so it is listed as
failing with its best figure. Closing it needs either a cheaper
arbitration in the output or one more cycle between the pop and the next
request, and the latter lengthens the credit loop again.

Registered offer and response match
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The path above is removed from the request crossbar instead of being made
shorter. An input no longer changes what it shows the outputs when its
registered pop arrives. It shows a registered offer (request, slice, tenant and
flit count of the oldest entry not yet granted) and prepares the offer of the
next cycle both with and without a grant, so the grant of the outputs, merged
over the eight outputs, only selects one of the two cases in front of the offer
registers. Every output then arbitrates from flops, and the path that
crosses from one output to another is the arbitration of the first, the merge
of the grants and the select of about twenty flops at the input. The grant,
the pop and the flit leave in the same cycles as before, and ``xbar/req_rate``
still measures a credit loop of twelve cycles at one flit per cycle. The
top-level figures (``top/fig_l2_hit``, ``top/fig_hit_bw_1tenant``,
``top/fig_hit_bw_8tenant`` and ``top/fig_isolation``) have not been run with
this change. Because
``wbl_xbar_req_output`` now drives its grant (``m_grant``) combinationally from
its request ports, its stand-alone run has a port-to-port path again. That
path is timed between flops inside ``wbl_xbar_req``, which is the figure that
counts.

``wbl_xbar_rsp`` failed by 198.2 ps on 35 endpoints, all from
``s_egress_nonempty`` to ``m_egress_grant_valid`` (depth 19, 894 ps of logic
against the 695.6 ps left by the two port budgets). The path ran through the
offers of the iSLIP iteration, the accepts, the merge of the accepted
destinations of all slices, the spare check and the or of the slice's sixteen
accept bits. A slice is matched in the iteration exactly when a destination
offers to it, so its grant valid is now the or of its offers and of the spare
check, the destination numbers are encoded before the select, and the round-robin
picks use a prefix or instead of a chain. The allocation is unchanged, and
``xbar/rsp_rate`` still gives 0.884 flit per cycle per slice.

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 10 50

   * - Unit
     - Cells
     - Macros
     - Slack (ps)
     - Measured by
   * - ``wbl_xbar_rsp``, before
     - 96,024
     - 0
     - -198.2
     - ``make -C syn synth DESIGN=wbl_xbar_rsp NUM_CORES=2``

The first runs of both units with these changes stopped before their timing
reports on a loaded machine. Both were then run to the end with
``make -C syn synth DESIGN=wbl_xbar_req NUM_CORES=2`` and
``make -C syn synth DESIGN=wbl_xbar_rsp NUM_CORES=2``. Neither met the clock.

* ``wbl_xbar_req`` failed by 71.0 ps on 148 endpoints, all from the offer
  registers of one input to the offer registers of another (depth 36). The path
  runs through the AND of the offer with its slice, the channel round-robin and
  credit check of an output (686 ps), the tenant pick of ``wbl_drr_arb``
  (460 ps), the grant select, the merge of the eight outputs' grants and the
  case select in front of the input's offer registers.
* ``wbl_xbar_rsp`` failed by 238.7 ps on 35 endpoints, from
  ``s_egress_nonempty`` to ``m_egress_grant_dst`` (depth 21), so the shallower
  match had not shortened the path.

Two cuts followed:

* Each input of the request crossbar registers its offer per slice
  (``m_request``, one bit per output, the request and its slice merged before
  the register), so an output reads its requests straight from flops. The
  deficit arbiter picks the tenant among the requesters with quantum left and
  among those that would have quantum after a refill at the same time, and the
  check whether any requester has quantum left only selects one of the two
  picks. Both are the same decisions as before.
* The response crossbar registers its match and drives the grant from those
  registers in the next cycle (see the crossbar description), so no path runs
  from an input port to an output port. A slice and destination pair matched in
  one cycle is left out of the next cycle's match, because its queue may hold
  only the flit that is already granted. ``xbar/rsp_rate`` gives 0.886 flit per
  cycle per slice with it (0.884 before), ``xbar/rsp_saturate`` 0.895 (0.895),
  and the egress pending queue held at most seven flits in both tests. Every
  response reaches its L1 one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 22 12 10 10 46

   * - Unit
     - Cells
     - Macros
     - Slack (ps)
     - Worst path
   * - ``wbl_xbar_req``, registered offer
     - 219,994
     - 0
     - -71.0
     - offer register of an input to the offer pointer of another, depth 36
   * - ``wbl_xbar_req``, offer per slice and parallel picks
     - 221,151
     - 0
     - -55.8
     - ``lock_reg`` of an output to the per-slice request register of an input, depth 36
   * - ``wbl_xbar_rsp``, shallower match
     - 96,032
     - 0
     - -238.7
     - ``s_egress_nonempty[54]`` to ``m_egress_grant_dst[11]``, depth 21
   * - ``wbl_xbar_rsp``, registered match
     - 96,435
     - 0
     - +157.2
     - ``s_egress_nonempty[96]`` to ``match_held_reg[37]``, depth 25

Every row was measured by ``make -C syn synth DESIGN=<unit> NUM_CORES=2``.

The request crossbar still fails by 55.8 ps on 113 endpoints. The worst path
starts at the store lock of an output (``lock_reg``), runs through the channel
round-robin and credit check (635 ps), the tenant pick (to 1,146 ps), the grant
select and its buffers (to 1,421 ps) and the merge of the eight outputs' grants
(to 1,557 ps), and ends at the case select in front of an input's per-slice
request register. The parallel picks took less from the tenant pick than
expected, and the request register now has an AND behind its select. The next
cuts would be to form both cases of the request register before the select and
to register the channel eligibility a cycle ahead. They were not made, because
a run of this unit takes about 30 minutes and no slot was left for it.

Back-to-back response grants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the registered match a slice and destination pair was left out of the
match after its own, so a slice sent one L1 at most one flit every other cycle.
The egress now drives a second flag per destination, ``m_multiple``, set when
the queue holds two or more flits, and a pair matched in one cycle requests
again in the next cycle when that flag is set. The flag is a compare of the
queue count, as ``m_nonempty`` is, and in the crossbar it adds one gate in front
of the offers. In ``xbar/rsp_pair`` every slice sends a line every other cycle
to an L1 of its own, and every slice delivers 1.000 flit per cycle. With the
flag forced low on a copy of the RTL the same test gave 0.486 and failed.
``xbar/rsp_rate`` gives 0.890 flit per cycle per slice (0.886 before) and
``xbar/rsp_saturate`` 0.898 (0.895). At the top level ``top/fig_wb_bw`` gives
8.12 GB/s per slice (5.88 with the pair left out), ``top/fig_l2_hit`` 29 cycles,
and ``top/fig_hit_bw_1tenant`` and ``top/fig_hit_bw_8tenant`` pass with 94.2 and
94.5 percent. The other top-level tests were not run with this change.

When each slice was instead given a line for its one L1 in every cycle, twice
what a channel carries, the slices delivered between 0.68 and 0.94 flit per
cycle. The egress then showed an empty queue in 18 percent of the cycles
because its pending writes, up to all eight, masked the bank of the head. This
limit is in the egress write and read banks, not in the match.

The masked round-robin pick of the crossbar and of ``wbl_drr_arb`` is now one
module, ``wbl_rr_pick``, a prefix or per bit. ``wbl_rr_arb`` keeps its own pick,
because the units that use it were not synthesized again.

The request crossbar was given its one further attempt. Each output checked the
credits of every input before the channel round-robin, so that the tenant pick
started from the eligibility and the round-robin ran beside it, and a second
round-robin without the credit check found the store to lock. The unit then
failed by 77.7 ps on 50 endpoints. The worst path ran from a credit counter
through the eligibility of sixteen inputs and their or (580 ps), the tenant pick
(to 975 ps) and the grant select (to 1,442 ps), which grew with the separate
candidate, to an input's request register. The change was withdrawn, and the
figure of -55.8 ps stands.

Three further units failed alone and were changed in the RTL:

* ``wbl_slice_egress`` prepares every queue's dequeue (the link of its head and
  its count less one) from registers, and the grant only decodes its
  destination and selects. Before, the granted destination selected the head,
  then its link, and the count was decremented before the writes were linked.
* ``wbl_l2_sys`` forms the release check for each number of system writes in
  flight from S5 and S6 (zero to four) from the write-back buffer's sequence
  counts, and the late S5 and S6 flags only select one of the five results. The
  five checks are decoded from the bits of one difference. A first version called
  a function from an ``always`` block inside the tenant loop, and the slang
  frontend of yosys then drove the difference of tenant 0 from all eight tenants
  and stopped in ``alumacc``, while Verilator simulated it correctly.
* ``wbl_l2_commit_pick`` takes the way of a tag write from the presence of the
  line alone. Every tag write of a pick goes to the present way or, for a line
  that is not present, to the victim, so the way no longer waits for the
  decision.

.. list-table::
   :header-rows: 1
   :widths: 24 10 10 10 46

   * - Unit
     - Cells
     - Before (ps)
     - After (ps)
     - Worst path after
   * - ``wbl_xbar_rsp``
     - 97,383
     - +157.2
     - +109.2
     - ``s_egress_nonempty[45]`` to ``match_held_reg[22]``, depth 21
   * - ``wbl_xbar_req``, credits checked first
     - 222,910
     - -55.8
     - -77.7
     - credit counter of an output to the per-slice request register of an
       input, depth 38
   * - ``wbl_slice_egress``
     - 56,251
     - -37.9
     - +55.1
     - ``s_grant_valid`` to ``link_reg``, depth 25
   * - ``wbl_l2_sys``
     - 3,557
     - -26.3
     - +180.6
     - ``sys_accepted_seq[8]`` to ``release_ready[1]``, depth 13
   * - ``wbl_l2_commit``
     - 9,930
     - -40.0
     - -9.9
     - ``s4_header[6]`` (tenant) to ``tag_write_entry[22]`` (owner), depth 17

Every row was measured by ``make -C syn synth DESIGN=<unit> NUM_CORES=2``, the
before figures on the main of that day. ``wbl_l2_commit`` still fails on four
endpoints, all from the slot's tenant through the decision to the owner field of
the tag entry. The owner is the tenant only for an allocation on the victim, and
the same field goes to the MSHR as the entry of every allocation, so it cannot be
taken ahead of the decision as the way was.

``wbl_l2_mshr`` was run again before its change and failed by 36.9 ps on one
endpoint, from ``a_tenant`` to ``a_ok`` (162,409 cells, 22,069 flops). The drain
offer, the state of the queried entry and the allocation choice of every tenant
are now registered with the changes of the cycle forwarded (see the microarchitecture
of the slice, Miss handling), and the module is split into its fill buffer, drain
offer, query, allocation and target-list blocks. The unit then fails by 7.8 ps on 16
endpoints (174,172 cells, 22,447 flops), all from the offered entry (``d_id``)
through the choice of the next offer and the line it holds to the read address of
the 16 fill buffer macros, whose net is driven by one gate in the synthesized
netlist. Two earlier versions failed by 205.1 ps (the buffer line looked up after
the choice) and by 352.4 ps (the line of every entry formed from the buffer state
of the same cycle). ``a_ok`` now has 236.7 ps of slack, and the worst port path is
``c_pop_id`` to ``free_now`` (+51.1 ps).

Slice modules
~~~~~~~~~~~~~

The whole slice fails timing (see above), so the slice figures per module,
each with the 30 percent port budget, hide the paths between its modules.

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 10 50

   * - Module
     - Cells
     - Macros
     - Slack (ps)
     - Measured by
   * - ``wbl_l2_commit``
     - 9,930
     - 0
     - -9.9
     - ``make -C syn synth DESIGN=wbl_l2_commit NUM_CORES=2``
   * - ``wbl_wbb_space``
     - 2,104
     - 0
     - +553.3
     - ``make -C syn synth DESIGN=wbl_wbb_space NUM_CORES=2``
   * - ``wbl_l2_mshr``
     - 159,173
     - 16
     - -67.0
     - ``make -C syn synth DESIGN=wbl_l2_mshr NUM_CORES=2``
   * - ``wbl_axi_mgr``, before
     - 59,040
     - 4
     - -416.6
     - ``make -C syn synth DESIGN=wbl_axi_mgr NUM_CORES=2``
   * - ``wbl_axi_mgr``, requests registered
     - 60,387
     - 4
     - +156.5
     - ``make -C syn synth DESIGN=wbl_axi_mgr NUM_CORES=2``
   * - ``wbl_l2_tags``, before
     - 28,627
     - 32
     - -649.4
     - ``make -C syn synth DESIGN=wbl_l2_tags NUM_CORES=2``
   * - ``wbl_l2_tags``, walk copies and padded rows
     - 31,158
     - 32
     - +271.5
     - ``make -C syn synth DESIGN=wbl_l2_tags NUM_CORES=2``
   * - ``wbl_l2_lookup``
     - 219,385
     - 48
     - +9.4
     - ``make -C syn synth DESIGN=wbl_l2_lookup NUM_CORES=2``
   * - ``wbl_l2_back``
     - 78,734
     - 64
     - -627.5
     - ``make -C syn synth DESIGN=wbl_l2_back NUM_CORES=2``
   * - ``wbl_l2_back``, hierarchical
     - 78,887
     - 64
     - -411.8
     - ``make -C syn synth DESIGN=wbl_l2_back SYNTH_HIERARCHICAL=1 NUM_CORES=2``

Every failing path of ``wbl_l2_commit`` (4 endpoints, 42 before the tag write
way was taken ahead of the decision and 63 before the module was split into its
pick and drain decisions) runs from an input to an output, from the slot
fields at commit (``s4_present``, ``s4_header``) to the tag write
request (``tag_write_entry``) or the channel wake (``m_wake``), and is timed
against 40 percent of the period. Inside the slice the slot fields come from registers of
``wbl_l2_pipe_front`` and the tag write is registered there, so whether the
path fails depends on how much of the remaining 60 percent the front uses, and
this has not been measured. The register paths of the module have 940.6 ps of
slack.

In its first run ``wbl_l2_mshr`` failed on 1,223 endpoints. Its register paths had
402 ps of slack, and every failing path touched a port. The worst (depth 24) runs from
the entry number that the commit stage asks about (``q_id``) through the
96-way selection of the target list heads to ``q_head``, which the commit stage
reads in the same cycle. Inside the slice this path starts and ends at
registers of the front and the commit stage, so it is longer than measured
here, and it must be cut in the RTL before the slice can close. The other groups fail by -144.4 ps
(``installed_reg`` to ``d_amo``) and -52.1 ps (``c_pop_id`` to ``parked_reg``).

The second attempt at the ``q_head`` path registers the head. It is selected a
cycle early from the index that S4 will hold (``q_next_id``, from
``s4_mid_early`` of the front) by reading the four target slots of that entry
and picking the head or the one after it, and is then corrected for the answer,
park or allocation committed in the same cycle (see
``doc/microarchitecture/slice.rst``). ``q_head`` then comes from a flop, and
the late commit signals only drive the last multiplexers before it. The head
fields of every entry (tenant, write-back and atomic flags) are also selected
per entry, so the drain offer (``d_amo``, ``d_tenant``) and the answered
tenant's ``parked_reg`` count take one 96-way selection instead of two. This
version has not been synthesized, so the figure of the path is still the
-313.7 ps of the first attempt.

``wbl_axi_mgr`` failed on 58 endpoints before its change. The worst path
(depth 34) ran from ``s_rd_tenant`` through the space counts to ``shared_reg``,
the worst register path (-97.2 ps, depth 37) from ``out0_slot_reg`` through the
slot lookup of the taken offer to the same register, and the offer round-robin
failed into its own pointer (-15.4 ps) and into ``slot_queued_reg`` (-8.2 ps).
The shared use is now a running count, a freed line enters the counts a cycle
after the take, and the offer requests are registered from the next slot state
(Memory side, Offering fills). The unit then meets timing with
+156.5 ps, worst from ``m_axi_rid`` through the bank of the arriving beat into
``offer_req_reg`` (depth 21). Its register paths have +492.2 ps. The whole
slice has not been synthesized with this change. With it, ``l2mem/miss_bw``
gave 26.45 GB/s and ``l2mem/wb_bw`` 26.99 GB/s, and every l2mem test passed.
``wbl_l2_mem`` was not synthesized before or after.

The lowest-entry choices of ``wbl_l2_mshr`` (the line match, the shared entry for an
allocation, the install and answer drain slots and the line read) were priority
loops over 96 entries, which synthesis keeps as chains. They now go through
``wbl_first_set``, a tree of pairwise merges of depth seven, which gives the same
entry. The drain offer ``d_valid`` also waits for the fill buffer read (see
`MSHR fill buffers`_). ``make -C syn synth DESIGN=wbl_l2_mshr NUM_CORES=2`` was
started on this version and on the version before it, on a machine loaded with
other syntheses. Both were stopped in ABC mapping, the earlier version after 64
minutes there and this one after 25, so no figure was measured for either.

The version with the tree encoders was then run to the end with the same
command. It failed by 16,123.4 ps on 1,073 endpoints, none of them on the
paths above. Every write enable of the fill buffer macros drove the bit mask
pins of every column (520 pins on one gate, which synthesis does not buffer),
so the paths from ``s_fill_id`` and ``fb_id_reg`` into ``wen_in`` and
``wmask_in`` took about 17 ns. The other failures were the drain offer
(``valid_reg`` through the drain encoder, the fill buffer lookup and the read
entry compare to ``d_valid``, -117.3 ps, depth 19) and the freed line
(``c_free_id`` through the selection of ``local_reg`` to ``free_local``,
-66.1 ps, depth 18). Three rounds of changes followed, each measured by
``make -C syn synth DESIGN=wbl_l2_mshr NUM_CORES=2``:

#. ``wbl_rf_1r1w`` gives a column that lies inside one write group the group's
   enable and a constant mask. The drain offer matches the fill buffer read by
   the MSHR entry it was made for instead of the buffer number, and the freed
   line and tenant go through one selection by the freed entry.
#. The freed line and tenant are taken from copies selected a cycle early with
   the head of the queried entry (``q_next_id``), because every commit action
   names the queried entry (checked by ``a_free_queried``). Whether the offered
   drain slot carries buffer data is found by a second encoder over the
   candidates that own a full buffer line, compared with the first, so the
   offer no longer waits for the buffer number. The fill buffer write address
   leaves out the check whether a new line may open, which only gates the
   enable.

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 10 50

   * - Version
     - Cells
     - Macros
     - Slack (ps)
     - Worst path
   * - tree encoders
     - 164,941
     - 16
     - -16,123.4
     - ``s_fill_id[0]`` to ``wen_in`` of a buffer macro, depth 15
   * - first round
     - 154,927
     - 16
     - -384.0
     - ``inflight_reg[60]`` to ``d_valid``, depth 19
   * - second round
     - 159,173
     - 16
     - -67.0
     - ``a_tenant[1]`` to ``a_ok``, depth 18

After the first round the drain offer was worse (-384.0 ps, ``d_with_data``
-328.1 ps), because synthesis built the ownership check from the same gates as
the buffer number, and one of them drove the read address pins of all sixteen
macros (534 ps). The freed line failed by 80.5 ps from ``c_pop_valid`` and the
fill write address by 23.9 ps, where the last gate drove the write address pins
of the sixteen macros (533 ps).

After the second round one endpoint fails: the allocation answer from
``a_tenant`` to ``a_ok`` (-67.0 ps, depth 18, through the tenant's quota and
owned count and the reserved entries of the tenant). It was left alone, because
the allocation and tag-line admission logic was being changed at the same time.
The drain offer has +194.9 ps (``d_local``), the freed entry +58.1 ps
(``free_now``), the fill write address +126.8 ps and the register paths
+108.8 ps. ``slice/*`` and ``slice_smoke/*`` pass on this version, except the
known failure ``slice/atomic_sys_lines``, with the same hit latency (14
cycles), hit throughput (0.998) and miss bandwidth (26.31 GB/s) as before.

Slice pipeline paths
~~~~~~~~~~~~~~~~~~~~

Three paths of the whole-slice run were changed in the RTL of the pipeline and the
egress, and each changed module was synthesized alone before and after. Before is
the main of that day, after is the branch head. Each row was measured by
``make -C syn synth DESIGN=<module> NUM_CORES=2``.

.. list-table::
   :header-rows: 1
   :widths: 30 12 10 12 36

   * - Module
     - Cells
     - Macros
     - Slack (ps)
     - Worst path
   * - ``wbl_slice_egress``, before
     - 45,068
     - 6
     - +2.3
     - ``s_grant_dst`` to ``queued_reg`` (depth 27)
   * - ``wbl_slice_egress``, space flags split
     - 45,814
     - 6
     - +127.6
     - ``s_grant_dst`` to ``head_reg`` (depth 24)
   * - ``wbl_slice_egress``, with the share cap
     - 51,138
     - 6
     - -37.9
     - ``s_grant_dst`` to ``link_reg`` (depth 26)
   * - ``wbl_l2_commit``, before
     - 10,073
     - 0
     - -54.7
     - ``s4_header`` (tenant) to ``tag_write_entry`` (depth 15)
   * - ``wbl_l2_commit``, mode selected in S3
     - 10,235
     - 0
     - -88.1
     - ``s4_be`` to ``tag_write_entry`` (depth 17)
   * - ``wbl_l2_commit``, sector enables reduced in S3
     - 8,889
     - 0
     - -40.0
     - ``s4_header`` (tenant) to ``tag_write_ways`` (depth 16)
   * - ``wbl_l2_pipe_front``, before
     - 19,519
     - 0
     - +305.5
     - ``b_local`` to ``s4_mid_alloc`` (depth 9)
   * - ``wbl_l2_pipe_front``, after
     - 19,064
     - 0
     - +305.5
     - ``b_local`` to ``s4_mid_alloc`` (depth 9)
   * - ``wbl_l2_resp``, before
     - 32,154
     - 0
     - +439.3
     - ``s5_way`` to ``ram_en`` (depth 7)
   * - ``wbl_l2_resp``, after
     - 32,900
     - 0
     - +462.1
     - ``s5_way`` to ``ram_en`` (depth 6)
   * - ``wbl_l2_data``, before
     - 30,902
     - 64
     - +141.4
     - ``addr`` to the address pins of the macros (depth 0)
   * - ``wbl_l2_data``, after
     - 30,902
     - 64
     - +360.9
     - ``rd_way`` to ``rdata`` (depth 9), the address pins +909.1 or more

Egress space flag
  In the whole slice ``cfg_quota`` and ``cfg_check_mode`` reached
  ``space_ok_reg`` of the egress through the commit decision and the reservation
  (-517.6 ps). The egress now forms every outcome of the cycle's reservation from
  registers and lets the reservation select one (Crossbar, Slice egress),
  so a reservation passes a few multiplexers before the flag register. The
  configuration terms on the way are registered: the check mode is selected for
  the slot's tenant in S3 and registered into S4 (``s4_mode``), the quotas enter
  the MSHRs through a register of ``wbl_l2_pipeline``, and the share cap comes
  from the weights through three registers. Alone the unit did not fail on the
  reservation, because its inputs carry only the port budget. With the cap it
  fails by 37.9 ps on 200 endpoints, all from the grant input through the head
  and link registers of the destination queues. That path was not changed and
  had +2.3 ps before, so it is marginal against the input budget, and the 5,300
  cells of the cap moved its mapping. The dequeue was later prepared from
  registers, which gives +55.1 ps (see `Back-to-back response grants`_).

Data RAM address
  The ALU's write flag selected the address of the one multiplexer that drove all
  64 data macros (-737.6 ps in the whole slice). The address of the atomic and S6
  writes is now registered a cycle ahead, once for each group of four macros, and
  the way and enables once per sector (L2 slice, Hazards, squashes and
  bypasses). Every address
  net drives four macro pins, and the write flag only gates the enables of its
  sector. Alone, ``wbl_l2_data`` had its worst path from one address input to the
  64 macros it drove (+141.4 ps), and no address path is among its worst after
  the change. ``wbl_l2_resp`` alone does not show the gain, because its RAM pins
  are ports with the output budget. The whole slice has not been synthesized
  again.

Commit decision
  ``wbl_l2_commit`` fails alone on paths from the slot fields to the tag write
  request, timed against 40 percent of the period. The first attempt selected the
  check mode in S3, which moved the worst path to the byte enables and made it
  worse after mapping. The second reduces the byte enables to the sector masks
  ``s4_be_sectors`` and ``s4_full_sectors`` in S3, which gives -40.0 ps on 42
  endpoints, the worst again from the tenant field, now to the tag write ways.
  After these two attempts the path was left failing with this figure, and the
  tag write way was later taken ahead of the decision, which gives -9.9 ps (see
  `Back-to-back response grants`_). Inside the
  slice the slot fields come from registers and the tag write is registered
  after the port, so the 40 percent budget of the unit run is the only reason
  it fails, and whether it fails in the slice has not been measured.

  The MSHR query from ``u_front/s4_mid`` through the commit decision into the
  write-back space flag was not changed. Its flag end was already registered in
  ``wbl_wbb_space``, and the query itself is a combinational read of the MSHR
  entry that S4 names. Registering it a stage earlier needs the MSHR to correct
  the read for the commit of the same cycle, as was done for the target head, in
  ``wbl_l2_mshr``.

Pick handshake
~~~~~~~~~~~~~~

The worst group of the whole-slice run (-1,126.7 ps, about 2,300 endpoints) ran
from the MSHR drain offer through the slot choice of the pipeline front and the
pick ready into the ingress arbiter, its RAM address and its pick register. The
ingress now keeps its picks in a two-entry skid and runs the arbiter whenever an
entry is free at the start of the cycle, the slot charges are registered before
the deficits, the probe offer is a register, and the store and atomic gaps share
one flop (L2 slice, Slot choice and pick handshake). The pick ready ends at the
control of the skid. Both modules were synthesized alone before (commit af179eb)
and after, each with ``make -C syn synth DESIGN=<module> NUM_CORES=2``. The whole
slice has not been synthesized again.

.. list-table::
   :header-rows: 1
   :widths: 30 12 10 12 36

   * - Module
     - Cells
     - Macros
     - Slack (ps)
     - Worst path
   * - ``wbl_slice_ingress``, before
     - 23,628
     - 6
     - -259.6
     - ``s_squash_tenant`` to ``m_pick_valid`` (depth 5)
   * - ``wbl_slice_ingress``, pick skid
     - 36,895
     - 6
     - -254.3
     - ``s_squash_tenant`` to ``m_pick_valid`` (depth 7)
   * - ``wbl_slice_ingress``, squash registered at the skid
     - 36,751
     - 6
     - +92.0
     - ``entry_slot_reg`` to ``m_pick_slot`` (depth 8)
   * - ``wbl_l2_pipe_front``, before
     - 24,438
     - 0
     - +303.7
     - ``b_local`` to ``s4_mid_alloc`` (depth 7)
   * - ``wbl_l2_pipe_front``, slot hold flop
     - 23,421
     - 0
     - +303.7
     - ``b_local`` to ``s4_mid_alloc`` (depth 7)

Alone, the ingress fails only on the squash input to ``m_pick_valid``, an input
to output path timed against both port budgets, which the skid keeps because a
head of the squashed tenant must not be taken. Its worst path into the RAM address
starts at an arbiter request (+79.0 ps), and the head select reaches
``m_pick_slot`` with +46.7 ps. The skid adds 13,267 cells, most of them the
second copy of the RAM outputs (1,227 bits per entry) and the multiplexer that
selects the head.

The skid now takes the squash from ``squash_valid_reg`` only, and a read of the
squashed tenant taken in the squash cycle is killed in S1 of the pipeline front
(L2 slice, Slot choice and pick handshake). Synthesized alone again with
``make -C syn synth DESIGN=wbl_slice_ingress NUM_CORES=2``, the ingress meets
timing with +92.0 ps, from the skid's slot register to ``m_pick_slot``. The next paths
run from ``s_walk_request`` to a bank RAM address (+142.2 ps) and to
``m_maint_grant`` (+154.3 ps).

Whole slice after the pick handshake
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth DESIGN=wbl_slice NUM_CORES=2`` ran on a copy of main at commit
c18e011, which holds the pick skid, the registered squash, the commit entry and
counter events from flops, but not yet the registered MSHR drain offer, query and
allocation choice, the tag victim slots or the registered tag-cache lookup. The
slice synthesized to 593,535 cells and 136 macros and failed by 881.1 ps on 8,892
endpoints. The group from the drain offer through the pick ready into the
ingress is gone. The failing endpoints, grouped by the module of their start
and of their end:

.. list-table::
   :header-rows: 1
   :widths: 34 26 10 10

   * - From
     - To
     - Endpoints
     - Worst (ps)
   * - ``u_pipeline.u_front/s1_hdr`` (S1)
     - ``u_mem.u_tag_cache``
     - 5,532
     - -881.1
   * - ``u_mem.u_axi_mgr/out0_slot_reg``
     - ``u_mem.u_axi_mgr``
     - 928
     - -516.8
   * - ``u_mem.u_tag_cache/u_history``
     - ``u_mem.u_tag_cache``
     - 41
     - -363.9
   * - ``u_pipeline.u_resp/u_amo``
     - ``u_pipeline.u_mshr``
     - 56
     - -314.9
   * - ``u_pipeline.u_tags/walk_reg``
     - ``u_pipeline.u_tags``
     - 1,696
     - -291.4
   * - ``u_pipeline.u_front/s4_mid``
     - ``u_mem.u_tag_cache``
     - 520
     - -167.7
   * - ``u_mem.u_axi_mgr/out0_slot_reg``
     - ``u_pipeline.u_mshr``
     - 48
     - -136.1
   * - ``u_pipeline.u_front/s4_mid``
     - ``u_mem.u_axi_mgr``
     - 10
     - -109.7
   * - seven smaller groups
     - 
     - 61
     - -64.7 to -12.6

The groups were read from every failing endpoint of the run's ``1_synth.odb``
with ``find_timing_paths`` at WC, one path per endpoint.

The same target ran again at commit 9f5e74c, whose RTL also holds the
registered MSHR drain offer, query and allocation choice, the tag victim slots,
the fresh-line rule and the registered tag-cache lookup (the RTL of the landing).
The slice synthesized to 617,244 cells and 136 macros and failed by 1,129.8 ps
on 9,421 endpoints. The S1 lookup no longer reaches the tag cache, but the
allocation that commit sends to it now does, through the way choice and the
fresh-line state into the fetch hold registers:

.. list-table::
   :header-rows: 1
   :widths: 34 26 10 10

   * - From
     - To
     - Endpoints
     - Worst (ps)
   * - ``u_pipeline.u_front/s4_hdr`` (S4, the tag-cache allocation)
     - ``u_mem.u_tag_cache``
     - 6,411
     - -1,129.8
   * - ``u_pipeline.u_front/s4_hdr``
     - ``u_mem.u_axi_mgr``
     - 11
     - -725.0
   * - ``u_mem.u_axi_mgr/out0_slot_reg``
     - ``u_mem.u_axi_mgr``
     - 911
     - -500.2
   * - ``u_mem.u_tag_cache/u_history``
     - ``u_mem.u_tag_cache``
     - 25
     - -478.6
   * - ``u_pipeline.u_tags/walk_reg``
     - ``u_pipeline.u_tags``
     - 1,696
     - -291.4
   * - ``u_pipeline.u_resp/u_amo``
     - ``u_pipeline.u_mshr``
     - 136
     - -254.5
   * - ``u_mem.u_wbb/u_track``
     - ``u_mem.u_wbb``
     - 27
     - -149.3
   * - ``u_mem.u_axi_mgr/out0_slot_reg``
     - ``u_pipeline.u_mshr``
     - 48
     - -146.6
   * - ``u_pipeline.u_resp/u_amo``
     - ``u_mem.u_wbb``
     - 24
     - -98.9
   * - ``u_pipeline.u_mshr/u_drain``
     - ``u_pipeline.u_mshr``
     - 48
     - -87.1
   * - five smaller groups
     - 
     - 84
     - -54.2 to -21.3

The MSHR drain group is the fill-buffer read address that fails alone by
7.8 ps. That address now comes from a register (see `MSHR target slots`_). The
tag-cache allocation decision is the next change the slice needs: it must be
taken from registers a cycle ahead of the fetch hold, as the S1 lookup now is.

Whole slice after the registered allocation and push
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth DESIGN=wbl_slice NUM_CORES=3`` ran uninterrupted on a copy of main
at commit 0454eef, which holds every change of the sections that follow: the
fill offer outcome, the tag-cache allocation stage, the atomic push from
registers, the write-response free, the MSHR target slots in a register file,
the tag RAM write enables and the module split. It took 21.5 minutes with a
peak of 2.9 GB. The slice synthesized to 563,464 cells and 138 macros (617,244
and 136 before) and failed by 89.5 ps on 54 endpoints, with -1,128.7 ps of total
negative slack. Every group of the two runs above is gone. The failing
endpoints, read as before:

.. list-table::
   :header-rows: 1
   :widths: 34 26 10 10

   * - From
     - To
     - Endpoints
     - Worst (ps)
   * - ``u_ingress/read_reg``
     - ``u_ingress/u_drr/current`` (the deficits)
     - 23
     - -89.5
   * - ``u_mem.u_wbb/u_space/reserve_tenant_reg``
     - ``u_pipeline.u_lookup.u_mshr/u_alloc`` (``id_reg``, ``avail_reg``)
     - 31
     - -47.4

The first group is the ingress eligibility, which depends on the read positions
that this cycle's pick moves, and goes on through the arbiter's grant to the
deficit update (depth 39). Two changes have shortened it (the pick skid and the
registered position one flit ahead), so it is left with this figure. Taking it
from registers needs eligibility computed a cycle ahead for both outcomes of the
pick. The second group runs from the write-back buffer's reserve flags through
the commit's space check into the MSHR allocation choice, which takes the free
of the same cycle (see `MSHR target slots`_). Its best figure is this first one.
The only register arrays over 4,096 bits that this run lists are the AXI
manager's tag fill queue and the egress pending write queue, both with their
reasons in `Register arrays`_.

Fill offer outcome
~~~~~~~~~~~~~~~~~~

In both whole-slice runs two groups start at ``u_mem.u_axi_mgr/out0_slot_reg``, at
9f5e74c one into the AXI manager (911 endpoints, -500.2 ps) and one into the write
address of the MSHR fill buffer macros (48 endpoints, -146.6 ps). The slot of the
offered beat selected ``m_fill_id`` out of the 76 slot registers, the MSHR fill
buffer decoded it into ``m_fill_ready`` and its register-file write address, and
the ready came back through the taken and refused slot state into the
next offer requests (``offer_req_reg``), the round-robin mask and the offer
register. In ``make -C syn synth DESIGN=wbl_axi_mgr NUM_CORES=2``, where each port
keeps 30 percent of the period outside, ``m_fill_id`` arrived 848.1 ps after the
clock (depth 16), and ``m_fill_ready`` took 945.0 ps (depth 21) to reach
``offer_req_reg``.

The offer register now holds the MSHR number, the last flag and the error of the
beat beside its slot, looked up when the beat is loaded. The pipeline's ready loads
only the offer register and the registered outcome of the offer, and the slot state
is updated from that outcome a cycle later (Memory side, Offering fills). The offer
read no longer waits for a take or a refusal. A second beat read while its first is
on offer goes back to the buffer when the first is refused, as it did before. The
line is freed and counted one cycle later than before. ``wbl_axi_mgr_chk`` checks
that half 1 is offered only after half 0 was taken. With the hold-back of half 1
tied off on a scratch copy, ``l2mem/read_pressure``, ``l2mem/random_mix`` and
``l2mem/fill_collect`` failed on that assertion.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14

   * - Figure
     - Before
     - After
     - Target
     - Run
   * - Cells
     - 60,492
     - 62,103
     - 
     - unit synthesis
   * - Worst slack, WC (ps)
     - +170.4
     - +152.5
     - 0
     - unit synthesis
   * - Failing endpoints
     - 0
     - 0
     - 0
     - unit synthesis
   * - ``m_fill_id`` arrival (ps)
     - 848.1
     - 104.4
     - 
     - unit synthesis
   * - ``m_fill_ready`` to a register (ps)
     - 945.0
     - 438.4
     - 
     - unit synthesis
   * - ``l2mem/miss_bw`` (GB/s)
     - 26.45
     - 26.45
     - 25.6
     - unit test
   * - ``slice/perf_miss_bw`` (GB/s)
     - 26.06
     - 26.06
     - 25.6
     - unit test
   * - ``top/fig_miss_bw`` (GB/s)
     - 26.40
     - 26.40
     - 25.6
     - top-level test

The arrival and ready figures were read from the run's ``1_synth.odb`` with
``find_timing_paths`` at WC. After the change the ready ends at the load enable of
the offer data (depth 10), and the worst path of the unit is the one it had
before, from ``m_axi_rid`` through the bank of the arriving beat into
``offer_req_reg`` (depth 23). The whole slice has not been synthesized with this
change. Going by the figures above, the path through the MSHR fill buffer should
shorten by about 1,250 ps, but whether both groups close in the slice is not known.

With the change, every test of ``l2mem``, ``slice`` and ``slice_smoke`` passed
(``python3 scripts/run_tests.py --units l2mem,slice,slice_smoke``), and so did
``top/fig_miss_bw``, ``top/fig_wb_bw`` (6.13 GB/s per slice, as before), the error
tests ``mem_read_error``, ``mem_write_error``, ``dr4_amo_read_error``,
``dr7_tag_store_read_error``, ``probe_errors`` and ``cc_err_status_races``, and
``top/rand_full_mix_b``. The rest of the top-level list was not run.

Tag-cache allocation stage
~~~~~~~~~~~~~~~~~~~~~~~~~~

The three tag-cache groups of the run at 9f5e74c were changed in the RTL of the
tag cache. An allocation now chooses its way in S4, from the ways of its set and
the registered hits of S2 and S3, and registers the choice. It acts in S5 on that
choice, with the allocation of the cycle between forwarded into the S4 choice (see
the memory side description). Tag stores are registered for S5 as well, so S5 still
queues at most one op per cycle. The fill ready depends only on the S5 register
and the join table. The eviction mask that the fetch pick reads is a register, and
the picked way is registered before its tag-line number is read and its address
formed. Two further unit paths were moved: the youngest queued tag store of each
sector is found in S2 and registered, so S3 only selects it for ``m_tcl_tags``,
and the cleaner's tag-line number is read for each candidate before the choice.

Each row was measured by ``make -C syn synth DESIGN=wbl_tag_cache NUM_CORES=2``.
Before is commit dfc98ae, after is the branch head.

.. list-table::
   :header-rows: 1
   :widths: 26 12 12 12 38

   * - Version
     - Cells
     - Slack (ps)
     - Failing
     - Worst path
   * - Before
     - 81,932
     - -606.2
     - 6,516
     - ``s_tca_local`` through the way choice to ``s_tfill_ready``, -487.2 ps
       into the line states, -196.4 ps from the op-queue head to
       ``m_tcl_tags``, -28.8 ps from the cleaner into the op queue
   * - S4 choice and S5 action, merge scan still in S3
     - 87,117
     - -20.2
     - 15
     - op-queue head to ``m_tcl_tags``, ``s_tca_local`` into the S4 choice at
       +1.0 ps
   * - After
     - 87,599
     - +33.5
     - 0
     - ``s_tca_local`` through the S4 way choice into ``q_take_reg``, register
       paths +428.5 ps

The whole slice has not been synthesized with this change. ``make -C syn synth
DESIGN=wbl_l2_mem NUM_CORES=2`` on the branch head gave 209,333 cells and 12 macros
and failed by 435.2 ps on 886 endpoints, and ``wbl_l2_mem`` was not synthesized
before the change. Inside the wrapper the S4 way choice was mapped deeper than in the
unit run and fails from ``s_tca_local`` into ``q_way_reg`` (-435.2 ps, 5 endpoints).
The other tag-cache endpoints start at the cleaner's index (431), at
``cfg_tag_base`` (12, into the tag-read address) and at the registered fetch pick
(6). The remaining endpoints start in the write-back buffer (``s_wbb_push_valid``,
300, and ``b_id_reg``, 24, with the worst register path at -133.6 ps) and in the AXI
manager (``slot_issue_reg``, 39). In the slice the S4 way choice starts at
``s4_hdr`` of the front, after one gate of the commit stage, instead of after the
input delay of 30 percent of the period (521.7 ps) that the unit runs assume.

With this change every test of the l2mem, slice and slice_smoke units passed
(``python3 scripts/run_tests.py --units l2mem,slice,slice_smoke --jobs 2``).
``l2mem/miss_bw`` gave 26.45 GB/s, ``slice/perf_miss_bw`` 26.06 GB/s and
``top/fig_miss_bw`` 26.36 GB/s (26.40 GB/s before). A tag store now reaches the op
queue a cycle later, so ``l2mem/tag_starve_count`` expects the first refused lookup
ten cycles after the store instead of nine.
At the top level, ``fig_miss_bw``, ``fig_l2_hit`` (30 cycles), ``fig_tag_cache``
(96.9 percent), ``dr7_isolation_tag_set`` (1,171 cycles at most), the tag-line
admission tests ``tr1_one_way_tag_set``, ``tr4_sys_tag_store_pending`` and
``tr5_tag_store_then_acquire``, and the tag tests ``dr5_tag_miss``,
``pm_tag_store_shared_tag_line``, ``dr6_wrong_tag_absent``, ``tag_modes``,
``rand_tags``, ``tag_base``, ``pm_sys_tags``, ``cc_tag_store_vs_acquire``,
``fig_tag_check_cost``, ``cc_tag_store_vs_sys_acquire``, ``sr1_noway_fill_tag_wait``,
``dr7_tag_store_read_error``, ``maint_flush_tags``, ``sys_walk_tag_stream`` and
``cc_tag_refetch_hit`` passed with seed 1. ``maint_walk_tag_stream`` failed as listed
in the known failures. The rest of the top-level list was not run.

Atomic result, write responses and ingress eligibility
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three groups of the 9f5e74c run were then changed in the RTL.

* The atomic unit's result valid (``u_pipeline.u_resp/u_amo/u_alu/m_valid``, 220
  endpoints) reached the MSHR allocation, its busy and owned flags and the fill
  count, the chain flags of the write-back buffer, the commit wake, the probe counts
  and the ingress sleep state. Every one of these paths ran through the write-back
  push, whose valid, tenant, line, system flag and atomic flag the result valid
  selected, on a net that also drove the line-wide data and strobe selects. The push
  control and the answer select are now registered a cycle ahead from a copy of the
  ALU's valid chain, and the push data select has its own register. Inside the
  write-back buffer the tail lookup compares both candidate lines and the push
  source picks the result at the end, and the line-wide data and strobe selects take
  the tag push in place of the pipeline's push valid.
* The write response register (``u_mem.u_wbb/u_track/b_id_reg``, 27 endpoints)
  reached the space flags through the system lookup, the found entry's pool and the
  counts. The found entry and its pool are now registered before they free
  anything.
* The read position of an ingress channel (``u_ingress/pos_dist.behind`` and
  ``read_reg``, 24 endpoints) reached the deficit arbiter through a subtraction of
  positions. Eligibility now compares the visible position with the read position
  and with a registered position one flit ahead.

The units were synthesized before and after with ``make -C syn synth
DESIGN=<unit> NUM_CORES=2`` and unchanged port budgets.

.. list-table::
   :header-rows: 1
   :widths: 20 26 26 28

   * - Unit
     - Before
     - After
     - Path of the change
   * - ``wbl_wbb``
     - -279.7 ps, 315 failing endpoints
     - -58.2 ps, 1 failing endpoint
     - worst ``in2reg`` from -279.7 ps (``s_push_valid`` to
       ``wb_pred_valid_reg``) to +143.3 ps, worst ``reg2reg`` from -63.3 ps
       (``b_id_reg`` to the space flags) to +496.0 ps
   * - ``wbl_l2_resp``
     - +462.1 ps
     - +462.1 ps
     - the five push control ports, 5 to 8 cells behind the ALU result valid
       and the held fields (+861.3 ps), now come straight from their own
       registers (+1,114.2 ps)
   * - ``wbl_slice_ingress``
     - +92.0 ps
     - +86.3 ps
     - read position to ``u_drr.current``, +541.2 ps before and +496.6 ps
       after

The one failing path left in ``wbl_wbb`` runs from ``s_push_local`` through the
compare with ``s_gate_local`` to ``m_gate_busy``, input to output inside one
period. It failed before by 83.1 ps from ``s_push_valid``, and it is not part of
this change. Alone, ``wbl_slice_ingress`` flattens the arbiter into the
eligibility and shows no gain on the read-position path, which fails only in the
whole slice. The whole slice has not been synthesized again, so the three groups
are not measured there.

Tag RAM write enables
~~~~~~~~~~~~~~~~~~~~~

``wbl_l2_tags`` alone (``make -C syn synth DESIGN=wbl_l2_tags NUM_CORES=2``)
failed on the same 1,696 endpoints as in the slice, the write enable and the 52
mask pins of each of its 32 register-file macros. The worst register path
(-279.3 ps) ran from ``walk_reg[8]`` through four gates into ``wen_in``, and the
worst input path (-649.4 ps) from ``wr_set[0]``. Of the 1,972 ps of the register
path, 1,713 ps were the last gate, one AO21 cell driving the enable and the whole
mask of its macro (53 pins). A 52-bit row in one write group does not fill the
64-bit column, so ``wbl_rf_1r1w`` drives the column's mask from the enable bit by
bit.

Each bank now holds its own copy of the walk flag and of its walk write, loaded
from the next count and marked ``keep`` so that synthesis does not merge the 32
copies. With the copies alone the register path still failed by 283.2 ps, through
the same gate. Every row is also padded with zeros to 64 bits, so the write group
fills the column, the mask is tied high and the enable drives the macro's enable
pin alone. The unit then has no failing endpoint. Its worst path is the pseudo-LRU
read from ``plru_set`` to ``plru_bits`` (+271.5 ps), the worst register path has
+1,209.1 ps and the worst input path into a macro +653.2 ps. It has 31,158 cells
(28,627 before) and 32 macros. The whole slice has not been synthesized with this
change.

Deficit arbiter
~~~~~~~~~~~~~~~

``wbl_drr_arb`` keeps its quanta, the debt limits of the slice input and the set
of requesters that are backlogged and not stalled in registers, so the refill,
sixteen-round and keep values are formed from registers alone, and the charge
and the grant debit only subtract from the chosen one. Its four round-robin
picks run beside one another and the late requests select one. At the slice
input the choice of whole-line stores due is registered, so the deficits do not
lead into the eligibility, and each channel's two bank addresses and bank use
are formed ahead of the grant. The blocks were synthesized alone with
``make synth DESIGN=<block>``.

.. list-table::
   :header-rows: 1
   :widths: 24 14 14 14 34

   * - Block
     - Commit
     - Cells
     - Worst slack (ps)
     - Worst path
   * - ``wbl_drr_arb`` (eight inputs, debt limit on)
     - daa1380
     - 7,777
     - +142.4
     - ``enable`` to ``grant``
   * - ``wbl_slice_ingress``
     - 25159f0
     - 42,919
     - +31.6
     - ``head_reg`` to ``m_pick_maint``, outside the arbiter
   * - ``wbl_slice``
     - 25159f0
     - 573,194 (8,657 in the ingress arbiter)
     - +54.0
     - inside the AXI manager's offer registers; +167.1 through the arbiter
   * - ``wbl_xbar_req``
     - daa1380
     - 240,142 (4,763 in an output's arbiter)
     - +175.3
     - ``m_pop`` register of an output to ``s_flit_ready``

An arbiter that refilled by as many rounds as the nearest requester needed took
16,840 cells alone, so the refill adds one round or sixteen at once.

Module split
~~~~~~~~~~~~

``wbl_l2_pipeline`` and ``wbl_l1`` were split along their functions, with every
instance moved whole. In the slice, ``u_pipeline.u_front``, ``u_tags`` and
``u_mshr`` now sit under ``u_pipeline.u_lookup``, and ``u_commit``, ``u_sys``,
``u_resp`` and ``u_data`` under ``u_pipeline.u_back``. In the L1, ``u_miss``,
``u_tgt`` and ``u_rsp`` sit under ``u_return``. The tables of this chapter keep the
instance names of the runs they come from.

``make -C syn synth DESIGN=wbl_l1 NUM_CORES=2`` after the split gave 166,821 cells
and 42 macros with no failing endpoint. The worst path (+27.4 ps) runs from an
install slot's entry (``u_return.u_miss/read_entry``) to ``s_req_ready``, and the
worst register path (+57.2 ps) from the same register into the scope engine's
request counts, the paths named in `Results`_ for the whole L1. Alone,
``wbl_l1_return`` (``make -C syn synth DESIGN=wbl_l1_return NUM_CORES=2``, 109,702
cells and 8 macros) fails by 8.9 ps on 6 endpoints, all from ``s_xrsp_flit`` to
``acked_warp``, an input to output path timed against 40 percent of the period.
Inside the L1 that path ends at registers of the scope engine, and the whole L1
meets timing.

The pipeline itself was not synthesized after the split, only its two halves
(table in `Slice modules`_). ``wbl_l2_lookup`` has no failing endpoint. Its worst
path runs from ``query_id`` to ``free_now`` (+9.4 ps, input to output), and the
worst register path from the MSHR drain offer to the fill buffer's read address
(+22.6 ps). ``wbl_l2_back`` synthesized flat fails by 627.5 ps on 536 endpoints,
512 of them the address pins of the 64 data macros. There one cell drives an
address bit of all 64 macros, because the per-group address registers of
``wbl_l2_resp`` are merged once the flat netlist is optimized. Synthesized
hierarchically, as the slice is (``SYNTH_HIERARCHICAL=1``), it has 78,887 cells and
that group is gone (worst register path +162.2 ps). It then fails on 21 endpoints,
all at its ports: from ``sys_accepted_sequence`` to ``m_wake`` (-411.8 ps, input to
output) and into the release targets of ``wbl_l2_sys`` (-13.2 ps), and from the
atomics ALU's ``m_valid`` to ``m_wake`` (-236.5 ps). The last is the group from
``u_pipeline.u_resp`` into ``u_ingress`` that the whole slice already fails.

Slice area by module
~~~~~~~~~~~~~~~~~~~~

The whole-design ``make synth`` started on main at commit
``2231da9`` before any of the timing changes listed above, synthesized
``wbl_slice`` hierarchically with 603,086 cells, of which 81,175 are flops.
The figures below are each module's own cells and flops from that run's
``synth_stat.txt`` (reports folder of ``wbl_slice``), without its children.
RAM macros are not included.

.. list-table::
   :header-rows: 1
   :widths: 24 44 14 14

   * - Module
     - Instance
     - Cells
     - Flops
   * - ``wbl_l2_mshr``
     - u_pipeline.u_mshr
     - 210,864
     - 29,924
   * - ``wbl_tag_cache``
     - u_mem.u_tag_cache
     - 55,651
     - 4,825
   * - ``wbl_slice_egress``
     - u_egress
     - 44,852
     - 5,079
   * - ``wbl_wbb_track``
     - u_mem.u_wbb.u_track
     - 38,064
     - 4,872
   * - ``wbl_axi_mgr``
     - u_mem.u_axi_mgr
     - 34,087
     - 6,049
   * - ``wbl_l2_data``
     - u_pipeline.u_data
     - 30,838
     - 0
   * - ``wbl_l2_tags``
     - u_pipeline.u_tags
     - 29,364
     - 3,850
   * - ``wbl_fifo``
     - u_mem.u_axi_mgr.u_tag_fifo
     - 22,457
     - 4,170
   * - ``wbl_slice_ingress``
     - u_ingress
     - 21,141
     - 2,834
   * - ``wbl_l2_pipe_front``
     - u_pipeline.u_front
     - 20,185
     - 6,071
   * - ``wbl_l2_resp``
     - u_pipeline.u_resp
     - 16,494
     - 2,504
   * - ``wbl_wbb``
     - u_mem.u_wbb
     - 13,746
     - 2,313
   * - ``wbl_l2_amo``
     - u_pipeline.u_resp.u_amo
     - 11,068
     - 522
   * - ``wbl_tag_ops``
     - u_mem.u_tag_cache.u_ops
     - 9,035
     - 940
   * - ``wbl_fifo``
     - u_mem.u_wbb.u_beat_fifo
     - 7,664
     - 1,749
   * - ``wbl_l2_amo_slots``
     - u_pipeline.u_commit.u_slots
     - 6,200
     - 1,152
   * - ``wbl_tag_fetch``
     - u_mem.u_tag_cache.u_fetch
     - 3,344
     - 545
   * - ``wbl_atomic_alu``
     - u_pipeline.u_resp.u_amo.u_alu
     - 3,149
     - 487
   * - ``wbl_l2_commit``
     - u_pipeline.u_commit
     - 2,997
     - 1,511
   * - ``wbl_drr_arb``
     - u_ingress.u_drr
     - 2,821
     - 189
   * - ``wbl_fp32_add``
     - u_pipeline.u_resp.u_amo.u_alu.u_fp32_add
     - 2,432
     - 174
   * - ``wbl_rr_arb``
     - u_mem.u_tag_cache.u_fetch.u_arb
     - 2,398
     - 128
   * - ``wbl_wbb_space``
     - u_mem.u_wbb.u_space
     - 2,080
     - 180
   * - ``wbl_l2_sys``
     - u_pipeline.u_sys
     - 2,023
     - 184
   * - ``wbl_slice_probe``
     - u_pipeline.u_probe
     - 1,807
     - 200
   * - ``wbl_l2_commit_pick``
     - u_pipeline.u_commit.u_pick
     - 1,597
     - 0
   * - ``wbl_rr_arb``
     - u_mem.u_axi_mgr.u_read_arb and u_offer_arb, each
     - 1,337
     - 76
   * - ``wbl_axi_issue``
     - u_mem.u_axi_mgr.u_issue
     - 1,094
     - 225
   * - ``wbl_tag_lookup``
     - u_mem.u_tag_cache.u_lookup
     - 741
     - 116
   * - ``wbl_tag_history``
     - u_mem.u_tag_cache.u_history
     - 667
     - 99
   * - ``wbl_l2_commit_drain``
     - u_pipeline.u_commit.u_drain
     - 564
     - 0
   * - ``wbl_slice``
     - glue of the top module
     - 795
     - 131

The MSHR file takes a third of the slice. Each of its 96 entries is matched against
the line of the request being looked up, and it held the eight fill buffers of
1,024 bits in flops at that commit. The fill buffers have since moved into a
register file (see `MSHR fill buffers`_), which removes 8,192 of its flops and
their multiplexers, and so have the 384 target slots of 28 bits (see `MSHR target
slots`_). The remaining entry state and the match logic are kept in flops,
because every entry is matched in one cycle.
The write tracking table and the egress follow. The tag FIFO of the AXI manager
(eight rows of 520 bits) is in flops because it is pushed and popped in one
cycle. The breakdown of ``wbl_l1`` follows.

L1 area by module
~~~~~~~~~~~~~~~~~

The same run synthesized ``wbl_l1`` with 221,737 cells, of which 34,045 are
flops, and met 575 MHz with +47.2 ps. Each module's own cells and flops:

.. list-table::
   :header-rows: 1
   :widths: 24 44 14 14

   * - Module
     - Instance
     - Cells
     - Flops
   * - ``wbl_fifo``
     - u_out.u_queue
     - 52,554
     - 9,770
   * - ``wbl_l1_miss``
     - u_miss
     - 30,256
     - 3,627
   * - ``wbl_l1_ack``
     - u_rsp.u_ack
     - 26,439
     - 4,519
   * - ``wbl_l1_tags``
     - u_lookup.u_tags
     - 26,004
     - 2,304
   * - ``wbl_l1_lbuf``
     - u_miss.u_lbuf
     - 24,666
     - 3,224
   * - ``wbl_l1_tgt``
     - u_tgt
     - 22,768
     - 2,919
   * - ``wbl_l1_pipe``
     - u_lookup.u_pipe
     - 13,049
     - 3,866
   * - ``wbl_l1_data``
     - u_lookup.u_data
     - 6,631
     - 1,026
   * - ``wbl_l1_scope``
     - u_scope
     - 5,434
     - 725
   * - ``wbl_l1_commit``
     - u_lookup.u_pipe.u_commit
     - 4,159
     - 216
   * - ``wbl_l1_rsp``
     - u_rsp
     - 3,489
     - 1,181
   * - ``wbl_l1_out``
     - u_out
     - 3,460
     - 662
   * - ``wbl_l1_tag_check``
     - u_lookup.u_pipe.u_tag_check
     - 1,931
     - 0
   * - ``wbl_l1_free``
     - u_tgt.u_free
     - 438
     - 1
   * - ``wbl_l1_decode``
     - u_lookup.u_pipe.u_decode
     - 310
     - 0

In that run the outgoing descriptor queue took a quarter of the L1, as eight
rows of 1,220 bits in flops with a read multiplexer on every bit. Its payload
has since moved into a register file, and the valid bits of the tag array are
cleared set by set (see `L1 request queue`_). The figures above have not been
measured again, because the whole L1 is synthesized only in the whole-design
run.

Register arrays
~~~~~~~~~~~~~~~

``make synth`` first lists the unpacked arrays of the unit over 4,096 bits in
``wbl_arrays.txt``, because ``--no-implicit-memories`` maps them to registers
without the flow's memory check. The L1 line buffers (32 x 1024 bits) were such
an array and are now RAM (see `L1 line buffers`_). The arrays that remain, from
``make synth-arrays`` on ``wbl_l1``, ``wbl_xbar_rsp`` and ``wbl_slice``, are
kept in registers for the reasons given:

.. list-table::
   :header-rows: 1
   :widths: 14 30 8 8 8 32

   * - Unit
     - Array
     - Rows
     - Width
     - Bits
     - Reason
   * - ``wbl_xbar_rsp``
     - ``out_flit_reg``
     - 16
     - 554
     - 8,864
     - Output registers, every row is loaded and driven every cycle.
   * - ``wbl_xbar_rsp``
     - ``in_flit_reg``
     - 8
     - 554
     - 4,432
     - Input registers, every row is loaded and read every cycle.
   * - ``wbl_slice``
     - ``u_egress.pending_flit_reg``
     - 8
     - 554
     - 4,432
     - Pending write queue of the egress, two flits pushed and two read in one
       cycle.
   * - ``wbl_slice``
     - ``u_mem.u_axi_mgr.u_tag_fifo.mem``
     - 8
     - 520
     - 4,160
     - Tag fill queue, 64 bits over the limit. As ``wbl_rf_1r1w`` it would
       take nine ``fakeregfile_64x64`` macros with 8 of their 64 rows used
       (11 percent of their bits), 2,107 um2 before halos against 1,213 um2
       for its 4,160 ``DFFHQNx1`` flops, and its registered read would delay
       every tag fill by a cycle.

The MSHR fill buffers, the MSHR target slots (``u_pipeline.u_mshr.tgt_reg``,
384 x 28 bits) and the L1's outgoing request queue (``u_out.u_queue.mem``, 8 x
1,220 bits) were listed here until they moved into register files (see `MSHR
fill buffers`_, `MSHR target slots`_ and `L1 request queue`_).
``make -C syn synth-arrays DESIGN=wbl_l2_mshr`` now lists no array.
``make -C syn synth-arrays DESIGN=wbl_l1_out`` now lists no array. The slice
rows are those that ``make synth DESIGN=wbl_slice`` listed at commit 0454eef
(see `Whole slice after the registered allocation and push`_).

The target table of ``wbl_l1_tgt`` stays in registers. Its 64 slots hold 31
bits of payload each (1,984 bits) and 14 bits of state that are matched or
updated every cycle (896 bits), 2,880 bits in all, which is below the limit.
