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
  merging and one line buffer each, write-through without allocation, stale marking
  of miss entries on writes and acquires, 6-cycle hits, tag checks against the L1's
  tag copy in OFF, SYNC and ASYNC modes, one tenant per SM with drain and flash
  invalidate on a switch.
- Scope engine in the L1 for CTA and GPU scope: per-warp write counters, release
  stores and tag stores, release, acquire and acq_rel fences with one release marker
  per slice, GPU-scope acquire loads checked at the slice with a flash invalidate.
- Request crossbar with credits per (slice, tenant) channel, per-tenant deficit
  round-robin at every output and a lock that keeps a two-flit store from starving.
  Response crossbar with a separable allocator.
- L2 slice: ingress buffers in RAM with deficit round-robin over tenants and a charge
  for every pipeline cycle, an eight-stage pipeline with commit as the single point of
  state change, squash and replay, 96 MSHRs (four reserved per tenant, 64 shared under
  quota), way masks and ownership on every fill, write-around of partial stores,
  store tag checks before commit, tag-only MSHRs, atomic hits through the far-atomics
  ALU (integer and FP32 add), system-attribute lines written through.
- Memory side per slice: tag cache with per-tenant pending limit, write-back buffer
  with write tracking, AXI4 manager whose RREADY never waits on the pipeline.
- APB4 registers for the configuration, 64-bit hit, miss and fault counters, fault
  queues of 32 records per tenant with overflow counts and interrupts, write-error
  status. C header in `sw/include/wbl_regs.h`.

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
| Unloaded L2 hit at the SM port | at most 36 cycles | 26 cycles | `top/fig_l2_hit` |
| Hit throughput, one tenant on 16 SMs | at least 85% of 64 B/cycle per slice | 94.7% | `top/fig_hit_bw_1tenant` |
| Hit throughput, eight tenants of two SMs | at least 85% | 49.5% (missed) | `top/fig_hit_bw_8tenant` |
| Hit throughput of one slice, eight tenants | at least 0.85 flit/cycle | 0.998 | `slice/perf_hit_tput` |
| Miss bandwidth of one slice at 300 ns | at least 25.6 GB/s | 26.20 GB/s | `slice/perf_miss_bw` |
| Miss bandwidth of one slice at 300 ns, from the SM ports | at least 25.6 GB/s | 23.77 GB/s (missed) | `top/fig_miss_bw` |
| Memory side alone, line reads at 300 ns | at least 25.6 GB/s | 26.45 GB/s | `l2mem/miss_bw` |
| Write-back bandwidth, one tenant, 300 ns, memory side alone | reported | 26.99 GB/s | `l2mem/wb_bw` |
| Write-back bandwidth per slice from the SM ports, 300 ns | reported | 0.00 GB/s (fails) | `top/fig_wb_bw` |
| Tag-cache hit rate, sequential stream | at least 95% | 96.9% | `top/fig_tag_cache`, `l2mem/tag_hit_rate` |
| Response crossbar, all 16 destinations busy | at least 0.85 flit/cycle per slice | 0.884 | `xbar/rsp_rate` |
| One tenant channel through the request crossbar | one flit per cycle | 1.000 | `xbar/req_rate` |

Synthesis at 575 MHz (ASAP7 slow corner, before placement, `make synth`), as listed in
`doc/implementation.rst`: `wbl_ctrl` +195 ps, `wbl_xbar_rsp` +10 ps, the L1 sub-modules
+35 ps or better, `wbl_slice_ingress` -60 ps, `wbl_xbar_req` -310 ps. The whole L1 and
the slice were not synthesized, and no unit has been placed and routed.

## Known issues

Features not built:
- System scope: SYS-scope releases and fences, the system release and
  system-acquire markers, the epoch flip with its walk (answered REQ_ERROR at the L1;
  a SYS-scope acquire load is served like a GPU-scope one).
- Atomics at the SM port: the L1 answers every ATOMIC REQ_ERROR. The slice performs
  atomic hits, fetches the line for a miss and replays, and answers REQ_ERROR for an
  atomic to a system line or to an absent line with no qualifying way. Release and
  acquire semantics on atomics are not built.
- Host probe and probe router, maintenance (flush and invalidate), shadow copies of
  way masks, weights and quotas with apply after quiesce.
- The isolation measurement (seven aggressors against a victim) is not written.
- The coverage and formal targets are not built.

Failing tests (listed in `dv/known_failures.txt`, run by `make test` and reported, not
counted as failures):
- `top/atomics`: atomics are answered REQ_ERROR (not built).
- `top/fences`: the SYS-scope fence is answered REQ_ERROR (not built).
- `top/host_probe`: the probe port is never ready (not built).
- `slice/sys_acquire`: the system-acquire marker is not built.
- `top/fig_hit_bw_8tenant`: 49.5% against 85%; the cause has not been found.
- `top/fig_miss_bw`: 23.77 GB/s against 25.6 from the SM ports, while the slice alone
  reaches 26.20 GB/s.
- `top/fig_wb_bw`: the dirty-eviction stream at the top level shows no write-back
  beat in its measurement window, and its 16,384 full-line stores take 407,070
  cycles; the cause has not been found.

Other weaknesses:
- Timing at 575 MHz fails after two rounds of changes in `wbl_xbar_req` (-310 ps,
  input pop through the flit multiplexer select tree) and `wbl_slice_ingress`
  (-60 ps, arriving tenant through the pick into the buffer RAM address). The whole
  L1 and the slice have no synthesis result.
- The L1 miss line buffers are flops (32 x 1024 bits, about 304,000 cells per L1 in
  synthesis) and should move into RAM.
- Mutants: 30 rows are drawn. Rows 11 and 16 survive every test of their unit and
  have neither a new test nor an equivalence argument, so they do not run in CI. Rows
  18 and 23 are waived as equivalent, with the reason in the table. The six slice rows
  wait until the slice's own tests all pass.
- `make model` was run outside CI with both models passing; the message-level model
  takes close to the five-minute limit on a loaded machine.
- The crossbar's lock that holds credits for a waiting two-flit store is covered by
  an assertion only; `xbar/store_starve` passes with the lock disabled.
- Dirty tag lines are written back through a pool of two buffer and four tracking
  entries shared by all tenants, so a tenant's miss can wait briefly on another
  tenant's tag-line write-back.
- The L1's acknowledgment and target slots each carry their own copy of the same
  free-slot search.
- Two AXI memory models exist in `dv/` (the shared one and the memory-side unit
  testbench's own).
- CI takes longer than its ten-minute aim, mostly the top-level Verilator build
  and the Yosys elaboration.
