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
  per SM with drain and flash invalidate on a switch.
- Scope engine in the L1: per-warp write counters, release stores, tag stores,
  atomics and fences at CTA, GPU and SYS scope with one release marker per slice,
  GPU-scope acquire loads checked at the slice with a flash invalidate, and the
  system-acquire marker round that a SYS-scope acquire sends before its invalidate.
- Atomics at the SM port: forwarded to the slice on the tenant's channel, with
  invalidation of the touched sector, stale marking, the warp's write count, release
  and acquire semantics, and REQ_ERROR for a malformed atomic.
- Request crossbar with credits per (slice, tenant) channel, 12-flit channel buffers,
  per-tenant deficit round-robin at every output, the flit selected one cycle after
  the grant, and a lock that keeps a two-flit store from starving. Response crossbar
  with a separable allocator.
- L2 slice: ingress buffers in RAM with deficit round-robin over tenants and a charge
  for every pipeline cycle, an eight-stage pipeline with commit as the single point of
  state change, squash and replay, 96 MSHRs (four reserved per tenant, 64 shared under
  quota), way masks and ownership on every fill, write-around of partial stores,
  store tag checks before commit, tag-only MSHRs, system-attribute lines written
  through, and system release markers acknowledged from per-tenant sequence counters
  of the system write-throughs.
- System scope in the slice: the system-acquire marker flips the tenant's system
  epoch, so its older system lines miss, marks its pending system MSHRs stale (they
  answer what is parked and are not installed), and starts a per-tenant walk that
  clears the old lines one set per step, each step a pick of that tenant in the
  round-robin. A further marker of the tenant waits for its walk. SYS-scope acquire
  loads of system lines always read memory and are tag-checked at the slice.
- Host probe: `wbl_probe_router` routes each probe by the address hash to its slice,
  several outstanding, answers in any order. The slice's probe engine orders the
  probe behind the line's pending fill, writes a dirty line back, and answers once
  every earlier write of the line has its AXI response (BUS_ERROR on a write error).
- Maintenance: flush and invalidate by tenant, by address range or of the whole
  cache from registers (`MAINT_*`, 0x100 to 0x118), one set per round-robin pick of
  the walker, done when all eight slices have finished and every write they caused
  has its AXI response.
- Far atomics in the slice (integer and FP32 add): hits through the ALU, misses parked
  on the line's MSHR with their operands (eight operand slots per slice) and performed
  in park order on the fill, a fill without a way performed on the fill data and
  written around (later requests to the line wait until the result is in the
  write-back buffer), atomics on system lines written through, no update on a tag
  mismatch, and the element sector's allocation tag in the answer.
- Memory side per slice: tag cache indexed by a fold of the tag-line number, so
  strided streams spread over its sets, with a per-tenant pending limit, write-back buffer
  with write tracking, AXI4 manager whose RREADY never waits on the pipeline.
- APB4 registers for the configuration, shadow way masks, weights and quotas applied
  per tenant once every L1 and slice reports the tenant idle, 64-bit hit, miss and
  fault counters, fault queues of 32 records per tenant with overflow counts and
  interrupts, write-error status. C header in `sw/include/wbl_regs.h`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL by unit, one `.f` list per unit, `rtl/wbl.f` for the whole block |
| `dv/` | unit testbenches, top-level testbench, bound checkers, reference model, mutant table |
| `doc/` | interface specification, microarchitecture, protocol models, review, test plan |
| `model/` | Murphi models of the scope protocol and of the slice pipeline |
| `syn/` | elaboration checks and the unit-by-unit OpenROAD flow (one config, one SDC) |
| `sw/include/` | C register header |

## Running

| command | what it does |
|---|---|
| `make check` | `make lint`, `make elab` and `make test` on one pool of job slots, as CI runs them |
| `make lint` | Verilator `-Wall` and slang on the behavioural and the ASAP7-macro builds |
| `make elab` | Yosys on `wbl_top` (L1 and slice as black boxes), `wbl_l1` and `wbl_slice`, in parallel; fails on a latch, loop, undriven or multiply driven net |
| `make test` | builds every unit testbench and the top level with Verilator and runs the test lists |
| `make mutants` | runs the deliberate test bugs of `dv/mutants/mutants.tsv` marked `ci` |
| `make model` | rumur on both Murphi models (Debian package `rumur`; not run in CI) |
| `make synth DESIGN=<module>` | OpenROAD flow synthesis and timing of one unit (not run in CI) |

The test command is `make check`. CI (`.ci/run`) runs `make check` and then
`make mutants`, and installs `softfloatpy` from PyPI for the FP32 vectors.
Verilator 5.052, slang, Yosys 0.69 and Python 3 must be on the path.

## Measured results

Each figure is printed by `make check` (or `make test`) as a `FIGURE` line of the
named test.

| figure | target | measured | test |
|---|---|---|---|
| L1 hit latency | 6 cycles | 6 cycles | `top/fig_l1_hit`, `l1/hit_latency` |
| Unloaded L2 hit at the SM port | at most 36 cycles | 28 cycles | `top/fig_l2_hit` |
| Tag-check cost of an L2 hit (SYNC acquire against unchecked) | at most 2 cycles | 0 cycles | `top/fig_tag_check_cost` |
| Hit throughput, one tenant on 16 SMs | at least 85% of 64 B/cycle per slice | 94.8% | `top/fig_hit_bw_1tenant` |
| Hit throughput, eight tenants of two SMs | at least 85% | 95.7% | `top/fig_hit_bw_8tenant` |
| Hit throughput of one slice, eight tenants | at least 0.85 flit/cycle | 0.998 | `slice/perf_hit_tput` |
| Victim share beside seven all-miss aggressors | at least 90%, p99 hit at most 120 cycles | 99.8% to 100.1%, p99 at most 64 cycles; a victim on one SM 61.6% (missed) | `top/fig_isolation`, `top/fig_isolation_nine_sm` |
| Miss bandwidth of one slice at 300 ns | at least 25.6 GB/s | 26.20 GB/s | `slice/perf_miss_bw` |
| Miss bandwidth of one slice at 300 ns, from the SM ports | at least 25.6 GB/s | 22.35 GB/s (missed) | `top/fig_miss_bw` |
| Memory side alone, line reads at 300 ns | at least 25.6 GB/s | 26.45 GB/s | `l2mem/miss_bw` |
| Write-back bandwidth, one tenant, 300 ns, memory side alone | reported | 26.99 GB/s | `l2mem/wb_bw` |
| Write-back bandwidth per slice from the SM ports, dirty evictions, 300 ns | reported | 8.12 GB/s (8.05 the lowest slice) | `top/fig_wb_bw` |
| Tag-cache hit rate, sequential stream | at least 95% | 96.9% | `top/fig_tag_cache`, `l2mem/tag_hit_rate` |
| System acquire of one tenant while seven saturate its slice | bound from the tenant's weight (2,576 cycles) | 3,854 cycles (missed) | `top/fig_sys_acquire_loaded` |
| Response crossbar, all 16 destinations busy | at least 0.85 flit/cycle per slice | 0.884 | `xbar/rsp_rate` |
| One tenant channel through the request crossbar | one flit per cycle | 1.000 | `xbar/req_rate` |

Synthesis at 575 MHz (ASAP7 slow corner, before placement) with
`make -C syn synth DESIGN=<unit> NUM_CORES=2`, as listed in `doc/implementation.rst`:
the whole `wbl_l1` has 217,452 cells and 24 macros and fails by 209.6 ps (target
table offer slot into the tag valid bits); the whole `wbl_slice` has 587,152 cells
and 152 macros and fails by 1,598.7 ps (MSHR index of S4 through the commit decision
into the write-back buffer's space flag). Units on their own: `wbl_slice_ingress`
+91.6 ps, `wbl_xbar_req_output` +185.8 ps, `wbl_ctrl` +195 ps, `wbl_xbar_rsp` +10 ps,
`wbl_l2_commit` -67.3 ps, `wbl_xbar_req` -214.4 ps and `wbl_l2_mshr` -313.7 ps.
`make synth` of the whole design was not run, and no unit has been placed and routed.

## Known issues

Features not built:
- Flush of dirty tag lines: a maintenance flush writes back data lines only, and
  dirty tag lines in the range are written when the tag cache evicts them.
- A per-tenant share of the dirty tag-line write-back pool (two buffer and four
  tracking entries shared by every tenant), so a tenant's miss can wait on another
  tenant's tag-line write-back.
- The coverage and formal targets.

Failing tests (listed in `dv/known_failures.txt`, run by `make check` and reported, not
counted as failures):
- `top/fig_miss_bw`: 22.35 GB/s against 25.6 from the SM ports, while the slice
  alone reaches 26.20 GB/s; the loss upstream of the slice was not traced.
- `top/fig_isolation_nine_sm`: a victim tenant on one SM receives 61.6% of its share.
  Every L1 miss takes three L1 pipeline slots (the request, the install and the slot
  after it), so one SM serves at most one missing load every three cycles.
- `top/fig_sys_acquire_loaded`: 3,854 cycles against its 2,576-cycle bound. Letting
  the walk keep four steps in flight (the slice's own walk took 1,036 cycles instead
  of 1,622) left the figure unchanged, so the time goes elsewhere; not found.

Other weaknesses:
- Timing misses, listed above: the whole slice and the whole L1, the `wbl_xbar_req`
  path from the registered pop through the pop merge and another output's
  arbitration (third attempt), and the `wbl_l2_mshr` path from the commit's MSHR
  index through the 96-way target-head select. The eight operand slots of the parked atomics and the
  commit's compare of the slot's line with four probe lines are untimed.
- When a tenant's walk or a stale MSHR clears a way, another tenant's dirty data in a
  line of that tenant's system window would be lost; this matters only if two
  tenants share such a line. Only the flipping tenant's own system MSHRs are marked
  stale, so another tenant's load parked on one is answered from its fill.
- When one slice has four probes outstanding, the probe router stalls probes to every
  slice until one is accepted. Probe retries take pipeline slots (every 4 cycles on a
  full write-back space, at most every 64 cycles while waiting for an MSHR).
- Sustained misses into one set can keep a way pending and hold a maintenance walk on
  that set, so a command has no proven time bound. A maintenance slot is charged to
  the walker's weight, its tag write to the line's owner.
- On a line without a way nothing parks behind an atomic, because the fill buffer is
  not updated with its result; later requests wait at commit until the result is in
  the write-back buffer, then miss again and read memory behind the write-around.
- A malformed request with release semantics sends its release markers before it is
  answered REQ_ERROR. While a SYS-scope acquire waits for its markers, other answers of
  the same kind (fills, or acknowledgments) wait behind it.
- The interface specification does not say where a SYS-scope acquire load of a
  system line takes its allocation tags; the tests read it as the slice's tags.
- `top/fig_sys_acquire_loaded` only bounds the latency from above, so it would still
  pass without a walk; `sys_msg_pass_to_host` cannot see a release that skips the
  wait for write responses, because the AXI memory model writes data when W is
  accepted.
- Mutants: 30 rows are drawn and 26 run in CI. Row 16 (deficit round-robin) and row 30
  (`line_recent_reg` reset to ones, which widens wakes only in the first cycles after
  reset while no channel can be asleep) survive, with no killing test and no eqy or
  mcy proof. Rows 18 and 23 are waived as equivalent, with the reason in the table.
- `make model` was run outside CI in an earlier state; the message-level model takes
  close to the five-minute limit on a loaded machine.
- Files past the house limit of about 600 lines, counting their port lists:
  `wbl_l2_commit` (1,133), `wbl_l2_pipeline` (826, nearly all wiring), `wbl_l1` (768,
  nearly all wiring), `wbl_l1_pipe` (696), `wbl_tag_cache` (669), `wbl_wbb` (660) and
  `wbl_l2_mshr` (637).
- CI time: the last `.ci/run` on a clean clone took 22 minutes on eight cores here
  (`make check` 840 s, `make mutants` 490 s) while a synthesis shared the machine,
  with 81 CPU minutes in all, so the ten-minute aim is missed and a two-core machine
  would take about 45 minutes at best. The top-level testbench build alone takes
  about 1,400 CPU seconds.
