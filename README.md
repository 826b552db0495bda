# Warbler-L2

Warbler-L2 is a tag-checked, scope-coherent GPU memory hierarchy for sixteen
streaming multiprocessors: sixteen 64 KB sectored L1 data caches, a request and a
response crossbar with one virtual channel per tenant, and eight 512 KB L2 slices,
each with its own allocation-tag cache and AXI4 memory port. It serves up to eight
isolated tenants with a 4-bit memory tag on every 32-byte granule. The RTL is
Verilog-2005 for one 575 MHz clock, with ASAP7 as the reference flow.

```
 SM 0..15 --> wbl_l1 x16 --> wbl_xbar_req 16x8 --> wbl_slice x8 --> AXI4 x8
          <------------------ wbl_xbar_rsp 8x16 <------'
 APB  ------> wbl_ctrl (wbl_tenant_mgr, wbl_fault_unit) --> irq_fault[7:0], irq_error
 host ------> wbl_probe_router --> probe engine in every slice
```

## Features that work

- L1 per SM: 128 B lines in four sectors, 4 ways, 32 miss entries with sector
  merging and line buffers in single-port RAM (two banks per sector), write-through
  without allocation, stale marking of miss entries on writes and acquires, 6-cycle
  hits, tag checks against the L1's tag copy in OFF, SYNC and ASYNC modes, one tenant
  per SM with drain and flash invalidate on a switch. A missing load takes two L1
  pipeline slots, its request and its install. A malformed request is caught at the
  port and answered REQ_ERROR with no marker, drain or write count.
- Scope engine in the L1: per-warp write counters, release stores, tag stores,
  atomics and fences at CTA, GPU and SYS scope with one release marker per slice,
  GPU-scope acquire loads checked at the slice with a flash invalidate, and the
  system-acquire marker round that a SYS-scope acquire sends before its invalidate.
  While one warp's acquire waits for its markers, other warps' fills and
  acknowledgments pass it.
- Atomics at the SM port: forwarded to the slice on the tenant's channel, with
  invalidation of the touched sector, stale marking, the warp's write count, release
  and acquire semantics, and REQ_ERROR for a malformed atomic.
- Request crossbar with credits per (slice, tenant) channel, 12-flit channel buffers,
  per-tenant deficit round-robin at every output, the flit selected one cycle after
  the grant, and a lock that keeps a two-flit store from starving. Each input shows the
  outputs a registered offer, so every output arbitrates from registers. Response
  crossbar with a separable allocator. The slice egress caps each tenant's use of its
  shared pool from the weights, so a tenant holding the pool leaves every other tenant
  its weight share of response flits.
- L2 slice: ingress buffers in RAM with deficit round-robin over tenants and a charge
  for every pipeline cycle, an eight-stage pipeline with commit as the single point of
  state change, squash and replay, 96 MSHRs (four reserved per tenant, 64 shared under
  quota), way masks and ownership on every fill, write-around of partial stores,
  store tag checks before commit, tag-only MSHRs, system-attribute lines written
  through, and system release markers acknowledged from per-tenant sequence counters
  of the system write-throughs. A marker also waits for the write response of every
  system atomic of its tenant parked before it. The MSHR fill buffers are a
  one-read one-write register file.
- System scope in the slice: the system-acquire marker flips the tenant's system
  epoch, so its older system lines miss, marks its pending system MSHRs stale (they
  answer what is parked and are not installed), and starts a per-tenant walk that
  clears the old lines one set per step, each step a pick of that tenant in the
  round-robin. A further marker of the tenant waits for its walk. SYS-scope acquire
  loads of system lines always read memory and are tag-checked at the slice.
- Host probe: `wbl_probe_router` routes each probe by the address hash to its slice
  and answers in any order, with several outstanding. It holds four waiting probes per
  slice, so a host with at most eight probes outstanding to each slice is not held up by a
  full slice. The slice's probe engine orders the
  probe behind the line's pending fill, writes a dirty line back, and answers once
  every earlier write of the line has its AXI response (BUS_ERROR on a write error).
- Maintenance: flush and invalidate by tenant, by address range or of the whole
  cache from registers (`MAINT_*`, 0x100 to 0x118), one set per round-robin pick of
  the walker, done when all eight slices have finished and every write they caused
  has its AXI response. A flush also writes back the dirty tag lines that cover its
  selection. While the walker is on a set, requests to selected lines there get no
  new way, which bounds the walk. After four stale tries in a row at one set, by the
  maintenance walk or a system-acquire walk, new requests to that set are replayed
  until a step reads it current.
- Far atomics in the slice (integer and FP32 add): hits through the ALU, misses parked
  on the line's MSHR with their operands (eight operand slots per slice) and performed
  in park order on the fill, a fill without a way performed on the fill data and
  written around (later requests to the line wait until the result is in the
  write-back buffer), atomics on system lines written through, no update on a tag
  mismatch, and the element sector's allocation tag in the answer.
- Memory side per slice: tag cache indexed by a fold of the tag-line number, so
  strided streams spread over its sets, with a per-tenant pending limit, dirty tag
  lines written back through a pool taken in queue order and op-queue room claimed
  in rounds over the tenants, write-back buffer with write tracking, AXI4 manager
  whose RREADY never waits on the pipeline.
- Lines shared by tenants: a line with dirty sectors is never treated as an old
  system line, so neither a walk, a stale MSHR nor a system acquire load drops
  another tenant's data in it.
- APB4 registers for the configuration, shadow way masks, weights and quotas applied
  per tenant once every L1 and slice reports the tenant idle, 64-bit hit, miss and
  fault counters, fault queues of 32 records per tenant with overflow counts and
  interrupts, write-error status. C header in `sw/include/wbl_regs.h`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL by unit, one `.f` list per unit, `rtl/wbl.f` for the whole block |
| `dv/` | unit testbenches, top-level testbench, bound checkers with cover points, reference model, mutant table, proofs, coverage exclusions, gate-level testbenches |
| `doc/` | interface specification, microarchitecture, protocol models, review, test plan |
| `model/` | Murphi models of the scope protocol and of the slice pipeline |
| `syn/` | the OpenROAD flow by unit and for the whole design (one config, one SDC) |
| `sw/include/` | C register header |

## Running

| command | what it does |
|---|---|
| `make ci` | `make check` and the mutant rows marked `ci` on one pool of job slots; each row starts once its testbench is built and reuses its objects |
| `make check` | `make lint`, `make elab`, `make formal` and `make test` with coverage on one pool of job slots, then the coverage report |
| `make lint` | Verilator `-Wall` and slang on the behavioural and the ASAP7-macro builds |
| `make elab` | Yosys on `wbl_top` (L1 and slice as black boxes), `wbl_l1` and `wbl_slice`, in parallel; fails on a latch, loop, undriven or multiply driven net |
| `make test` | builds every unit testbench and the top level with Verilator and runs the test lists |
| `make coverage` | the tests with line, branch and cover-point coverage, merged by `verilator_coverage` and reported per unit by `scripts/coverage.py` against 90% (exclusions in `dv/coverage_exclusions.txt`) |
| `make mutants` | runs the deliberate test bugs of `dv/mutants/mutants.tsv` marked `ci` on their own |
| `make formal` | every SymbiYosys proof of `dv/formal/*.sby`, two at a time; fails on a failed or undecided proof |
| `make model` | rumur on both Murphi models (Debian package `rumur`; not run in CI) |
| `make synth DESIGN=<module>` | OpenROAD flow synthesis and timing of one unit (not run in CI) |
| `make synth` | every distinct block of `wbl_top` through the same synthesis once, then `wbl_top` over their abstract views, with a table of the whole design (not run in CI) |
| `make pnr DESIGN=<unit>` | the stock OpenROAD flow through its final report, with the sign-off figures of `syn/signoff.tcl` (not run in CI) |
| `make gates DESIGN=<unit>` | the unit's netlist from unknown state in Icarus with the ASAP7 cell models; every control output must be known after reset (not run in CI) |

The test command is `make ci`, which CI (`.ci/run`) calls after installing
`softfloatpy` from PyPI for the FP32 vectors; `make check` is the same without the
mutant rows. Verilator 5.052 (the top testbench builds the L1 as a hierarchical
block with that version's internal options), slang, Yosys 0.69, SymbiYosys with
Yices and Python 3 must be on the path.

## Measured results

Each figure is printed by `make check` (or `make ci`) as a `FIGURE` line of the
named test.

| figure | target | measured | test |
|---|---|---|---|
| L1 hit latency | 6 cycles | 6 cycles | `top/fig_l1_hit`, `l1/hit_latency` |
| Unloaded L2 hit at the SM port | at most 36 cycles | 28 cycles | `top/fig_l2_hit` |
| Tag-check cost of an L2 hit (SYNC acquire against unchecked) | at most 2 cycles | 0 cycles | `top/fig_tag_check_cost` |
| Hit throughput, one tenant on 16 SMs | at least 85% of 64 B/cycle per slice | 94.6% | `top/fig_hit_bw_1tenant` |
| Hit throughput, eight tenants of two SMs | at least 85% | 95.3% | `top/fig_hit_bw_8tenant` |
| Hit throughput of one slice, eight tenants | at least 0.85 flit/cycle | 0.998 | `slice/perf_hit_tput` |
| Victim share beside seven all-miss aggressors | at least 90%, p99 hit at most 120 cycles | 99.7% to 99.9%, p99 at most 69 cycles; a victim on one SM 64.0% (missed) | `top/fig_isolation`, `top/fig_isolation_nine_sm` |
| Victim share beside aggressors repeating loads to lines they miss | at least 90%, p99 at most 120 cycles | 99.8%, p99 41 cycles | `top/dr9_duplicate_miss` |
| Miss bandwidth of one slice at 300 ns | at least 25.6 GB/s | 26.20 GB/s | `slice/perf_miss_bw` |
| Miss bandwidth of one slice at 300 ns, from the SM ports | at least 25.6 GB/s | 22.08 GB/s (missed) | `top/fig_miss_bw` |
| Memory side alone, line reads at 300 ns | at least 25.6 GB/s | 26.45 GB/s | `l2mem/miss_bw` |
| Write-back bandwidth, one tenant, 300 ns, memory side alone | reported | 26.99 GB/s | `l2mem/wb_bw` |
| Write-back bandwidth per slice from the SM ports, dirty evictions, 300 ns | reported | 8.12 GB/s (8.05 the lowest slice) | `top/fig_wb_bw` |
| Tag-cache hit rate, sequential stream | at least 95% | 96.9% | `top/fig_tag_cache`, `l2mem/tag_hit_rate` |
| System acquire of one tenant while seven saturate its slice | bound from the tenant's weight (2,576 cycles) | 2,062 cycles | `top/fig_sys_acquire_loaded` |
| Response crossbar, all 16 destinations busy | at least 0.85 flit/cycle per slice | 0.884 | `xbar/rsp_rate` |
| One tenant channel through the request crossbar | one flit per cycle | 1.000 | `xbar/req_rate` |

Synthesis at 575 MHz (ASAP7 slow corner, before placement, no wire load), as listed
in `doc/implementation.rst`. `make synth` ran every distinct block of `wbl_top` once
through the synthesis of `make -C syn synth DESIGN=<block> NUM_CORES=2` and then
`wbl_top` over abstract views of the blocks. The blocks have no timing model at the
top, so a path between two blocks is timed only against the port budgets of each.
That run was made on an earlier main, before the slice's write-back space flag,
MSHR head and AXI manager changes and the L1 timing changes, and was restarted
block by block rather than run once uninterrupted:

| block | instances | cells | macros | worst slack |
|---|---|---|---|---|
| `wbl_slice` | 8 | 589,664 | 152 | -1,266.7 ps |
| `wbl_l1` | 16 | 218,576 | 24 | -223.4 ps |
| `wbl_xbar_req` | 1 | 220,654 | 0 | -214.4 ps |
| `wbl_xbar_rsp` | 1 | 96,024 | 0 | -198.2 ps |
| `wbl_ctrl` | 1 | 26,690 | 2 | +202.3 ps |
| `wbl_probe_router` | 1 | 433 | 0 | +397.4 ps |
| whole design | | 8,558,333 | 1,602 | -1,266.7 ps |

Later single-block runs of `make -C syn synth DESIGN=<block> NUM_CORES=2`: the whole
`wbl_slice` of the current RTL has 603,386 cells and 152 macros and fails by 977.6 ps
(from the AXI manager's offer slot into its shared count, 55 levels; the ALU result
into the data RAMs, and `cfg_quota` and `cfg_check_mode` into the egress space flag,
also fail); the whole `wbl_l1` after its timing changes meets 575 MHz with +47.2 ps
(221,737 cells, 24 macros); `wbl_wbb_space` +553.3 ps (was -409.6), `wbl_l2_commit` -46.7 ps (was -67.3),
`wbl_slice_ingress` +91.6 ps, `wbl_xbar_req_output` +185.8 ps, `wbl_l2_mshr` -313.7 ps
(before its second change).

Layout runs one unit at a time through `make -C syn pnr DESIGN=<unit> NUM_CORES=2`,
with port delays counted from a register's clock pin so that they carry the clock
tree's insertion delay, and with the port budgets of `doc/implementation.rst`, whose
two ends add up to one period at every boundary between blocks. No unit has been
routed to sign-off. `wbl_probe_router` passed CTS with no hold buffer and after
global routing had +223.9 ps setup and +32.9 ps hold slack over both corners
(`make -C syn pnr DESIGN=wbl_probe_router NUM_CORES=2 CORE_UTILIZATION=40`), but its
474 pins crowd a 25 um core and detailed routing was stopped with 564 violations
after its first pass. The unit now takes 10 percent utilization, and that run was
stopped in placement. `wbl_slice_ingress` was stopped in global placement before
CTS. No other unit, and none of the four blocks over 40,000 cells, has been placed. The
synthesized netlists of `wbl_probe_router` and `wbl_slice_ingress` leave reset from
unknown state with every control output known (`make gates DESIGN=<unit>`).

## Known issues

Features not built:
- The coverage target, and the formal target beyond the one equivalence proof of
  `make formal`.

Failing tests (listed in `dv/known_failures.txt`, run by `make check` and reported, not
counted as failures):
- `top/fig_miss_bw`: 22.08 GB/s against 25.6 from the SM ports. The limit is in the
  slice, not upstream (11.7 of 12 channel credits in use, the L1s at 13 of 32 miss
  entries): a load whose tag line is refused because its tenant already has one
  pending in that tag-cache set puts the whole channel to sleep for a tag fetch, and
  tag-RAM write slots and line gaps take 12% and 14% of the pipeline slots.
- `top/fig_isolation_nine_sm`: a victim tenant on one SM receives 64.0% of its share.
  A missing load takes two L1 pipeline slots (its request and its install), which at
  best equals the victim's offered half line per cycle. One slot would need a tag
  array that an install can write while a request reads it.
- `top/dr7_isolation_tag_set`: a victim miss in a tag-cache set that aggressors keep
  full of dirty tag lines took 3,262 cycles against the test's bound of 2,000.

Other weaknesses:
- Timing misses, listed above: the whole slice (-977.6 ps) and the crossbars. In the
  slice the AXI manager's offer-slot path into its shared count fails after two
  changes, one gate in `wbl_l2_resp` drives the address pins of all 64 data RAMs, and
  `wbl_slice_egress` still forms its space flag from the commit decision and the
  configuration in the same cycle. The `wbl_xbar_req` path from the registered pop through another output's
  arbitration failed after three attempts, and the `wbl_xbar_rsp` path was not
  examined.
- The top testbench builds the L1 as a hierarchical block with the internal options
  that Verilator 5.052's own hierarchical mode uses, so it is tied to that version.
  The slice cannot be built the same way while `top/inv_mshr_reserved` reads the
  slice's MSHR valid bits.
- The split of the commit stage was compared with the old module by a bounded
  Yosys check of six cycles after reset, and by the tests; the inductive proof did
  not close.
- The tag write-back pool bound is counted in write round trips, so it depends on
  memory latency and on the data write-backs on the W channel. Retries of the
  maintenance walk on a set kept stale by a stream of tag writes are not bounded,
  and the walk bound has no directed test.
- A tenant's requests to another tenant's copy of a line in its system window read
  the clean sectors from memory every time. The message-level model has one tenant,
  so shared lines are not model-checked, and `top/sys_shared_line` was not run
  against the RTL from before the fix.
- On a line without a way nothing parks behind an atomic, because the fill buffer is
  not updated with its result; later requests wait at commit until the result is in
  the write-back buffer, then miss again and read memory behind the write-around.
- A malformed request with release semantics sends its release markers before it is
  answered REQ_ERROR. While a SYS-scope acquire waits for its markers, other answers of
  the same kind (fills, or acknowledgments) wait behind it.
- The egress rule (two flits per tenant and 16 shared) lets one tenant take the
  shared pool, and the specification does not state the rate another tenant then
  keeps. `top/dr13_fill_egress_full` cannot see at the ports that the share is full.
  `top/sr3_two_flit_store_starve` may pass without the credit lock, because the
  round-robin pointer stays on the waiting store (the unit test `xbar/store_lock`
  fails without it).
- `sys_msg_pass_to_host` cannot see a release that skips the wait for write
  responses, because the AXI memory model writes data when W is accepted.
- Mutants: 30 rows, 27 run in CI and all killed. Row 30 is proved equivalent under
  its reset assumption by `make formal` (unbounded, SymbiYosys rather than eqy or
  mcy), and rows 18 and 23 are waived as equivalent, with the reason in the table.
- `make model` was not run on the current protocol; the message-level model takes
  close to the five-minute limit on a loaded machine.
- Files past the house limit of about 600 lines, counting their port lists:
  `wbl_l2_pipeline` (836, nearly all wiring), `wbl_l2_mshr` (677), `wbl_l2_commit`
  (665, mostly wiring), `wbl_l1` (664, nearly all wiring), `wbl_tag_cache` (654),
  `wbl_l1_miss` (639), `wbl_l2_commit_pick` (621) and `wbl_tenant_mgr` (605).
- CI time: the last `.ci/run` on a clean clone took 989 s (16.5 minutes) on eight
  cores here, while a synthesis shared the machine, with 5,154 CPU seconds in all
  (builds 1,685, tests 1,596, lint, elaboration and the proof 223, mutant rows
  1,651), so the ten-minute aim is missed and a two-core machine would take about
  43 minutes at best. The top-level build takes about 990 CPU seconds, and mutant
  row 25 alone about 570, because its fault hangs its test until the watchdog.
