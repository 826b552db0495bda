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
 host ------> probe port (not built: never ready)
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
- Far atomics in the slice (integer and FP32 add): hits through the ALU, misses parked
  on the line's MSHR with their operands (eight operand slots per slice) and performed
  in park order on the fill, a fill without a way performed on the fill data and
  written around, atomics on system lines written through, no update on a tag
  mismatch.
- Memory side per slice: tag cache with per-tenant pending limit, write-back buffer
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
| `syn/` | elaboration script and the unit-by-unit OpenROAD flow (one config, one SDC) |
| `sw/include/` | C register header |

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the behavioural and the ASAP7-macro builds |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | builds every unit testbench and the top level with Verilator and runs the test lists |
| `make mutants` | runs the deliberate test bugs of `dv/mutants/mutants.tsv` marked `ci` |
| `make model` | rumur on both Murphi models (Debian package `rumur`; not run in CI) |
| `make synth DESIGN=<module>` | OpenROAD flow synthesis and timing of one unit (not run in CI) |

The test command is `make test`. CI (`.ci/run`) runs `make lint`, `make elab`,
`make test` and `make mutants`, and installs `softfloatpy` from PyPI for the FP32
vectors. Verilator 5.052, slang, Yosys 0.69 and Python 3 must be on the path.

## Measured results

Each figure is printed by `make test` as a `FIGURE` line of the named test.

| figure | target | measured | test |
|---|---|---|---|
| L1 hit latency | 6 cycles | 6 cycles | `top/fig_l1_hit`, `l1/hit_latency` |
| Unloaded L2 hit at the SM port | at most 36 cycles | 28 cycles | `top/fig_l2_hit` |
| Hit throughput, one tenant on 16 SMs | at least 85% of 64 B/cycle per slice | 96.3% | `top/fig_hit_bw_1tenant` |
| Hit throughput, eight tenants of two SMs | at least 85% | 48.9% (missed; the stimulus measures misses) | `top/fig_hit_bw_8tenant` |
| Hit throughput of one slice, eight tenants | at least 0.85 flit/cycle | 0.998 | `slice/perf_hit_tput` |
| Miss bandwidth of one slice at 300 ns | at least 25.6 GB/s | 26.20 GB/s | `slice/perf_miss_bw` |
| Miss bandwidth of one slice at 300 ns, from the SM ports | at least 25.6 GB/s | 23.76 GB/s (missed) | `top/fig_miss_bw` |
| Memory side alone, line reads at 300 ns | at least 25.6 GB/s | 26.45 GB/s | `l2mem/miss_bw` |
| Write-back bandwidth, one tenant, 300 ns, memory side alone | reported | 26.99 GB/s | `l2mem/wb_bw` |
| Write-back bandwidth per slice from the SM ports, 300 ns | reported | 0.00 GB/s (fails) | `top/fig_wb_bw` |
| Tag-cache hit rate, sequential stream | at least 95% | 96.9% | `top/fig_tag_cache`, `l2mem/tag_hit_rate` |
| Response crossbar, all 16 destinations busy | at least 0.85 flit/cycle per slice | 0.884 | `xbar/rsp_rate` |
| One tenant channel through the request crossbar | one flit per cycle | 1.000 | `xbar/req_rate` |

Synthesis at 575 MHz (ASAP7 slow corner, before placement, `make synth`), as listed in
`doc/implementation.rst`, measured before the crossbar's added select stage and the L1
line buffers in RAM, neither of which has been synthesized since: `wbl_ctrl` +195 ps, `wbl_xbar_rsp` +10 ps, the L1 sub-modules
+35 ps or better, `wbl_slice_ingress` -60 ps, `wbl_xbar_req` -310 ps. The whole L1 and
the slice were not synthesized, and no unit has been placed and routed.

## Known issues

Features not built:
- System epoch flip in the slices: a slice acknowledges the system-acquire marker
  without flipping the tenant's epoch, so the tenant's system-attribute lines held in
  the L2 stay valid across a SYS-scope acquire, and a host write or another SM's system
  write behind such a line is not seen until the line is evicted. Stale MSHRs, the
  per-tenant walk and the stale fill kept in its way are not built either.
- Host probe and probe router, and maintenance (flush and invalidate). The probe port
  is never ready and the maintenance register range is unmapped.
- The isolation measurement (seven aggressors against a victim), the tag-check cost
  figure, a per-tenant share of the dirty tag-line write-back pool, and bound
  checkers for the three invariants of the requirements are not in the suite.
- The coverage and formal targets are not built.

Failing tests (listed in `dv/known_failures.txt`, run by `make test` and reported, not
counted as failures):
- `slice/sys_acquire`, `top/pm_dr2_stale_mshr`, `top/pm_dr3_marker_ack` and
  `top/pm_dr3_walk_wait`: the epoch flip and walk are not built, so a SYS-scope
  acquire does not make a host write behind a system line held in the L2 visible.
- `top/dr4_amo_no_way`: the memory result of an atomic performed without a way
  differs from the reference model; the cause has not been found.
- `top/reset_mid_apply`: after a reset in the middle of a shadow apply, one request
  gets no response within 40,000 cycles; the cause has not been found.
- `top/host_probe`: the probe port is never ready (not built).
- `top/fig_hit_bw_8tenant`: 48.9% against 85%. The stimulus puts 32 lines of eight
  tenants on each set of 16 ways, so the window measures misses; a corrected stimulus
  has not landed.
- `top/fig_miss_bw`: 23.76 GB/s against 25.6 from the SM ports, while the slice alone
  reaches 26.20 GB/s.
- `top/fig_wb_bw`: the dirty-eviction stream at the top level shows no write-back
  beat in its measurement window; the cause has not been found.

Other weaknesses:
- Timing: `wbl_xbar_req` now selects the flit a cycle after the grant and
  `wbl_slice_ingress` registers the arriving flit, with channel buffers and credits
  raised from ten to twelve flits for the longer credit loop, but neither has been
  synthesized since, so the last figures (-310 ps and -60 ps at 575 MHz) stand. A
  synthesis of the whole `wbl_l1` and one of the whole `wbl_slice` were each stopped
  without a result, the slice's after 90 minutes in ABC on a machine short of memory.
- The eight operand slots of the slice's parked atomics are read at commit through
  the 96-way target multiplexer and an 8:1 multiplexer of 138 bits; this path has not
  been timed. When all eight slots are busy, an atomic miss squashes and waits.
- On a line without a way nothing parks behind an atomic, because the fill buffer is
  not updated with its result; later requests miss again and read memory behind the
  write-around.
- A malformed request with release semantics sends its release markers before it is
  answered REQ_ERROR. While a SYS-scope acquire waits for its markers, other answers of
  the same kind (fills, or acknowledgments) wait behind it.
- `top/fig_sys_acquire_loaded` passes but reports 6 cycles for a system acquire
  under load, shorter than one marker round trip through the crossbars, so its
  window does not measure what it names; this was not investigated.
- A folded tag-cache set index that spreads strided streams over every set was tried
  and withdrawn, because with it `slice/random_sync_1` returned wrong load data; the
  cause was not found.
- Mutants: 30 rows are drawn. Row 16 survives every test of its unit, including
  `xbar/drr_first_round`, and has neither a killing test nor an equivalence argument,
  so it does not run in CI. Rows 18 and 23 are waived as equivalent, with the reason
  in the table. The six slice rows (25 to 30) were not run against the current slice
  and stay pending.
- `make model` was run outside CI with both models passing; the message-level model
  takes close to the five-minute limit on a loaded machine.
- The crossbar's lock that holds credits for a waiting two-flit store is covered by
  an assertion only; `xbar/store_starve` passes with the lock disabled.
- Dirty tag lines are written back through a pool of two buffer and four tracking
  entries shared by all tenants, so a tenant's miss can wait briefly on another
  tenant's tag-line write-back.
- Files past the house limit of about 600 lines: `wbl_l2_commit` (1,013),
  `wbl_slice` (934), `wbl_l1` (770), `wbl_l1_pipe` (760), `wbl_tag_cache`, `wbl_wbb`,
  `wbl_l1_miss`, `wbl_tenant_mgr`, `wbl_axi_mgr` and `wbl_l2_mshr` (617 to 716).
- Two AXI memory models exist in `dv/` (the shared one and the memory-side unit
  testbench's own).
- CI takes longer than its ten-minute aim. On eight cores here `make lint` took 84 s,
  `make elab` 402 s and the top-level build 483 to 519 s; the failing
  `top/fig_wb_bw` runs until the test runner's 900 s limit. No run on two cores
  was made.
